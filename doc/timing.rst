Synthesis, timing and layout
============================

The design is synthesized at the ASAP7 slow corner for the 3.0117 ns period
and laid out unit by unit with the stock OpenROAD flow. This chapter gives
the constraints, how the design is built to meet them, and the synthesis,
layout, equivalence and gate-level figures. Every synthesis and layout
figure below was measured on the design of commit a0fd7c1, except where
the text names another commit. The tools behind each step and their versions are listed in
tools/.

Constraints
-----------

Every block and every unit laid out alone has the same clock and maximum
port delays (``syn/ajr_top.sdc``). The minimum delays differ, because a
top's ports are those of the interface chapter while a unit's neighbours
sit on the same clock tree. All times are in picoseconds.

=========================== ============ ===================================
Constraint                  Value (ps)   Applies to
=========================== ============ ===================================
Clock period                3,011.7      ``clk``
Clock uncertainty, setup    21.2         ``clk``, every path
Clock uncertainty, hold     5            ``clk``, every path
Input delay, maximum        1,000        every input but ``clk``, from the
                                         ideal edge
Output delay, maximum       1,000        every output, from the ideal edge
Input delay, minimum        100          every input of a top but ``clk``,
                                         from the ideal edge
Output delay, minimum       -100         every output of a top, from the
                                         ideal edge
Input delay, minimum        30           every input of a unit laid out
                                         alone but ``clk``, from the clock
                                         at the reference register
Output delay, minimum       -35          every output of a unit laid out
                                         alone, from the clock at the
                                         reference register
=========================== ============ ===================================

The clock uncertainty is that of the interface specification, section
"Clocking and the PHY contract". It holds the code step, the PHY's period
jitter and our own tree's jitter, and every stage of the layout times with
it at both corners. The layout check fails if the final constraints of a
layout carry no setup or no hold uncertainty on ``clk``, or a setup
uncertainty no larger than the 1.18 ps code step.

A unit's inputs come from registers of other units, whose clock comes from
the same tree as its own. The launching register's clock therefore arrives
about when the clock reaches the unit's own registers, and its output
changes one clock-to-output later. We model that with ``-reference_pin``.
The minimum delays of a unit count from the clock's arrival at one of its
own registers, the first in the order of names (the reference register),
and the value is the smallest clock-to-output of a register of the kit at
the fast corner (32.2 ps for ``DFFHQNx1_ASAP7_75t_R``). An output must
likewise stay until the receiving register's hold has passed, which is at
most 34.6 ps at the fast corner. For example, in the crossbar's layout
the clock reaches its registers 229 to 259 ps after the edge at the slow
corner and 133 to 153 ps at the fast one (``6_clock_latency.rpt`` of
``make pnr``), and an input counts as changing 30 ps after the reference
register's clock at each corner. A virtual clock
could not model this, because its latency is a single value for both
corners, while the tree at the slow corner is over 100 ps later.

The model assumes that the neighbouring registers' clock arrives with the
unit's own, so a unit whose tree is much earlier than its neighbours' could
still miss hold at its ports in the whole block. Two units that each meet
their own checks are safe together, because the receiving unit's input
check alone keeps a path between them clear of hold, and so does the
sending unit's output check for a receiving register with the usual hold. A macro's longer hold (50 ps for the deskew buffer's SRAM) is left to
the receiving unit's input check.

Synthesis reads ``syn/ajr_synth.sdc``, which sources these and adds one
exception: every path from ``rst_n`` is false. The reset is not buffered
before placement, so synthesis would see one net into every register and
stretch the clock for it. The layout builds the reset tree and times
recovery and removal from ``rst_n`` with setup and hold at both corners.

Synthesis also builds a few paths for less than the clock. On the shipped
top and the lane, ``make synth`` gives clock recovery's loop registers
(``phase``, ``step`` and ``ki_term``) a margin of 350 ps, the registers of
its sums of F (``base_run``, ``room_up_run`` and the others, with their
start copies) 300 ps, and its ``drift``, its ``integrator`` and the timing
branch's ``pd`` 150 ps (``syn/synth_margins.txt``). On the shipped top alone, the lane
manager's ``keep``, ``map`` and ``lanes_active`` get 200 ps
(``syn/synth_margins_top.txt``). Synthesis trades any spare time on a path
for area until its layout estimate just meets the clock, and on these paths
the timing before repair of the shipped build is far more pessimistic than
the estimate, so their slack before repair would land near or under zero.
The margin is taken off again before the reports, so every slack before
repair in the tables below is against the clock. The layout estimate keeps
it, so it is pessimistic by up to the margin on those paths.

On the shipped top, ``make synth`` also builds the whole design for 96% of
the period (``SYNTH_PERIOD_SHARE``). The estimate's closing figure still
counts against the clock, so each path keeps what the shorter aim left it,
about 95 ps in the lane and 39 ps in the shared units (the run's
``estimate.txt`` gives the figure of each module). Without it the margined
paths sat at zero in the estimate, and a lane register that drives a port
into logic on the far side sat below zero (next section).

Signals between units follow the rule of the design chapter (section
"Signals between units"): a signal leaves its unit from a register, or the
design chapter lists it with the share of the period that each side may
use. A signal that leaves from a register reaches the next unit's port
about 150 ps after the edge, well inside the 1.0 ns that the receiving
unit's layout assumes, so the unit layouts compose. The signals with
shares are timed end to end only by the synthesis of the whole top.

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
fails unless both runs pass and give the same record of inputs, netlist and
tables. Any change of the text draws the cells anew, also in units whose
RTL did not change, and the figures before repair then move by 100 to
200 ps (400 ps has been seen). A unit therefore needs a margin of that size
to stay positive from one commit to the next, and a figure belongs to the
commit it was measured on.

Shipped build
-------------

``make synth`` synthesizes ``ajr_top`` with 8 + 1 lanes, P = 160 and 12
taps. The lane is kept as one module and reused for the nine lanes, and the
units inside it are grouped as ``u_lane/u_x`` over all lanes. A path that
crosses the lane's border is timed only by synthesis's estimate of the
border. The target writes the table below to ``build/synth/units.rst`` from
the synthesis reports and fails on a missing report, an unparsed line, a
unit without a figure, a design's worst slack that no unit holds, or a
negative slack, the layout estimate's included. On the shipped top it also
writes ``build/synth/signals.rst``, with one row for each signal between
units that ``syn/unit_signals.txt`` lists: the number of its source
registers, the worst slack of the paths that start at them, wherever they
end, and whether those paths cross the lane's border (timed against
synthesis's estimate of the border), stay inside the lane or stay among the
shared units (both timed flat). A row whose registers are not found, or
whose slack is negative, fails the target. A signal that leaves no register
of its own (``healthy``, ``good_now`` and the other signals with shares in
the design chapter) is covered by the rows of the registers it is formed
from, whose worst slack is a lower bound of the slack of its path.

``make synth`` ran on dfe96cd, whose sources are those of the design as it
stands, with the clock uncertainty, in a fresh clone on three threads: 786 s of CPU time by
synthesis's count and 16.9 minutes from start to table, at a peak of
10.8 GB. The design comes to 17,027,729 cells, 1,801,118 of them registers.
Every unit meets the clock before repair, clock recovery by the smallest
margin (+13 ps at ``drift``), and so does every one of the 48 rows of the
signals between units, the worst by 17 ps (clock recovery's ``step``
across the lane's border). The layout estimate meets the clock by 26 ps,
with its latest path from the marker unit's ``lane_id`` into the lane's
status port, so the target passes. The same text with ``SYNTH_SEED=1``
met the estimate by 40 ps but put the lane manager's ``keep`` at -96 ps
before repair (case T24), so the pass holds for the default draw and not
for every draw. ``make synth-repeat`` was last run on 43ba981, before the
uncertainty: both runs gave the same record of inputs, netlist, unit table
and signal table, 321 s of CPU time each.

==================== ========== =================================================================================
Unit                 Slack (ps) End point
==================== ========== =================================================================================
(top)                +1115      ``good_status[8]$_DFF_PN0_/D``
u_csr                +1198      ``u_csr.lane_regs[1666]$_DFFE_PN0P_/D``
u_deskew             +492       ``u_deskew.g_lane[8].u_lane.state[0]$_DFFE_PN0P_/D``
u_eye_hist           +1143      ``u_eye_hist.hits[226]$_DFF_P_/D``
u_freq_share         +693       ``u_freq_share.lane_transfer[9]$_DFF_PN0_/D``
u_lane               +1515      ``g_lane[0].u_lane/hunt_restart$_DFF_PN0_/D``
u_lane/u_adapt       +427       ``g_lane[0].u_lane/u_adapt.tap_acc[4][21]$_DFFE_PN0P_/D``
u_lane/u_cdr         +13        ``g_lane[0].u_lane/u_cdr.drift[29]$_DFF_PN0_/D``
u_lane/u_ffe         +408       ``g_lane[0].u_lane/u_ffe.products[19950]$_DFF_P_/D``
u_lane/u_frontend    +416       ``g_lane[0].u_lane/u_frontend.fe_data[1172]$_DFF_P_/D``
u_lane/u_health      +464       ``g_lane[0].u_lane/u_health.limit[27]$_DFF_PN1_/D``
u_lane/u_marker      +689       ``g_lane[0].u_lane/u_marker.out_marker_good$_DFF_PN0_/D``
u_lane/u_mlse        +544       ``g_lane[0].u_lane/u_mlse.g_block[8].u_block.g_step[13].branch_q[154]$_DFF_P_/D``
u_lane/u_phase_watch +998       ``g_lane[0].u_lane/u_phase_watch.diff[0]$_DFF_PN0_/D``
u_lane/u_slicer      +115       ``g_lane[0].u_lane/u_slicer.offset_new[116]$_DFF_P_/D``
u_lane_mgr           +151       ``u_lane_mgr.u_repair.keep[6]$_DFF_PN0_/D``
u_reset_sync         +2848      ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar               +412       ``u_xbar.m_axis_tdata[1940]$_DFF_PN0_/D``
==================== ========== =================================================================================

The timing branch of case T22 meets the clock before repair by 115 ps here
(+136 ps on 43ba981, +68 ps for the branch before it on fffa291). Alone at P = 160, with
``SYNTH_MARGINS`` set to ``syn/synth_margins_slicer.txt``, which gives
``pd`` the shipped build's 150 ps, it met by 13 ps at ``pd`` and by 51 ps
in its products stage, on d2ce09b. The run took 1.8 minutes on three
threads at 2.2 GB.

======================================= ========= ========= ===========
Run at P = 160                          Cells     Registers Slack (ps)
======================================= ========= ========= ===========
``make synth``, alone, ``pd`` margin    501,031   34,104    +13
synthesis step of ``make pnr-unit``     499,577   33,889
``ajr_ffe`` in the same step            267,051   30,812
======================================= ========= ========= ===========

The branch before it came to 944,712 cells and 47,906 registers in the
synthesis step of ``make pnr-unit``. The worst path alone runs from a
decision copy of the values into the error fields of ``pd``. Clock
recovery fell from +109 ps on fffa291 to +23 ps on 43ba981 with the same
text, which lies inside the spread that the reading notes above give.

Among the signals between units the worst are clock recovery's ``step``
(+17 ps), the lane manager's outputs (``lane_mgr_out``, +151 ps) and ``pd``
across the lane's border (+219 ps).

Paths across the lane's border
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis builds the lane once and gives each of its ports a time at the
border, from its estimate of the logic on both sides. A register that
drives a port of the lane straight into logic on the far side is given
little more than its own delay, about 127 ps. The lane as built then reaches
a heavily loaded port 20 to 30 ps later, because the register (the
library's only flip-flop with an asynchronous reset, of the smallest
drive) and one inverter drive the port's whole load. A copy of such a
register with no other load does not help. The lane's copy of the MSE
(``mse_status``) had no other load and missed in the same way. Where the timing allows, we
therefore put the register past the border instead, so that nothing but a
register reads the port on the far side.

On a0fd7c1 the estimate missed by 32 ps from the lane's ``good_q`` into
``lane_stat``, by 30 ps from the health monitor's ``acq_failed`` into the
same port, by 26 ps from the timing branch's ``pd`` into the lane's port
towards the eye histogram, and by 2.5 ps from the lane manager's
``hunt_restart`` into the lane. The good, failure and failure-cause bits of
``LANE_STATUS`` now come from registers in the top, loaded from the lane's
``good_now`` and status, and the eye histogram takes every lane's
decisions through a register stage in the top, one beat late (case T19).
The MSE of the lane's status now passes a register in the top in place of
the lane's copy, and each lane registers the lane manager's next
``hunt_restart`` where it enters, so both paths end at a register past the
border in the same cycle as before (case T24).
In the runs on e0f8088 and fffa291 none of the first three paths is among
the estimate's four latest paths of its kind, so their slack is above the
fourth's but not known. Synthesis reports no more than four paths of each
kind. The estimate's worst paths in the first run on 43ba981 are these.

================================================ ========== ====================================
Path                                             Slack (ps) Note
================================================ ========== ====================================
clock recovery's ``tracking`` out of the lane    -54.8      register and an INVx8, 22 loads
``mse_status`` to ``lane_stat`` (three bits)     -33.3 to   register and one inverter
                                                 -34.0
``hold_failed`` through the lane to ``good_now`` -9.8
================================================ ========== ====================================

On fffa291 the worst was ``mse_status`` at -21 ps and ``tracking`` met, and
on e0f8088 ``tracking`` missed by 69 ps, so the border's worst path moves
with each draw of the cells. Moving every status and control signal of the
lane past the border (case T23) cleared the status paths in one run, but
the estimate then missed by 34.6 ps at the marker unit's ``beat_marker``
into the deskew buffer and the lane manager fell to -133 ps before repair,
so that change was not kept. A higher synthesis effort moved the border
paths of a 2 + 1 build by less than 2 ps.

With the shipped top built for 96% of the period, the run on dfe96cd left
the estimate's four latest border paths 65 to 69 ps short of the aim and
26 to 30 ps inside the clock: the marker unit's ``lane_id`` into the
lane's status port (``MARKER_ID``) and the lane's own ``lane_reset`` out
of the lane. Those registers still drive logic past the border, so these
paths pass by the time that the shorter aim leaves the lane (95 ps), not
by their structure (case T24).

How the design meets the clock
------------------------------

Most units meet the clock with plain registers between their stages. The
places below needed a structure of their own. Each names its case in the
review table of the design review, which gives the failing figure, the
change and the test that covers it.

* The lane registers its settings where they enter (``offset_setting``,
  ``trim_setting``, ``train_setting`` and the others) and the health
  thresholds (``mse_thresh_q`` to ``acq_timeout_q``, T4), so no path
  starts at a setting with less than a full beat. The MSE of the lane's
  status is read from a register in the top, loaded from the health
  monitor's ``mse`` (T11, T24).
* The front end's input stage is inside the timing loop's round trip, so
  it keeps a single beat. The offset is folded into a per-beat bias and the
  gain is recoded once per beat into six radix-4 digits, so each sample
  only selects x or 2x, inverts it and adds. The results are bit-exact, and
  the AGC loop delay is seven beats.
* The adaptation unit registers its step size from the shift setting and
  the training state, so the step follows the state by one beat.
* Frequency sharing sums F from the registered share (T1), decides its
  transfer a beat ahead and holds it in a register (T6). Each lane gets its own register copy of F, its valid, the
  transfer and the common step, loaded in the same beat (T12, T13).
* Clock recovery takes the lane's registered signal detect (T9), reduces
  the detector to two carry-save rows that serve the clamp, the phase, the
  step and the integral path, registers its start values apart from its
  sums of F and writes the sums after the detector's tree as prefix adders
  (T10). The integral term is registered as zero in every beat that the
  integrator does not take it, so the integrator's sum starts from
  registers alone. Its loop registers, its sums of F, its ``drift`` and
  its integrator carry the synthesis margins above (T10, T13, T24).
* The timing branch splits its entry into a products stage and a values
  stage (T8). Its decision stage runs the chosen pulse model at every
  position and all three at eight positions, without a register inside,
  because one would make the round trip six beats. The values stage loads a
  register copy of every value for each previous level and each model that
  its position runs, every position has its own copy of the thresholds and
  expected levels, each path composes its two newest steps from tables,
  and at the eight positions the registered model choice selects the chosen
  model's paths before their best-path flags arrive (T18, T22).
* The marker search finds the earliest candidate within each group of 16
  offsets in its first stage, so the second stage only picks the earliest
  group (T2).
* The good bit of ``LANE_STATUS`` is read from a register, one cycle late,
  which the interface specification states (T3). That register sits in the
  top, past the lane's border, and so do those of the failure bit and its
  causes. The eye histogram takes every lane's decisions through a register
  stage in the top as well (T19, see "Paths across the lane's border").
* The register block decodes a request in the setup phase and registers
  one-hot selects, so the access cycle only ORs the selected words onto the
  read data. The deskew buffer forms the joining distance and its window
  check once for all lanes and registers them a beat ahead (T5).
* The lane registers its soft reset on entry, in one copy for each unit,
  and takes the ADC's valid for every use from its own register (T7, T15,
  T16).
* The MLSE runs one add-compare-select step per pipeline stage. Two steps
  per stage would save about a fifth of the lane's registers but missed the
  clock by 150 ps before repair.

The deskew buffer's SRAM words are behind the RAM wrapper, and the layout
places them as fakeram7 128 x 64 macros.

Layout
------

``make pnr`` lays the design out unit by unit, and the one-lane top at
P = 32 whole. Each unit is synthesized alone and laid out by the stock
OpenROAD flow from ``syn/config.mk`` and ``syn/ajr_top.sdc``, with the slow
corner (WC) and the fast corner (BC) both timed after extraction. Neither
the flow nor its settings limit the size of a layout. The limit is the
memory, disk and time of the machine that runs it. We lay out one unit at
a time, on four threads.

The layout check (``syn/check_layout.py``) holds the list of units and the
size each is laid out at, and ``make pnr`` takes its list from there, so
it lays out exactly the units that it checks. Every unit of the lane and
every shared unit is laid out alone at its shipped size, and the FFE and
the timing branch also at a reduced size, except the whole deskew buffer.
With its shared aligner it is laid out at the size of the two-lane build
(``ajr_deskew_p32_l2``, nine macros). The shipped one holds nine deskew
lanes of about 8,800 cells and 11 macros each, and the deskew lane is laid
out alone at its shipped size. The detector is laid out whole
(``ajr_mlse``) and as one of its ten identical sliding blocks
(``ajr_mlse_block``). The one-lane top at P = 32 (``ajr_top_p32_l1``, the
build that ``make gates`` runs) is laid out whole, so that the paths
between its units are timed after routing, and it holds the two units that
have no layout of their own: the reset synchronizer (two registers) and
the lane's own logic around its units. The shipped build (17.0 million
cells in synthesis) and one lane alone at P = 160 have no layout.

The deskew lane carries the SRAM macros of the deskew buffer (eleven
fakeram7 128 x 64 macros at P = 160), which the flow places with a halo of
2 um. The crossbar, the register block and the eye histogram have far more
port bits than cells (5,570, 8,901 and 13,730), so their core utilization
is set for the pins (10%, 3% and 1.2%) rather than for the cells.

A unit's minimum port delays count from the clock at its reference
register (section Constraints). They used to count from the ideal edge, as
the top's still do, and then an input of the crossbar looked as if it
changed 100 ps after the edge while the clock reached its registers about
250 ps after it. Most of the crossbar's inputs feed a register through two
gates, so hold repair gave it 14,918 hold buffers against 16,133 cells in
synthesis, and the crossbar, the eye histogram and the deskew lane needed
a second hold repair after the clock tree because the flow's repair stops
once it has added 20% more instances. With the
reference register that limit is not reached, and the second repair is
gone. The table gives the hold buffers that the repairs inserted in the
five units with the most port logic, from ``make pnr`` with those units in
``PNR_UNITS``, on c15bba1 before the change and on 778a7f5 after it. The
netlists are the same in both runs, byte for byte, because synthesis does
not read the minimum delays.

================= ============ ============= ================= ================
Unit              Synthesis    Hold buffers, Hold buffers,     Cells after
                  cells        from the edge from the register layout
================= ============ ============= ================= ================
ajr_xbar          16,133       14,918        143               27,561
ajr_eye_hist      12,716       1,653         131               30,606
ajr_deskew_lane   3,136        1,977         31                5,649
ajr_csr           11,661       4,214         307               25,824
ajr_cdr           9,506        84            0                 11,439
================= ============ ============= ================= ================

On the design of 5919f2c the crossbar, the eye histogram and the deskew
lane gave the same hold buffers and slacks again. No unit laid out on it
reached the repair's limit, whose warning none of the logs holds, so no
row needs the second repair (section Results).

The whole detector's placement is not timing-driven (``GPL_TIMING_DRIVEN =
0`` in ``syn/config.mk``, for this unit and the one-lane top). The
timing-driven passes run the resizer over the whole block several times
during global placement, and the flow repairs setup after the clock tree
and again after global route in any case. A first attempt with
timing-driven placement, on d5a3afa, was stopped for time in its clock
tree stage after 52 minutes on a busy machine. A run on eab9d29 without
the repair after global route (``SKIP_INCREMENTAL_REPAIR``) was routed in
14.6 minutes of flow but missed hold at both corners (-35.0 ps at WC and
-18.4 ps at BC), so that repair stays.

In the run on the design of 5919f2c the two hold repairs added 4,585
buffers, where they added 174,378 on eab9d29 with the minimum port delays
counted from the ideal edge, and the detector grew from 987,490 cells in
synthesis to 1,060,243. The first part of its proof, not the router, sets
the peak of the run (15.0 GB).

One-lane top
~~~~~~~~~~~~

``make pnr-unit PNR_UNIT=ajr_top_p32_l1`` synthesizes the one-lane top and
lays it out in one piece, with its six deskew macros. Synthesis keeps each
unit that the top places as a module of its own, with the ports of the
text (``PNR_KEEP_ajr_top_p32_l1`` in the Makefile), and the flow flattens
the netlist for placement. Synthesized flat, the top had joined and
removed registers across the units' borders (the eye histogram's copy of
the decisions against the timing branch's, clock recovery's against
frequency sharing's), and the first part of its proof gave no answer in
any of six runs, the last after 7,111 s of its 7,200 s budget. Kept apart,
each unit is proved on its own (section Equivalence). The top's ports are
the block's ports, so they keep the minimum delays of the interface
chapter, from the ideal edge. Its placement is not timing-driven, as for
the whole detector, and it reads the same ``syn/config.mk`` as the units,
at the utilization of a unit with macros (30%).

The run below is the one-lane top's row of ``make pnr`` on the design as
it stands, on four threads. Synthesis times the top at -85.8 ps before
repair, and the layout meets setup and hold at both corners, but the
first part of the proof fails on one job, so the layout check fails on
the top and ``make pnr`` fails. The box-pin check, the glue and both jobs
of thirteen units passed. Clock recovery's first job (its RTL against its
own synthesis) passed in 9 s, but its second (that synthesis against its
module in the top, register by register) ended with no answer after 12 s
on unmatched registers: synthesized alone, clock recovery had merged one
bit of ``idle_down`` and tied seven bits of ``idle_up`` and ``idle_down``
to constants, which its module in the top keeps. A run of that job by
hand in mode replace, where registers need no partner, gave no answer in
its 900 s. In a run of the same scripts on 5284da4, before the integral
term was registered apart, every job passed (1,290 s at 3.9 GB).

=============================== ===========================================
Figure                          Value
=============================== ===========================================
Cells                           881,384 in synthesis (99,793 registers),
                                988,858 after layout, six macros
Setup slack, WC / BC            +198.0 ps / +1,199.8 ps
Hold slack, WC / BC             +31.6 ps / +8.8 ps
Unrouted nets, router DRC       0, 0
Hold buffers                    40,555 (26,910 after the clock tree and
                                13,645 after global route)
Flow                            25.1 minutes, peak 9.8 GB
Synthesis                       354 s of CPU time
Proof, RTL to synthesis         not proved: 29 of its 30 jobs passed in
                                1,367 s at a peak of 3.9 GB, and clock
                                recovery's second job gave no answer
Proof, synthesis to layout      passed, in 37 s at 1.7 GB
=============================== ===========================================

The top's inputs count from the ideal edge while its tree reaches the
registers about 500 ps after it at WC, so a share of the hold buffers
serves the port paths. We did not measure how they divide between port
paths and paths between registers. The earlier flat top (1,008,799 cells
after layout on bc2bb92) met the clock by +346.5 ps at WC, so keeping the
units apart cost 148 ps of the top's setup slack.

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
of the timing branch, the whole detector and the one-lane top 7,200 s
(``PNR_EQUIV_WALL`` in the Makefile). A proof that ends without an answer
fails. The second part was checked once against a planted fault, on a copy
of the routed netlist of ``ajr_slicer_p16`` with one AND gate swapped for
an OR gate: the job found the difference at the carry-save registers
behind it and failed (exit 1).

The first part also guards the clears. By default it looks for pulses
on clears that the RTL does not have. For a unit in
``PNR_PLAIN_CLEARS`` (the one-lane top) it checks their form instead.
Every clear of the synthesized netlist must then come from ``rst_n`` or
from the last stage of a synchronizer, through buffers, inverters and
gates with ties, and pulses are not looked for. Recovery and removal on
those clears are timed by the layout, which counts them with setup and
hold. The verdict then says ``clears by form``, and so does the layout
check. On small probes this form check rejected a clear driven by a
register that was no synchronizer, and the first part found the
difference in a copy of a synthesized synchronizer whose second stage
was fed from the tie cell, so it still catches a shortened synchronizer.

Where synthesis keeps the units apart (the one-lane top), the first part
is a set of jobs that together make its claim. The glue job proves the
RTL of the top, with every kept unit a black box, against the netlist
without the units' modules, so every wire between the units, the ports and
the top's own registers is compared. A check of the netlist first finds
every box's clock and reset pin on an input of the top or on a net that
also clocks or clears a register of the glue, whose form the glue job
checks. Each unit then has two jobs: its RTL, at the parameters with which
the top places it, against a synthesis of the unit alone (mode replace,
with that synthesis's stages as hints), and that netlist against the
unit's module in the top's netlist register by register (mode strict). The
lane manager takes type parameters, which a black box cannot carry, so it
stays in the glue's job. All jobs share the part's wall budget, none may
take more than 900 s, and the part passes only if every job does. The
layout check reads every job's line and fails on any that did not pass.

Results
~~~~~~~

For each unit of its list the layout check reads the per-corner slack and
routing report that the flow's final hook writes, the router's DRC count
and report, the extracted parasitics, the final constraints
(``6_final.sdc``) and the verdict of every job of the equivalence proof.
It fails on a unit of its list with no layout, a report older than the
start of the ``make pnr`` run, a missing report or section, an unparsed
line, a negative setup or hold slack at either corner, an unrouted net, a
DRC violation, a clock period, clock uncertainty or port delay other than
``syn/ajr_top.sdc`` states (a top with the interface's minimum delays, a
unit with those counted from its reference register), a port without both
a minimum and a maximum delay, a constraint of any other kind (a timing
exception or a second clock), a clock that is not propagated, or a proof
job that did not pass. It also prints the flow's time and peak memory by
stage, summed from the stage logs.

Every row below comes from one plain ``make pnr`` in a fresh clone on
four threads, started on fcc8e34, on the design as it stands, with the
clock uncertainty. The disk of the machine filled while the FFE was in
its floorplan, so that row was laid out again by ``make pnr-unit
PNR_UNIT=ajr_ffe`` in the same folder while the run went on, and the
layout check of the run took it as a report of the run. Before the
two-lane deskew buffer started, the clone was brought to 4871803, which
changes only how the one-lane top is synthesized and proved and how the
check reads a verdict, so the earlier rows ran the same commands. Every
row routed every net with no router DRC violation, kept the stated clock,
uncertainty and port delays, and every row but the one-lane top passed
every job of its proof (section "One-lane top"). Slacks are
in ps after extraction, with recovery and removal from ``rst_n`` counted
with setup and hold. The flow's minutes are the sum of its stage times and
leave out synthesis and the proof. The proof's figures are those of its
first part, and the second took 30 s at 1.9 GB or less.

================= =================== =============== ============ ====== ============ ======== ======= ======== ======= ========== ========= =============
Unit              Size                Synthesis cells Layout cells Macros Hold buffers WC setup WC hold BC setup BC hold Flow (min) Peak (GB) Proof (s, GB)
================= =================== =============== ============ ====== ============ ======== ======= ======== ======= ========== ========= =============
ajr_lane_mgr      shipped             3,000           3,916        0      31           +243.3   +12.1   +639.6   +16.4   0.3        0.4       2, 0.2
ajr_freq_share    shipped             2,045           3,642        0      38           +1167.9  +10.2   +1612.2  +11.4   0.3        0.4       2, 0.2
ajr_health        shipped             7,779           9,317        0      6            +426.0   +19.8   +887.8   +19.0   0.6        0.4       12, 0.4
ajr_marker        shipped             11,577          13,884       0      324          +580.5   +10.3   +795.8   +14.3   0.7        0.4       22, 0.5
ajr_cdr           shipped             9,518           11,409       0      3            +88.1    +12.7   +1077.1  +16.7   0.5        0.4       14, 0.5
ajr_phase_watch   shipped             191             315          0      0            +487.7   +15.5   +932.6   +18.2   0.3        0.4       1, 0.1
ajr_xbar          shipped             16,125          27,356       0      123          +1341.3  +26.2   +1700.2  +10.7   1.5        0.7       10, 0.7
ajr_csr           shipped             11,773          25,848       0      179          +1400.3  +16.6   +1699.1  +11.9   1.2        0.8       7, 0.5
ajr_adapt         shipped             8,818           11,475       0      6            +909.9   +12.5   +1493.0  +15.5   0.5        0.4       15, 0.5
ajr_frontend      shipped             34,821          40,945       0      1            +879.9   +13.6   +1473.0  +18.2   1.3        0.8       51, 1.1
ajr_deskew_lane   shipped             3,139           6,720        11     257          +864.3   +27.5   +927.4   +15.3   0.6        0.4       3, 0.1
ajr_eye_hist      shipped             12,713          30,902       0      457          +1398.1  +16.2   +1668.8  +13.4   2.2        1.2       17, 0.6
ajr_mlse_block    shipped             103,392         112,705      0      374          +779.5   +16.3   +1424.2  +13.1   3.0        1.6       48, 1.8
ajr_ffe           shipped             267,034         318,637      0      1314         +669.7   +17.9   +1375.5  +17.0   11.6       4.8       248, 4.0
ajr_mlse          shipped             987,134         1,085,980    0      5241         +325.7   +27.4   +1148.9  +11.1   20.6       10.2      560, 13.3
ajr_slicer        shipped             499,780         575,256      0      1161         +663.4   +16.1   +1379.4  +12.3   22.8       8.3       466, 6.3
ajr_ffe_p32       P = 32, 8 taps      34,946          39,703       0      250          +611.6   +17.3   +1334.7  +15.8   1.4        0.8       36, 0.9
ajr_slicer_p16    P = 16, 8 taps      94,076          103,417      0      143          +668.5   +24.3   +1384.4  +16.3   2.8        1.6       101, 2.3
ajr_deskew_p32_l2 2 + 1 lanes, P = 32 2,823           5,718        9      316          +1477.3  +23.6   +1734.0  +13.3   0.5        0.4       2, 0.2
ajr_top_p32_l1    1 + 1 lanes, P = 32 881,384         988,858      6      40,555       +198.0   +31.6   +1199.8  +8.8    25.1       9.8       1367, 3.9
================= =================== =============== ============ ====== ============ ======== ======= ======== ======= ========== ========= =============

No row needs the second hold repair after the clock tree (no log holds the
resizer's warning that hold buffers pass 20% of the cells). Synthesized
alone, the FFE times at -412.6 ps before repair (-191.5 ps at P = 32), the
health monitor at -122.3 ps and the timing branch at -7.5 ps, on paths
from ports, because a unit alone takes the uniform 1.0 ns input delay on
every port. Layout repairs them, and in the shipped build's synthesis every
unit meets the clock before repair (section "Shipped build"). The layout
check does not read the figure before repair. The whole detector's first
part of the proof sets the peak memory of ``make pnr`` (13.3 GB).

Gate-level simulation
---------------------

``make gates`` runs two netlists, both synthesized at the slow corner without
layout and simulated with the cell models of the kit and no delays. The
figures of this section were measured on 0bff786 and were not repeated on
a0fd7c1.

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

* ``make synth`` of the shipped build passes only for the default draw and
  by small figures (clock recovery's ``drift`` +13 ps before repair, the
  estimate +26 ps). Its border paths pass by the time that the shorter aim
  leaves the lane, and ``SYNTH_SEED=1`` put the lane manager's ``keep`` at
  -96 ps before repair (case T24), so a change of the text can fail the
  target again.
* The margins stay in the layout estimate, so the estimate is pessimistic
  by up to the margin on those paths. They are sized to the spread of the
  draws seen so far, and a new draw can still take a unit without a margin
  under zero.
* The unit layouts keep the uniform 1.0 ns maximum port delays, so the
  signals that the design chapter lists with shares are timed end to end
  only by the synthesis of the whole top and by the layout of the one-lane
  top at P = 32. The shipped build's paths across the lane's border are
  timed against synthesis's estimate of the border.
* A unit's minimum port delays count from the clock at one of its own
  registers, which assumes that the neighbouring units' registers get
  their clock at about the same time. Within a unit the arrival spreads by
  the tree's skew (30 ps at WC in the crossbar, 79 ps in the one-lane top),
  and the reference register may sit anywhere in that spread. Only the
  layout of a whole block checks the paths between units.
* The only whole block laid out is the one-lane top at P = 32, so no
  layout covers the shipped build's paths between lanes and shared units
  at P = 160. The whole deskew buffer is laid out at the size of the
  two-lane build.
* ``make pnr`` fails on the first part of the one-lane top's proof, at
  clock recovery's second job, which gave no answer (section "One-lane
  top"). Every other job and every other check of every row passed.
* ``make pnr`` took 9,655 s (2.7 hours) on four threads, and needs about 14 GB of
  memory (the whole detector's proof) and 45 GB of disk beside the sources,
  of which the one-lane top's flow takes about 24 GB.
* The first part of the one-lane top's proof checks its clears by their
  form and not for pulses, and leaves their recovery and removal to the
  layout's timing (section Equivalence). The lane manager's logic is
  proved inside the top's glue job, not as a unit of its own there.
* ``make gates`` was last run before the timing branch's pulse models and
  the lane's registered soft reset, and not on a0fd7c1. Its top-level netlist
  runs from x in four states only through reset, random ADC words and
  register reads, and the bench's test on it runs in two states.
