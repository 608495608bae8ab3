Synthesis, timing and layout
============================

The design is synthesized at the ASAP7 slow corner for the 3.0117 ns period
and laid out unit by unit with the stock OpenROAD flow. This chapter gives
the constraints, the synthesis figures of the shipped build and of one lane,
the changes that closed the front end, the adaptation unit, frequency
sharing and the marker search, and the
layout, equivalence and gate-level results. The tools behind each step and
their versions are listed in tools/.

Constraints
-----------

Every block and every unit laid out alone has the same constraints
(``syn/ajr_top.sdc``). All times are in picoseconds.

=========================== ============ ===================================
Constraint                  Value (ps)   Applies to
=========================== ============ ===================================
Clock period                3,011.7      ``clk``
Input delay, maximum        1,000        every input but ``clk``
Input delay, minimum        100          every input but ``clk``
Output delay, maximum       1,000        every output
Output delay, minimum       -100         every output
=========================== ============ ===================================

Synthesis reads ``syn/ajr_synth.sdc``, which sources these and adds one
exception: every path from ``rst_n`` is false. The reset is not buffered
before placement, so synthesis would see one net into every register and
stretch the clock for it. The layout builds the reset tree and times
recovery and removal from ``rst_n`` with setup and hold at both corners.

Synthesis also builds a few paths for less than the clock. On the shipped
top and the lane, ``make synth`` gives clock recovery's loop registers
(``phase``, ``step`` and ``ki_term``) a margin of 350 ps, the registers
of its sums of F (``base_run``, ``room_up_run`` and the others, with their
start copies) 300 ps, and its ``drift`` and the timing branch's ``pd``
150 ps (``syn/synth_margins.txt``). On the shipped top alone, the lane
manager's ``keep``, ``map`` and ``lanes_active`` get 200 ps
(``syn/synth_margins_top.txt``). Synthesis trades any spare
time on a path for area until its layout estimate just meets the clock, and
on these paths the timing before repair of the shipped build is far more
pessimistic than the estimate, so their slack before repair would land near
or under zero. The margin is taken off again before the reports, so every
slack before repair in the tables below is against the clock. The layout
estimate of the closing note keeps it, so it is pessimistic by up to the
margin on those paths.

The lane's configuration inputs come from registers of the register block,
but they reach the lane as ports with the full 1.0 ns input delay. The front
end and the adaptation unit therefore register their settings where they
enter the lane (``offset_setting``, ``trim_setting``, ``train_setting`` and
so on), and the lane registers the health thresholds in the same way
(``mse_thresh_q`` to ``acq_timeout_q``), so no path starts at a setting with
less than a full beat. The soft reset and the bank handshake have specified
timing and are taken directly.

The design chapter's rule for signals between units (section "Signals
between units") is what lets these uniform delays compose. A signal that
leaves its unit from a register reaches the next unit's port about 150 ps
after the edge, well inside the 1.0 ns that the receiving unit's layout
assumes, so the two layouts together meet the clock. The signals that the
design chapter lists with shares do not leave from a register. Their
layouts still carry the uniform delays rather than those shares, so only the
synthesis of the whole top times those paths end to end.

Reading the figures
-------------------

Synthesis gives two figures. The layout estimate counts estimated wires,
the clock tree and the buffers that layout adds, and synthesis sizes cells
down for area until that estimate just meets the clock. The slack before
repair is the same netlist timed with ideal clocks and wires by fan-out
alone. It is the pessimistic one, and it is the figure that every unit must
meet.

Synthesis gives the same netlist for the same sources, constraints,
libraries, options and seed, whatever the number of threads. ``make synth``
passes the seed (``SYNTH_SEED``, 0 unless set) and writes
``build/synth/inputs.txt`` with the tool's version, the options and a hash
of every file that the run reads, so two tables can be compared only where
those lists match. ``make synth-repeat`` runs ``make synth`` twice and
fails unless the two runs give the same netlist and the same tables. Any
change of the text draws the cells anew, also in units whose RTL did not
change, and the figures before repair then move by 100 to 200 ps (the lane
manager once moved by 392 ps). A unit therefore needs a margin of that size
to stay positive from one commit to the next, and a figure belongs to the
commit it was measured on.

Shipped build
-------------

``make synth`` synthesizes ``ajr_top`` with 8 + 1 lanes, P = 160 and 12
taps. The lane is built once and reused for the nine lanes. The units inside
it are grouped as ``u_lane/u_x`` over all lanes, and a path that crosses the
lane's border is timed only by synthesis's estimate of the border. The target
writes the table below to ``build/synth/units.rst`` from the synthesis
reports and fails on a missing report, an unparsed line, a unit without a
figure, a design's worst slack that no unit holds, or a negative slack.
On the shipped top it also writes ``build/synth/signals.rst``, with one row
for each signal between units that ``syn/unit_signals.txt`` lists: the
number of its source registers, the worst slack of the paths that start at
them, wherever they end, and whether those paths cross the lane's border
(timed against synthesis's estimate of the border), stay inside the lane
or stay among the shared units (both timed flat). A row whose registers are
not found, or whose slack is negative, fails the target. A signal that
leaves no register of its own (``healthy``, ``good_now`` and the other
signals with shares in the design chapter) is covered by the rows of the
registers it is formed from. Their worst slack is a lower bound of the
slack of its path.

The latest runs add cases T12 and T13 of the design review to the design
of the run on 0dbf2fb below. Frequency sharing hands every lane its own
registered copy of F, its valid, the transfer and the common step, and
synthesis builds clock recovery's loop registers for the clock less 350 ps,
its sums of F for the clock less 300 ps and the timing branch's ``pd`` for
the clock less 150 ps (commit 7a2330f). Commit e9f2336 adds a margin of
200 ps on the lane manager's repair need and map, and 9be0ebd one of 150 ps
on clock recovery's ``drift``. Each ran under ``make synth`` on three
threads, in 14 to 16.5 minutes with 698 to 849 s of CPU time and a peak of
10.9 to 11.5 GB by the tool's own count (12.5 to 13.2 GB resident by the
system's count). The runs on 7a2330f and on 9be0ebd were each made twice,
the second time into another folder (``make synth SYNTH_DIR=...``), and
each pair gave the same record of inputs, the same netlist byte for byte,
the same unit and signal tables and the same layout estimate. The second
run on e9f2336 was stopped early, and ``make synth-repeat`` itself was not
run.

==================== ======= ======= ======= ================================================================================
Unit                 9be0ebd e9f2336 7a2330f End point (9be0ebd)
==================== ======= ======= ======= ================================================================================
(top)                +1500   +1500   +1502   ``lm_status[86]``
u_csr                +1056   +1056   +1056   ``u_csr.irq$_DFF_PN0_/D``
u_deskew             +506    +506    +492    ``u_deskew.g_lane[5].u_lane.state[1]$_DFFE_PN0P_/D``
u_eye_hist           +1267   +1267   +1165   ``u_eye_hist.hits[10]$_DFF_P_/D``
u_freq_share         +622    +622    +610    ``u_freq_share.lane_transfer[9]$_DFF_PN0_/D``
u_lane               +1110   +1110   +1048   ``g_lane[3].u_lane/good_q$_DFF_PN0_/D``
u_lane/u_adapt       +676    +501    +646    ``g_lane[0].u_lane/u_adapt.tap_acc[11][2]$_DFFE_PN0P_/D``
u_lane/u_cdr         +161    -30     +97     ``g_lane[0].u_lane/u_cdr.step[21]$_DFF_PN0_/D``
u_lane/u_ffe         +464    +586    +460    ``g_lane[0].u_lane/u_ffe.products[126]$_DFF_P_/D``
u_lane/u_frontend    +358    +374    +384    ``g_lane[0].u_lane/u_frontend.fe_data[322]$_DFF_P_/D``
u_lane/u_health      +420    +372    +371    ``g_lane[6].u_lane/u_health.limit[28]$_DFF_PN1_/D``
u_lane/u_marker      +320    +577    +733    ``g_lane[0].u_lane/u_marker.out_marker_good$_DFF_PN0_/D``
u_lane/u_mlse        +537    +418    +563    ``g_lane[0].u_lane/u_mlse.g_block[9].u_block.g_step[5].branch_q[190]$_DFF_P_/D``
u_lane/u_phase_watch +672    +683    +661    ``g_lane[0].u_lane/u_phase_watch.armed$_DFFE_PN0P_/D``
u_lane/u_slicer      +60     +85     +45     ``g_lane[0].u_lane/u_slicer.pd[560]$_DFF_P_/D``
u_lane_mgr           +305    +305    -47     ``u_lane_mgr.u_repair.keep[4]$_DFF_PN0_/D``
u_reset_sync         +2869   +2869   +2869   ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar               +178    +178    +307    ``u_xbar.m_axis_tdata[513]$_DFF_PN0_/D``
==================== ======= ======= ======= ================================================================================

On 9be0ebd every unit and every signal between units meets the clock
before repair, the worst by 60 ps (the timing branch at ``pd``). The
target still fails, because the layout estimate misses the clock by 40 ps
on the path from the register block's soft-reset bit of lane 1 to the
lane's ``lane_cfg`` port (case T14). The register's output arrives at
203 ps and an inverter with five loads takes it to 244 ps, but the lane's
border needs it by 204 ps. The same path missed by 27 ps on 7a2330f and by
40 ps on e9f2336. On 9be0ebd the netlist has 1,642,944 registers against
1,593,426 on e9f2336, nearly all of the difference in the MLSE (5,160
more register bits in each lane) and the rest in the timing branch (256),
although neither text changed.

These runs do not have the timing branch's pulse models, which were merged
afterwards (be00f6c), and the design as it stands has not been synthesized
whole. Its timing branch synthesized alone at P = 160 (``make synth
SYNTH_TOP=ajr_slicer SYNTH_KEEP= SYNTH_UNITS="'(top)'"`` on f1543b6, two
threads, about 4 minutes, 3.5 GB) came to 888,681 cells, 2.2 times the
398,656 of the branch before them, and misses the clock before repair by
190 ps on the path from ``values`` to ``pd``. That path runs between two
registers of the branch, through the three models' decisions and the choice
between them, so the port delays of a unit synthesized alone do not enter
it, and the whole build would miss there too. A register in that stage
would make the loop's round trip six beats, after which the shipped-build
jitter and lock-time runs must be made again. That was not done.

The lane copies took F off the list of late signals. Each copy's bit now
drives only the loads of one lane, and clock recovery's worst end point
moved from the sums of F to ``drift`` and then, with the margin, to
``step``. The rows below are the signals that start or end in clock
recovery's or the lane manager's registers:

================ ======= ======= =====================================================
Signal           9be0ebd 7a2330f Start (9be0ebd)
================ ======= ======= =====================================================
``pd``           +161    +135    ``g_lane[0].u_lane/u_slicer.pd[1319]$_DFF_P_/QN``
``step``         +216    +97     ``g_lane[0].u_lane/u_cdr.step[0]$_DFF_PN0_/QN``
``integrator``   +206    +170    ``g_lane[6].u_lane/u_cdr.integrator[0]$_DFF_PN0_/QN``
``freq``         +917    +894    ``u_freq_share.lane_freq[132]$_DFF_PN0_/QN``
``common_step``  +935    +919    ``u_freq_share.lane_common_step[133]$_DFF_PN0_/QN``
``transfer``     +1680   +1734   ``u_freq_share.lane_transfer[44]$_DFF_PN0_/QN``
``lane_mgr_out`` +247    -47     ``u_lane_mgr.status[5]$_DFF_PN0_/QN``
``mapped``       +370    +129    ``u_lane_mgr.map[2]$_DFF_PN0_/QN``
================ ======= ======= =====================================================

The other rows of ``build/synth/signals.rst`` on 9be0ebd lie between
+398 ps (``hold_failed``) and +2,607 ps (``beat_seq``). Between the three
runs, units whose text and margins did not change moved by up to 413 ps
before repair (the marker unit, from +733 ps to +320 ps), so the margins
are sized to the spread of the draws and not to one run.

The run on commit 0dbf2fb added cases T9 and T10 of the design review to
the design of the run on 04d3157 below (its RTL, constraints and scripts
are those of 02f7f40). Clock recovery
takes the lane's registered signal detect, registers its start values and
its sums of F apart, writes the sums after the detector's tree as prefix
adders, and is built with a margin of 150 ps on ``phase``, ``step`` and
``ki_term``. It ran once under ``make synth`` on three threads, in 34
minutes with 826 s of CPU time and a peak of 9.95 GB by the tool's own count
(11.5 GB resident by the system's count), and came to 17,894,050 cells, of
them 1,586,099 registers. By the layout estimate it misses the clock by
25 ps, from the health monitor's ``mse`` to the lane's status, as in the run
on 04d3157. Two units and two signals miss the clock before repair, so
``make synth`` fails.

==================== ========== ================================================================================
Unit                 Slack (ps) End point (0dbf2fb)
==================== ========== ================================================================================
(top)                +1558      ``lm_status[16]``
u_csr                +1206      ``u_csr.prdata_q[2]$_DFF_PN0_/D``
u_deskew             +592       ``u_deskew.g_lane[7].u_lane.state[1]$_DFFE_PN0P_/D``
u_eye_hist           +1249      ``u_eye_hist.hits[28]$_DFF_P_/D``
u_freq_share         +641       ``u_freq_share.ref_phase[21]$_DFF_PN0_/D``
u_lane               +1175      ``g_lane[0].u_lane/good_q$_DFF_PN0_/D``
u_lane/u_adapt       +382       ``g_lane[2].u_lane/u_adapt.level_acc[3][0]$_DFFE_PN0P_/D``
u_lane/u_cdr         -98        ``g_lane[0].u_lane/u_cdr.room_up_run[25]$_DFF_PN0_/D``
u_lane/u_ffe         +535       ``g_lane[6].u_lane/u_ffe.products[286]$_DFF_P_/D``
u_lane/u_frontend    +345       ``g_lane[0].u_lane/u_frontend.fe_data[810]$_DFF_P_/D``
u_lane/u_health      +463       ``g_lane[1].u_lane/u_health.limit[28]$_DFF_PN1_/D``
u_lane/u_marker      +806       ``g_lane[0].u_lane/u_marker.out_marker_good$_DFF_PN0_/D``
u_lane/u_mlse        +610       ``g_lane[0].u_lane/u_mlse.g_block[7].u_block.g_step[26].branch_q[58]$_DFF_P_/D``
u_lane/u_phase_watch +510       ``g_lane[0].u_lane/u_phase_watch.armed$_DFFE_PN0P_/D``
u_lane/u_slicer      -37        ``g_lane[0].u_lane/u_slicer.pd[478]$_DFF_P_/D``
u_lane_mgr           +253       ``u_lane_mgr.u_repair.keep[3]$_DFF_PN0_/D``
u_reset_sync         +2869      ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar               +447       ``u_xbar.m_axis_tdata[1233]$_DFF_PN0_/D``
==================== ========== ================================================================================

The report of the signals between units ran to the end. Two rows are
negative, and the table gives them beside the other rows that start at or
end in clock recovery's registers across the lane's border:

=============== ========= ========== =================================================
Signal          Registers Slack (ps) Start (0dbf2fb)
=============== ========= ========== =================================================
``pd``          9,576     -1.5       ``g_lane[0].u_lane/u_slicer.pd[307]$_DFF_P_/QN``
``freq``        23        -98.1      ``u_freq_share.freq[0]$_DFFE_PN0P_/QN``
``step``        198       +133.1     ``g_lane[0].u_lane/u_cdr.step[0]$_DFF_PN0_/QN``
``common_step`` 22        +279.1     ``u_freq_share.common_step[2]$_DFF_PN0_/QN``
``lane_cfg``    2,302     +424.9     ``u_csr.lane_regs[1760]$_DFFE_PN0P_/QN``
=============== ========= ========== =================================================

The other rows of ``build/synth/signals.rst`` lie between +212 ps
(``integrator``) and +2,817 ps (``eq_data``). The path from the ADC's valid
is gone, and ``lift_down``, the room registers and F + Ip no longer see the
start. Clock recovery now misses on the sums of F. F leaves frequency
sharing from a register, but its bit 0 reaches the nine lanes through one
inverter with a fan-out of 38, which the timing before repair does not
buffer (344 ps, with a slew of 692 ps), and synthesis built the 27-bit sum
``room_up_run`` behind it as a ripple chain. Registering the start values
apart from the sums with the offset doubled the loads that F drives in each
lane, from four sums to seven sums and a register. The detector's paths from
``pd`` into ``step`` and ``phase`` end at -1.5 ps. The estimate gives the
same path 28.6 ps to spare against the margin, so 179 ps against the clock,
and the timing before repair of the shipped build is therefore about 180 ps
more pessimistic than the estimate on it. The timing branch misses by 37 ps at ``pd``, a
path into its own register. It was +58 ps on 04d3157 with the same text,
a move of the size that a redrawing of the cells gives.

Commit 9a87eeb raised the margin of the detector's paths to 350 ps and
gave the sums of F 300 ps, and the latest runs above have those margins.

The run on the merged design, the RTL of commit 04d3157, has the timing
branch fed from the ADC word with its entry split into a products stage and
a values stage (case T8), clock recovery with its late inputs restructured
(case C1) and the lock-loss rule, and the registered transfer and ADC valid
of cases T6 and T7. It ran under ``make synth-repeat`` on three threads
beside the CI run, the first run in about 43 minutes with 873 s of CPU time
and a peak of 7.8 GB. It came to 18,121,369 cells, 1,585,640 of them
registers, so the new timing branch adds about 2.6 million cells (35% of
the gates are timing branch). By the layout estimate it misses the clock by
27 ps, from the health monitor's ``mse`` to the lane's status. The report
of the signals between units ran to the end on the shipped build for the
first time. The second run of the pair (1,023 s of CPU time, 7.6 GB) gave
the same record of inputs, the same netlist byte for byte and the same unit
table. ``make synth-repeat`` itself fails, because each of its runs fails on
the negative slacks below, as ``make synth`` must.

==================== ========== ================================================================================
Unit                 Slack (ps) End point (04d3157)
==================== ========== ================================================================================
(top)                +1492      ``lm_status[6]``
u_csr                +1136      ``u_csr.lane_regs[1920]$_DFFE_PN0P_/D``
u_deskew             +535       ``u_deskew.g_lane[3].u_lane.state[1]$_DFFE_PN0P_/D``
u_eye_hist           +1238      ``u_eye_hist.hits[232]$_DFF_P_/D``
u_freq_share         +679       ``u_freq_share.ref_phase[21]$_DFF_PN0_/D``
u_lane               +1032      ``g_lane[0].u_lane/good_q$_DFF_PN0_/D``
u_lane/u_adapt       +614       ``g_lane[0].u_lane/u_adapt.u_lms.tap_grad[40]$_DFF_P_/D``
u_lane/u_cdr         -447       ``g_lane[1].u_lane/u_cdr.lift_down[25]$_DFF_PN0_/D``
u_lane/u_ffe         +741       ``g_lane[2].u_lane/u_ffe.products[398]$_DFF_P_/D``
u_lane/u_frontend    +361       ``g_lane[0].u_lane/u_frontend.fe_data[1122]$_DFF_P_/D``
u_lane/u_health      +430       ``g_lane[1].u_lane/u_health.limit[28]$_DFF_PN1_/D``
u_lane/u_marker      +662       ``g_lane[0].u_lane/u_marker.out_marker_good$_DFF_PN0_/D``
u_lane/u_mlse        +422       ``g_lane[0].u_lane/u_mlse.g_block[6].u_block.g_step[3].branch_q[46]$_DFF_P_/D``
u_lane/u_phase_watch +731       ``g_lane[0].u_lane/u_phase_watch.armed$_DFFE_PN0P_/D``
u_lane/u_slicer      +58        ``g_lane[0].u_lane/u_slicer.pd[830]$_DFF_P_/D``
u_lane_mgr           +113       ``u_lane_mgr.u_repair.keep[3]$_DFF_PN0_/D``
u_reset_sync         +2869      ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar               +162       ``u_xbar.m_axis_tdata[171]$_DFF_PN0_/D``
==================== ========== ================================================================================

The timing branch now meets the clock before repair (+58 ps, against -88 ps
and -188 ps before), but ``make synth`` still fails. Clock recovery misses by
447 ps at ``lift_down``, worse than the -256 ps of the run on 900536d. The
worst path starts at the lane's ``adc_valid`` port, which reaches clock
recovery's signal detect directly with the full 1.0 ns input delay, goes
through the start condition that zeroes ``base_offset`` and then through
the carry chain of ``base_offset`` plus F into ``lift_down``. The health
monitor already takes a registered copy of the valid (case T7), and giving
clock recovery the same copy would remove the port from this path, at the
cost of starting and stopping the loop one beat later. That change was made
afterwards (case T9). The signal report fails on ``pd`` (-20 ps), whose registers
start the paths into clock recovery's sums. Clock recovery's best figure in
any full run stays -156 ps.

The run before it was made on the RTL, constraints and scripts of commit
900536d, which register frequency sharing's ``transfer`` and the health
monitor's ADC valid (cases T6 and T7 of the design review), with clock
recovery and the timing branch as in the run on 5b7ef6a. It ran twice
under ``make synth-repeat`` on three threads, the first run in about 45
minutes on a machine shared with other jobs. It came to 15,502,245 cells, 1,508,465 of them
registers. By the layout estimate it missed the clock by 42 ps, on the path
from a register of the register block to bit 111 of a lane's ``lane_cfg``,
which the lane takes without a register, and the path from ``adc_valid`` to
``healthy`` no longer shows. Both runs of the pair stopped at the report of the signals between units,
whose search by cell name ran out of the script's budget of steps, so the
target wrote neither ``units.rst`` nor ``signals.rst``. Up to that step the
two runs (972 s and 804 s of CPU time, peaks of 6.8 and 6.6 GB) gave the
same record of inputs, the same netlist byte for byte, and the same
``units.txt``, layout estimate and path reports. The table step, run by
hand on each run's ``units.txt``, gave the same ``units.rst`` twice and
failed on the negative slacks below, as it must. The script now takes one
pass over the register outputs instead (tested on the frequency-sharing
unit alone and on a small design with kept lane instances, not yet on the
shipped build). The table below is that ``units.rst`` beside the run on
5b7ef6a.

==================== ========== =========== ================================================================================
Unit                 Slack (ps) 5b7ef6a     End point (900536d)
==================== ========== =========== ================================================================================
(top)                +1498      +1556       ``lm_status[4]``
u_csr                +1019      -249        ``u_csr.bank_wr[159]$_DFF_PN0_/D``
u_deskew             +481       -52         ``u_deskew.g_lane[7].u_lane.state[1]$_DFFE_PN0P_/D``
u_eye_hist           +1162      +1260       ``u_eye_hist.hits[280]$_DFF_P_/D``
u_freq_share         +1288      +696        ``u_freq_share.freq[21]$_DFFE_PN0P_/D``
u_lane               +1063      +904        ``g_lane[7].u_lane/good_q$_DFF_PN0_/D``
u_lane/u_adapt       +491       +393        ``g_lane[0].u_lane/u_adapt.tap_acc[0][2]$_DFFE_PN0P_/D``
u_lane/u_cdr         -256       -265        ``g_lane[1].u_lane/u_cdr.phase[20]$_DFF_PN0_/D``
u_lane/u_ffe         +484       +365        ``g_lane[0].u_lane/u_ffe.products[8414]$_DFF_P_/D``
u_lane/u_frontend    +509       +515        ``g_lane[0].u_lane/u_frontend.fe_data[10]$_DFF_P_/D``
u_lane/u_health      +395       +467        ``g_lane[0].u_lane/u_health.limit[28]$_DFF_PN1_/D``
u_lane/u_marker      +394       +837        ``g_lane[0].u_lane/u_marker.out_marker_good$_DFF_PN0_/D``
u_lane/u_mlse        +617       +520        ``g_lane[0].u_lane/u_mlse.g_block[6].u_block.g_step[18].branch_q[70]$_DFF_P_/D``
u_lane/u_phase_watch +627       +601        ``g_lane[6].u_lane/u_phase_watch.armed$_DFFE_PN0P_/D``
u_lane/u_slicer      -88        -188        ``g_lane[0].u_lane/u_slicer.pd[394]$_DFF_P_/D``
u_lane_mgr           +266       +414        ``u_lane_mgr.u_repair.keep[2]$_DFF_PN0_/D``
u_reset_sync         +2869      +2869       ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar               +207       +106        ``u_xbar.m_axis_tdata[1277]$_DFF_PN0_/D``
==================== ========== =========== ================================================================================

Two units miss the clock before repair, so ``make synth`` fails: clock
recovery (-256 ps at ``phase``) and the timing branch (-88 ps at ``pd``).
The layout estimate's worst path now starts at a register, as the design
chapter's rule asks, but the lane's border needs that bit 196 ps after the
edge, because the lane spends the rest of the beat on its fan-out, and the
register's output arrives at 238 ps. Synthesis's note on the estimate
says that a higher effort or a speed goal meets such a miss two times in
three, at three to six times the run time. That was not tried.

Clock recovery and the timing branch were restructured between the two
runs. The timing branch now writes each product as rows of the sample
masked by one tap bit, all in one flat sum per value. Clock recovery reduces
the detector to two carry-save rows that serve the clamp, the phase, the
step and the integral path, and forms the clamped phases from the code
alone (chapter "Lane adaptation and clock recovery", section "Timing").
A flat lane of the final text (``make synth SYNTH_TOP=ajr_lane SYNTH_KEEP=
SYNTH_UNITS=u_frontend``, 11 minutes on two threads) gave the timing branch
+13 ps and clock recovery -26 ps on the path from ``pd`` to the phase, and
-283 ps on the path from the lane's ``transfer`` port, which enters with the
full 1.0 ns input delay. In the shipped build the restructuring did not
show as a gain: clock recovery went from -156 ps to -265 ps and the timing
branch from -153 ps to -188 ps. A run between the two, on the timing
branch's new text and an earlier clock recovery, gave -102 ps and -289 ps.
The best figures of the two units in any full run were therefore -102 ps for
the timing branch and -156 ps for clock recovery, until the run on fdd1a93,
with the same text of both, gave the timing branch -76 ps.

One lane
--------

One physical lane is also synthesized flat, so that every path across the
units' borders is timed as it is:

.. code-block:: sh

   make synth SYNTH_TOP=ajr_lane SYNTH_KEEP= SYNTH_UNITS=u_frontend

The run takes 7 to 13 minutes and 4.5 to 5 GB on two or three threads. The
table gives the slack before repair of each unit of the lane before this
work, after the settings were registered and the offset folded into a bias,
after the front end's gain was recoded, on the current design, and with two
add-compare-select steps per stage in the detector. The current design's
run (commit a8833cd, two threads, 13 minutes) has the new timing branch and
clock recovery, the grouped marker search and the registered health
thresholds and good flag.

=============== ========== ============ ========== ========== ===========
Unit            Before     Settings     Recoded    Current    Two steps
                           and bias     front end  design     per stage
=============== ========== ============ ========== ========== ===========
ajr_frontend    -88        +15          +514       +488       -118
ajr_ffe         +715       +733         +888       +923       +823
ajr_slicer      -361       -225         -302       -113       -352
ajr_adapt       -318       +705         +609       +452       +316
ajr_mlse        +602       +624         +569       +534       -150
ajr_cdr         -179       -239         -146       -401       -198
ajr_marker      +262       +145         +138       -32        -179
ajr_health      +744       +585         +596       +282       +650
ajr_phase_watch                                    +579
Registers       163,737    163,822      163,828    165,638    129,469
Estimate        +48        +59          +102       +32        +29
=============== ========== ============ ========== ========== ===========

The estimate row is the lane's slack by the layout estimate. The two-step
run was made with the settings registered and the bias, before the
front end was recoded. Its front end at -118 ps, against +15 ps in the run
beside it, shows how far a figure before repair can move between runs of
nearly the same text, which is why the recoding was added.

In the current design's run, the marker unit's worst path starts at the
lane's soft reset, which enters with the full 1.0 ns input delay, and runs
through the search's first stage and the check for markers away from the
locked position into ``out_marker_good`` (-32 ps). Its search registers
have at least +800 ps. Clock recovery misses at ``integrator`` (-401 ps)
and the timing branch at ``values`` (-113 ps).

Front end
~~~~~~~~~

The input stage of the front end is inside the timing loop's round trip, so
it must keep its single beat, and its ADC samples arrive with 1.0 ns of the
beat gone. The old stage subtracted the offset from each sample and then
multiplied, so an offset change and every sample crossed a 9-bit subtractor
and a 9 x 10 multiplier in 2 ns. Three changes were made:

1. The settings are registered on entry.
2. The offset is folded into a per-beat bias, 64 - offset · G, so each
   sample only sees x · G + bias.
3. G is recoded once per beat into six radix-4 digits, and the ones of the
   negative digits go into the bias. Each sample then only selects x or 2x,
   inverts it and adds.

The results are bit-exact, and the gain path gains one beat (the AGC loop
delay is now seven beats). Synthesized alone (``make synth
SYNTH_TOP=ajr_frontend SYNTH_KEEP=``), the unit went from -133 ps to
+256 ps with the first two changes and to +596 ps with the third, for 3%
more area.

Adaptation
~~~~~~~~~~

The worst path of the adaptation unit ran from the LMS shift setting
through the step size (shift setting plus two in TRACK, clamped to 15), the
shifter of every accumulator and a 25-bit add with saturation. The settings
are now registered on entry, and the step size is registered from the
shift setting and the training state, so it follows the state by one beat.
Synthesized alone, the unit went from -133 ps to -20 ps with the settings
registered, and to +210 ps with the step size registered.

Frequency sharing
~~~~~~~~~~~~~~~~~

The lanes' health decided in the same beat whether the master's share moved
F and the lanes, so it arrived at the transfer gate late, and ``transfer``
left the unit through that gate into every lane's integrator. F was first
summed from the registered share with a carry-select sum, so that the gate
only enabled the register. The transfer is now a register itself, with its
gate decided a beat ahead (case T6 of the design review), and F adds that
register, so the sum is a plain one between two registers. The lanes'
health now ends at the unit's registers.

Synthesized alone (``make synth SYNTH_TOP=ajr_freq_share SYNTH_KEEP=``),
with every input at the full 1.0 ns delay, the unit has +357 ps before
repair and +392 ps by the layout estimate, on the path from ``healthy``
through the expiry of F into ``freq``. The paths from ``transfer`` and
``freq`` start at registers and have +1,624 ps and +1,621 ps. Before the
change, with the carry-select sum, the unit had +539 ps at ``transfer``.

Marker search
~~~~~~~~~~~~~

The search's second stage found the earliest of all P candidate offsets with
a P-bit increment, then selected the ID and count of that offset, while
its first stage (header checks at every offset) had time to spare. The
first stage now also finds the earliest candidate within each group of 16
offsets and registers it with a flag for each group, and the second stage
picks the earliest group and selects its fields. The hit, its offset and its
fields come out in the same cycle as before.

Synthesized alone (``make synth SYNTH_TOP=ajr_marker_search SYNTH_KEEP=
SYNTH_SCRIPT=tools/synth_groups.tcl``), with the window at the full input
delay, ``hit_seq`` went from +70 ps to +1,900 ps and the first stage from
+1,205 ps to +818 ps. Moving the whole search for the earliest offset into
the first stage left that stage at -93 ps, which is why the groups are used.
In the lane, the window comes from registers of the detector and the marker
unit, so the first stage has about 1.0 ns more than alone. The whole marker
unit alone (``SYNTH_TOP=ajr_marker``) has +202 ps, at ``out_marker``
outside the search, and +851 ps in the search's registers.

Lane status and health thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The good bit of ``LANE_STATUS`` is now read from a register (``good_q``),
which removes the path from the lane manager's ``hold_failed`` through the
lane's good state into the register block's read data. The bit shows the
good state one cycle late, which the interface specification states. The
good tags of the beats and the good state seen by the lane manager are not
delayed.

The health thresholds are registered where they enter the lane, reset to
the register block's reset values, so the monitor behaves as before from
reset and a write takes effect one cycle later. The health monitor
synthesized alone still shows -155 ps at the closed-eye limit, because its
thresholds are then ports with the full 1.0 ns input delay. In the lane the
limit starts at the threshold register and the average, and the lane run
below gives the health monitor +282 ps, at the limit from the average.

Register block and deskew buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Alone, the register block and the deskew buffer met the clock with 895 ps
and 814 ps to spare, but in the shipped build they swung between a pass and
a miss from one run to the next. In a build of this size synthesis leaves
wide fan-out trees to the layout, so the figure before repair charges a net
that drives many gates in full, and both units had several such nets in
series on their worst paths. A hand synthesis of the 8 + 1 lane build at
P = 32 with the lane kept showed the paths. In the register block it ran
from the captured address through the decode and the read multiplexer into
``prdata_q``. In the deskew buffer it started in the lane manager, reached
the deskew unit through the lane's good state (``hold_failed`` lowers it),
and ran through the group's form signal and its fan-out into every lane's
``delay`` and ``state``.

The register block now decodes a request while it is taken in the setup
phase. One-hot selects of the lane, the word read and the register written
are registered with the request, together with the error. The access cycle
only ORs the selected words onto the read data and gates each write with the
access as its last step, and a lane's bank write is formed from the captured
request before that gate. The transfer keeps its one wait state, the read
data are still those of the first access cycle, and writes still land at its
end, so nothing changes at the ports.

The deskew unit forms the joining distance and its window check once for
all lanes instead of in every lane, and registers them a beat ahead. Since
the read phase is fixed while the group is up, the distance only counts
down. While the group is down, the read phase and the expected count follow
the write count and the lowest-numbered founder every beat, and
``GROUP_STATUS`` shows the values of the last group from separate
registers. The form signal therefore only reaches ``group_up`` and the
lanes, and in each lane it and the lane's good state pass one gate on their
way to the state and the delay. The deskew testbench checks that the group
status holds while the group is down.

Each unit alone (``make synth SYNTH_TOP=ajr_csr SYNTH_KEEP=
SYNTH_SCRIPT=tools/synth_groups.tcl``, and ``SYNTH_TOP=ajr_deskew``), and
the shipped build (``make synth``), gave these slacks before repair:

================ ========== ========= ============ ============
Unit             Alone,     Alone,    Shipped,     Shipped,
                 before     after     5b7ef6a      fdd1a93
================ ========== ========= ============ ============
Register block   +895       +1,225    -249         +1,100
Deskew buffer    +814       +1,140    -52          +623
================ ========== ========= ============ ============

The register block grows from 2,143 to 2,302 registers alone, and the
deskew buffer from 9,201 to 9,234. The shipped run on fdd1a93 took 14
minutes on four threads beside other jobs, with 812 s of CPU time and a
peak of 6.8 GB by synthesis's own count (9.9 GB resident by the system's
count). It still failed, on clock recovery
(-248 ps), the timing branch (-76 ps) and the layout estimate (-46 ps, again
``adc_valid`` to ``healthy``). In the same run the lane manager, whose RTL
did not change, fell from +414 ps to +22 ps at ``u_repair.keep``. That is
more than the spread given above, and its cause was not looked into.

Detector steps per stage
~~~~~~~~~~~~~~~~~~~~~~~~

With two add-compare-select steps per pipeline stage the lane needs 34,353
fewer registers (129,469 against 163,822), but the detector misses the
clock before repair by 150 ps, where one step per stage leaves +624 ps. The
default therefore stays at one step per stage, the smallest build that meets
the clock. The two-step run used a copy of the package with only
``ACS_PER_STAGE`` changed.

Layout
------

``make pnr`` lays the design out unit by unit. Each unit is synthesized alone
and laid out by the stock OpenROAD flow from ``syn/config.mk`` and
``syn/ajr_top.sdc``, with the slow corner (WC) and the fast corner (BC) both
timed after extraction. Neither the flow nor its settings limit the size of
a layout. The limit is the memory and time of the machine that runs it
(table below). We lay out one unit at a time, on four threads.

Every unit is laid out at its shipped size, with two exceptions:

* The detector is laid out as one sliding block (``ajr_mlse_block``). The
  shipped detector holds ten of these blocks, all the same, and around them
  only the sample window, the valid pipeline and the Gray-coded output
  register. The block's samples and valid come straight from registers of
  the detector, its expected levels from the detector's ``banks`` port, and
  its decisions pass one XOR gate into the output register. The block's own
  port delays of 1.0 ns therefore cover its boundary inside the detector
  with about 2 ns to spare. The window and output registers have no layout
  of their own.
* The whole deskew buffer, with its shared aligner, is laid out at the size
  of the two-lane build (``ajr_deskew_p32_l2``, nine macros). The shipped
  one holds nine deskew lanes of about 8,800 cells and 11 macros each, and
  the deskew lane is laid out alone at its shipped size.

The shipped build (15,455,662 cells in the synthesis run on 5b7ef6a), one
lane (1.4 million) and the one-lane top at P = 32 (674,307) have no layout.
The large units went as follows, each in its own run of ``make pnr-unit``
on four threads, on the RTL of the commit given. The flow's time and peak
memory are summed from its own stage logs and leave out synthesis and the
equivalence proof.

============== ======= ========= ======== ============ ====== ====== ==================
Unit           RTL     Cells in  Cells    Last stage   Flow   Peak   Result
                       synthesis after                 (min)  (GB)
                                 layout
============== ======= ========= ======== ============ ====== ====== ==================
ajr_mlse_block e975c27 103,377   116,343  final        4.5    1.5    passes
ajr_ffe        d5a3afa 267,051   428,695  final        23.9   5.2    passes
ajr_slicer     0bff786 341,704   398,656  final        46.3   5.4    timing met, no
                                                                     equivalence answer
ajr_mlse       d5a3afa 987,490            3_5_place_dp 24.1   6.3    stopped in the
                                                                     clock tree stage
============== ======= ========= ======== ============ ====== ====== ==================

The machine was shared with other jobs during each of these runs, so the
times are long. Memory grew in step with the cells, at 12 to 14 MB per
thousand cells after layout.

The FFE was laid out again in one run, from synthesis to the end of its
proof, with no restart. It took 30.5 minutes in all, at a peak of 5.5 GB,
of which the two parts of its proof took 161 s and 10 s. Synthesis gave the
same 267,051 cells as before, and the layout gave the same cell count and
the same slacks at both corners as the earlier layout on 0bff786. That
earlier run had been stopped in the router by the system's out-of-memory
handling, while other jobs held most of the machine's memory, and was
finished by running the router again from its saved global route.

The timing branch of d5a3afa (626,613 cells in synthesis, many more than
the 341,704 of 0bff786, since it now starts from the ADC samples) was not
laid out at P = 160, and only the first part of its equivalence proof ran
on it (see below). The timing branch of be00f6c, merged after these runs,
has been laid out only at P = 16, where it grew by half. Synthesized alone
at P = 160 with the settings of ``make pnr-unit`` but outside make, it came
to 888,681 cells (12,929 registers) in 4.4 minutes at 6.2 GB, again with
hints that name the register ladder alone. That is close to the whole
detector's size, so its layout and the first part of its proof can be
expected to need more time and memory than those of d5a3afa.

The whole detector was tried once. Synthesis gave 987,490 cells in about
five minutes at about 6.5 GB. Placement finished 24 minutes into the flow
(global placement alone took 12.4 minutes and 6.3 GB), and the clock tree
stage then ran for 22 minutes, at about 7 GB and with its timing repair
still under way, when the run was stopped, 52 minutes after it started.
It was stopped for time, not for memory. The routing stages had
not begun, the machine then had 4 to 6 GB free beside the other jobs, and
at the pace of its placement the rest of the flow would have taken more
than another hour. No second attempt was made, so the router's peak memory
for the whole detector is not known. At 14 MB per thousand cells it would
be near 16 GB. The detector therefore stays laid out as one sliding block,
whose boundary inside the detector the design chapter's rule for signals
between units covers, as the list above explains.

The deskew lane carries the SRAM macros of the deskew buffer (eleven
fakeram7 128 x 64 macros at P = 160), which the flow places with a halo of
2 um. The crossbar, the register block and the eye histogram have far more
port bits than cells (5,570, 8,901 and 13,730), so their core utilization
is set for the pins (10%, 3% and 1.2%) rather than for the cells. In the
crossbar most inputs feed a register through two gates, and the clock
reaches those registers about 250 ps after the edge while an input may
change 100 ps after it. The deskew lane's inputs reach the write data of
its macros, which need 50 ps of hold, through one buffer. The flow's hold
repair stops once it has added 20% more instances, so these two units and
the eye histogram get a second hold repair with the whole budget after the
clock tree (``syn/layout_hold.tcl``).

Equivalence
~~~~~~~~~~~

Each routed netlist is proved equal to the RTL of its unit in two parts.
The first proves the RTL against the synthesized netlist, with registers
free (mode replace) and the stages of the unit's synthesis as hints, so a
register that synthesis merges, removes or ties to a constant still
passes. The second proves the synthesized netlist against the routed one
register by register (mode strict). Layout adds buffers, resizes cells and
builds the clock and reset trees, but it keeps every register, so this part
only compares the logic between paired registers. Once it passes, every
register of the routed netlist acts as its twin in the synthesized one, and
the two parts together make the same claim as one proof in mode replace
from the RTL to the routed netlist. Both parts run on every unit, and the
layout check fails unless both pass. Each part may take 1,200 s, and those
of the timing branch and the whole detector 7,200 s (``PNR_EQUIV_WALL`` in
the Makefile). A proof that ends without an answer fails.

Until this change each unit was proved in one job from its RTL to its
routed netlist. The timing branch laid out on 0bff786 had no answer from
that job in its 20 minutes (exit 2), so ``make pnr`` failed on it. We
measured the parts on the timing branch of d5a3afa, whose routed netlist
at P = 160 does not exist yet:

=============================== ========= ========== =========== ============
Job                             Cells in  Wall (s)   Peak (GB)   Verdict
                                synthesis
=============================== ========= ========== =========== ============
P = 16, one job to the routed   70,657    190        2.4         proved
netlist
P = 16, first part              70,657    257        2.5         proved
P = 16, second part             70,657    29         0.6         proved
P = 160, first part             626,613   2,989      4.6         proved
P = 160, first part with three  626,613   862        5.7         no answer
inner stages named as hints
=============================== ========= ========== =========== ============

The P = 16 build is ``ajr_slicer_p16``. Its single job ran in ``make
pnr-unit``, and the other rows were run outside make with the job files
that ``tools/equiv.sh`` writes. The P = 160 rows had three threads, a memory
budget of 6 GB and a wall budget of 3,000 s (3,600 s for the last), and
ran beside other jobs. Wall times move a good deal with the load: a later
``make pnr-unit`` of ``ajr_slicer_p16`` on the same RTL, with less beside
it, took 58 s for the first part and 4 s for the second.

At P = 160 the first part alone took 2,989 s, so a single job with 1,200 s
could not have answered, whatever the layout added. The budget was the
main cause. The hints are the second. At P = 16 synthesis writes a hints
file that names the register ladder and three inner stages (cells, adders
and mapped), but at P = 160 it names the ladder alone, and the proof
reported that its time or memory ran short while it read even that. A
hints file written to name the three stages as well made the proof worse: it
dropped the ladder and ran out of its 6 GB after 862 s. The proof that
passed had the synthesis's own hints and 11 s of its budget left, which is
why the timing branch now has two hours. The second part costs little in
every unit so far, with clock recovery's two parts taking 60 s and 5 s in
its run of ``make pnr-unit`` on d5a3afa.

The second part was checked once against a planted fault, on a copy
of the routed netlist of ``ajr_slicer_p16`` with one AND gate swapped for
an OR gate: the job found the difference at the carry-save registers behind
it and failed (exit 1).

Results
~~~~~~~

The check ``syn/check_layout.py`` holds the list of units and the size each
is laid out at. For each unit it reads the per-corner slack and routing
report that the flow's final hook writes, the router's DRC count and report,
the port delays of the final constraints (``6_final.sdc``) and the verdicts
of both parts of the equivalence proof. It fails on a missing report or
section, an unparsed line, a negative setup or hold slack, an unrouted net,
a DRC violation, a port without both a minimum and a maximum delay, or a
part of the proof that did not pass. It also prints the flow's wall time,
its peak memory and the last stage that finished, summed and taken from the
stage logs.

The figures below were measured by ``make pnr`` or ``make pnr-unit`` with
``PNR_UNIT`` set to the unit, on the RTL of the commit given (slack in ps,
after extraction, with recovery and removal from ``rst_n`` counted with
setup and hold). Every port of every unit has both its minimum and its
maximum delay. The proof column gives the result of the two-part proof,
or for the timing branch of 0bff786 that of the earlier single job.

================= =================== ======= ======= ====== ======== ======= ======== ======= ======== === =========
Unit              Size                RTL     Cells   Macros WC setup WC hold BC setup BC hold Unrouted DRC Proof
================= =================== ======= ======= ====== ======== ======= ======== ======= ======== === =========
ajr_lane_mgr      shipped             d5a3afa 3,992   0      +194.4   +10.1   +620.8   +7.4    0        0   two parts
ajr_freq_share    shipped             d5a3afa 1,520   0      +664.4   +36.0   +1,354.6 +6.8    0        0   two parts
ajr_health        shipped             e975c27 8,740   0      +432.9   +35.8   +1,276.5 +39.8   0        0   two parts
ajr_marker        shipped             d5a3afa 14,043  0      +671.3   +20.3   +847.1   +7.8    0        0   two parts
ajr_cdr           shipped             be00f6c 11,523  0      +80.0    +11.7   +1,096.8 +39.8   0        0   two parts
ajr_xbar          shipped             d5a3afa 42,163  0      +1,072.5 +68.3   +1,560.0 +57.4   0        0   two parts
ajr_csr           shipped             e975c27 29,852  0      +1,267.5 +67.7   +1,663.5 +45.0   0        0   two parts
ajr_adapt         shipped             d5a3afa 11,613  0      +943.3   +25.2   +1,519.1 +19.2   0        0   two parts
ajr_frontend      shipped             d5a3afa 41,602  0      +867.4   +76.7   +1,472.5 +35.6   0        0   two parts
ajr_deskew_lane   shipped             d5a3afa 7,604   11     +851.9   +20.9   +933.6   +25.4   0        0   two parts
ajr_eye_hist      shipped             d5a3afa 32,143  0      +1,427.8 +53.6   +1,690.5 +37.7   0        0   two parts
ajr_mlse_block    shipped             e975c27 116,343 0      +714.2   +47.6   +1,412.9 +14.9   0        0   two parts
ajr_ffe_p32       P = 32, 8 taps      e975c27 40,731  0      +722.8   +54.0   +1,408.0 +48.1   0        0   two parts
ajr_ffe           shipped             d5a3afa 428,695 0      +338.4   +48.8   +1,236.5 +31.2   0        0   two parts
ajr_slicer_p16    P = 16, 8 taps      be00f6c 119,378 0      +519.7   +50.0   +1,367.1 +18.5   0        0   two parts
ajr_slicer        shipped             0bff786 398,656 0      +114.9   +51.3   +1,104.2 +22.0   0        0   no answer
ajr_deskew_p32_l2 2 + 1 lanes, P = 32 e975c27 7,171   9      +1,223.3 +34.5   +1,645.4 +23.0   0        0   two parts
================= =================== ======= ======= ====== ======== ======= ======== ======= ======== === =========

Cells are counted after layout, with tap cells and the buffers of the
layout but without fill. The crossbar grows from 16,133 cells in synthesis
to 42,163 with its 14,918 hold buffers. A net counts as routed when it
carries a wire.

Every row but that of the shipped timing branch was measured on the design
as it stands.
Frequency sharing, the front end, the deskew lane, the detector block and
the FFE each ran in its own ``make pnr-unit``, and the lane manager, the
marker unit, the adaptation unit, the crossbar, the eye histogram, the
two-lane deskew buffer and the reduced FFE in one ``make pnr``, on two
threads (four for the FFE). Those whose RTL had not changed since their
last layout gave the same cell counts and slacks as before, to the tenth
of a picosecond. The health monitor and the register block were laid out
again in one ``make pnr`` on e975c27, after the health monitor's
error-energy check and its register were merged. Clock recovery and the
timing branch at P = 16 were laid out again in one ``make pnr`` on
be00f6c, after clock recovery's limits on its correction and the timing
branch's new RTL were merged. The timing branch at P = 16 now comes to
105,283 cells in synthesis (70,657 on d5a3afa), and its two proof parts
took 109 s and 4 s. The timing branch's shipped row is of 0bff786, laid
out in its own run of ``make pnr`` on four threads. Its RTL has changed since, so
that row does not describe the design as it stands.

Earlier, the table was gathered in one ``make pnr`` over the first thirteen
units, a second run over the four units that had failed in it, after their
settings were changed (the settings of the other nine did not change), and
a third run over the two-lane deskew buffer, which was added last. In the
first run the adaptation unit's 2,424 pins did not fit on the edge of its
core at 45% utilization, and with the flow's hold repair alone the crossbar
missed hold by 72.7 ps at the slow corner and 15.6 ps at the fast one, and
the deskew lane by 17.0 ps at the slow corner (on the write data of a
macro). The eye histogram's first try stopped on a wrong option of the
second hold repair. On two to four threads, a unit other than the large
ones took one to six minutes to lay out after synthesis.

Gate-level simulation
---------------------

``make gates`` runs two netlists, both synthesized at the slow corner without
layout and simulated with the cell models of the kit and no delays.

The front end (``gates-unit``) runs its own unit test in four states. Every
register starts unknown, and the test checks that ``fe_valid``,
``agc_gain`` and ``agc_settled`` are known once reset ends, then checks
every output sample against its model over 8,811 beats.

The one-lane top at P = 32 (``gates-top``, ``ajr_top_p32_l1``) is
synthesized whole, to 674,307 cells with 70,944 registers and six SRAM
macros, and runs twice:

1. From unknown state, in four states (``dv/gates/tb_top_reset.sv``). Every
   register and every macro word starts at x. The testbench clocks four
   cycles without reset and fails unless some control output is then
   unknown, so a run that does not start from x cannot pass. It then holds
   reset for 16 cycles, sends 2,000 beats of random ADC words to both
   lanes and reads every word of the global register window and of both
   lanes' windows (384 reads). In every cycle after reset, every output but
   the payload ``m_axis_tdata`` must be known (``pi_code``,
   ``ref_pi_code``, ``m_axis_tvalid``, ``m_axis_tuser``, ``pready``,
   ``pslverr``, ``irq``, ``lm_status``, ``lm_req_valid``, ``lm_req`` and
   ``lm_rsp_ready``), and so must ``prdata`` on every read.
2. Through the C++ bench, with the arguments of ``top_one_lane`` (the
   ``traffic`` test, seed 4, 5,000 beats after bring-up). The simulator
   builds a C++ harness in two states only, so this run starts from
   registers drawn at random and cannot show x.

========================================= ===================================
Run                                       Result
========================================= ===================================
Unknown before reset                      ``pi_code``, ``ref_pi_code``,
                                          ``m_axis_tvalid``, ``m_axis_tuser``,
                                          ``irq``, ``lm_status``,
                                          ``lm_req_valid``, ``lm_req``
Cycles checked after reset                3,536, none with an unknown control
                                          output
Register reads                            384, none with unknown data
Bench, ``traffic``                        passes: group up at cycle 8,426,
                                          14,426 beats, 191,968 payload
                                          symbols checked, no error
========================================= ===================================

The bench's log on the netlist is the same, line for line, as its log on
the RTL in ``top_one_lane``. The target took 15 minutes on three threads beside a layout
run: 9 for synthesis, 1 for the four-state run, 4 to build the bench and 1
to run it.

To see that the four-state check can fail, it was run once by hand on a
copy of the netlist in which the reset pin of one register (bit 0 of
``IRQ_STATUS`` in the register block) was tied high. This is a deliberate
test bug and is not part of the target. The copy failed at the read of
``IRQ_STATUS``, whose bit 0 read as x. The interrupt output itself stayed
known, because the enable register is reset to zero.

The four-state run covers reset and free-running traffic without markers,
so the lanes never lock and no lane event, remap or register write happens
in it. Those are run only by the bench, in two states, where an unknown
value would show as an arbitrary 0 or 1. Neither run has delays, and the
top's netlist is not laid out.

Known limits
------------

* ``make synth`` of the shipped build fails on the layout estimate, which
  misses the clock by 40 ps from the register block's soft-reset bit to
  the lane's ``lane_cfg`` port (run on 9be0ebd, case T14). Every unit and
  every signal between units meets the clock before repair in that run, by
  60 ps at least. A higher synthesis effort was not tried.
* The margins stay in the layout estimate, so the estimate is pessimistic
  by up to the margin on those paths. They are sized to the spread of the
  draws seen so far (up to 413 ps on a unit whose text did not change), and
  a new draw can still take a unit without a margin under zero.
* ``make synth-repeat`` has not yet passed on the shipped build, since each
  run fails on the layout estimate. The last pair of runs, on 9be0ebd, gave
  the same record of inputs, the same netlist and the same tables.
* The unit layouts keep the uniform 1.0 ns port delays, so the signals that
  the design chapter lists with shares are timed end to end only by the
  synthesis of the whole top, where a path across the lane's border is
  timed against synthesis's estimate of that border.
* The health monitor synthesized alone misses the clock by 155 ps at the
  closed-eye limit, because its thresholds are then ports with the full
  input delay. In the lane they come from registers.
* No whole block is laid out, not even the smallest top (one lane at
  P = 32, 674,307 cells), so no layout covers a path between units. The
  detector is laid out as one of its ten sliding blocks, so its window and
  output registers have no layout. The whole detector was tried once and
  stopped in its clock tree stage, so its routing and its peak
  memory are not known. The whole deskew buffer is laid out at the size
  of the two-lane build.
* The timing branch as it stands (be00f6c) has no layout and no proof at
  P = 160. Its RTL of d5a3afa was proved against its synthesized netlist
  at P = 160 only outside make, in 2,989 s of a 3,000 s budget, and the
  second part of that proof never ran, since that RTL was not laid out at
  P = 160 either. The layout at
  P = 160 in the table is of 0bff786 and has no equivalence answer, so
  ``make pnr`` has not yet passed on the timing branch.
* The top-level netlist runs from x in four states only through reset,
  random ADC words and register reads. The bench's test on it runs in two
  states.
* The two-step detector was measured with the front end before its
  recoding, and the lane figures move by 100 to 200 ps between runs.
