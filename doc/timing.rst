Synthesis, timing and layout
============================

The design is synthesized at the ASAP7 slow corner for the 3.0117 ns period
and laid out unit by unit with the stock OpenROAD flow. This chapter gives
the constraints, the synthesis figures of the shipped build and of one lane,
the changes that closed the front end and the adaptation unit, and the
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

The lane's configuration inputs come from registers of the register block,
but they reach the lane as ports with the full 1.0 ns input delay. The front
end and the adaptation unit therefore register their settings where they
enter the lane (``offset_setting``, ``trim_setting``, ``train_setting`` and
so on), so no path starts at a setting with less than a full beat.

Reading the figures
-------------------

Synthesis gives two figures. The layout estimate counts estimated wires,
the clock tree and the buffers that layout adds, and synthesis sizes cells
down for area until that estimate just meets the clock. The slack before
repair is the same netlist timed with ideal clocks and wires by fan-out
alone. It is the pessimistic one, and it is the figure that every unit must
meet. The figures before repair move by 100 to 200 ps from one run to the
next when only a small part of the text changes, because area recovery
starts from another draw, so a unit needs a margin of that size to stay
positive from run to run.

Shipped build
-------------

``make synth`` synthesizes ``ajr_top`` with 8 + 1 lanes, P = 160 and 12
taps. The lane is built once and reused for the nine lanes. The units inside
it are grouped as ``u_lane/u_x`` over all lanes, and a path that crosses the
lane's border is timed only by synthesis's estimate of the border. The target
writes the table below to ``build/synth/units.rst`` from the synthesis
reports and fails on a missing report, an unparsed line, a unit without a
figure or a negative slack.

The run took about 40 minutes and 5.4 GB on two threads of the shared
machine. It still searched the worst path of every unit, which took minutes
a unit, so it was stopped after the reports were written, and the table
step was then run by hand on those reports with the target's own command.
The target now leaves those paths out on the shipped build.
It came to 12,439,817 cells, 1,496,113 of them registers, and missed the
layout estimate by 60 ps. Slack before repair, in ps:

================= ========== =================================================================================
Unit              Slack (ps) End point
================= ========== =================================================================================
(top)             +1552      ``lm_status[3]``
u_csr             +39        ``u_csr.bank_wr[234]$_DFF_PN0_/D``
u_deskew          +261       ``u_deskew.g_lane[4].u_lane.state[1]$_DFFE_PN0P_/D``
u_eye_hist        +1580      ``u_eye_hist.hits[163]$_DFF_P_/D``
u_freq_share      -112       ``u_freq_share.freq[20]$_DFFE_PN0P_/D``
u_lane/u_adapt    +570       ``g_lane[0].u_lane/u_adapt.tap_acc[7][16]$_DFFE_PN0P_/D``
u_lane/u_cdr      -264       ``g_lane[0].u_lane/u_cdr.base[22]$_DFF_PN0_/D``
u_lane/u_ffe      +745       ``g_lane[0].u_lane/u_ffe.products[9870]$_DFF_P_/D``
u_lane/u_frontend +486       ``g_lane[0].u_lane/u_frontend.fe_data[916]$_DFF_P_/D``
u_lane/u_health   +753       ``g_lane[0].u_lane/u_health.mse[12]$_DFFE_PN0P_/D``
u_lane/u_marker   -84        ``g_lane[0].u_lane/u_marker.u_search.hit_seq[3]$_DFF_P_/D``
u_lane/u_mlse     +621       ``g_lane[0].u_lane/u_mlse.g_block[0].u_block.g_step[19].branch_q[142]$_DFF_P_/D``
u_lane/u_slicer   -203       ``g_lane[0].u_lane/u_slicer.pd[380]$_DFF_P_/D``
u_lane_mgr        +561       ``u_lane_mgr.map[0]$_DFF_PN0_/D``
u_reset_sync      +2869      ``u_reset_sync.sync_q[1]$_DFF_PN0_/D``
u_xbar            +508       ``u_xbar.m_axis_tdata[1870]$_DFF_PN0_/D``
================= ========== =================================================================================

The front end and the adaptation unit meet the clock before repair. The
timing branch, clock recovery, the marker search and the frequency-sharing
unit do not, so ``make synth`` fails. The latest path by the layout
estimate runs from ``hold_failed`` of the lane manager through the lane's
good flag (``lane_stat``) into the register block. It crosses the kept
lane's border, where synthesis can only guess how the period is shared,
and taking the good flag of the lane status from a register would remove
it.

One lane
--------

One physical lane is also synthesized flat, so that every path across the
units' borders is timed as it is:

.. code-block:: sh

   make synth SYNTH_TOP=ajr_lane SYNTH_KEEP= SYNTH_UNITS=u_frontend

The run takes 7 to 10 minutes and 5 GB on three threads. The table gives the
slack before repair of each unit of the lane before this work, after the
settings were registered and the offset folded into a bias, after the front
end's gain was recoded (the committed design), and with two
add-compare-select steps per stage in the detector.

============== ========== ============ ========== ===========
Unit           Before     Settings     Recoded    Two steps
                          and bias     front end  per stage
============== ========== ============ ========== ===========
ajr_frontend   -88        +15          +514       -118
ajr_ffe        +715       +733         +888       +823
ajr_slicer     -361       -225         -302       -352
ajr_adapt      -318       +705         +609       +316
ajr_mlse       +602       +624         +569       -150
ajr_cdr        -179       -239         -146       -198
ajr_marker     +262       +145         +138       -179
ajr_health     +744       +585         +596       +650
Registers      163,737    163,822      163,828    129,469
Estimate       +48        +59          +102       +29
============== ========== ============ ========== ===========

The estimate row is the lane's slack by the layout estimate. The two-step
run was made with the settings registered and the bias, before the
front end was recoded. Its front end at -118 ps, against +15 ps in the run
beside it, shows how far a figure before repair can move between runs of
nearly the same text, which is why the recoding was added.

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

``make pnr`` lays out the units one at a time, because the shipped build
(12.4 million cells) and a single lane (1.4 million) are far past the
40,000 cells up to which a block is laid out whole. Each unit is synthesized alone at its shipped size and laid out by the
stock OpenROAD flow from ``syn/config.mk`` and ``syn/ajr_top.sdc``, with
the slow corner (WC) and the fast corner (BC) both timed after extraction.
The deskew lane carries the SRAM macros of the deskew buffer (eleven
fakeram7 128 x 64 macros at P = 160), which the flow places with a halo of
2 um. The check ``syn/check_layout.py`` reads the per-corner slack and
routing report that the flow's final hook writes, the router's DRC count
and the equivalence verdict, and fails on a missing report, an unparsed
line, a negative slack, an unrouted net, a DRC violation or an unproved
equivalence.

The figures below are from ``make pnr`` (slack in ps, after extraction, with
recovery and removal from ``rst_n`` counted with setup and hold).

================ ======== ====== ========= ======= ========= ======= ======== ===== ============
Unit             Cells    Macros WC setup  WC hold BC setup  BC hold Unrouted DRC   Equivalence
================ ======== ====== ========= ======= ========= ======= ======== ===== ============
ajr_adapt        9,510    0      +1,098.6  +22.0   +1,587.4  +12.9   0        0     proved
ajr_frontend     41,175   0      +898.0    +71.5   +1,491.4  +33.0   0        0     proved
ajr_deskew_lane  11,049   11     +749.2    +31.3   +885.5    +20.6   0        0     proved
================ ======== ====== ========= ======= ========= ======= ======== ===== ============

Cells are counted after layout, with tap cells and the buffers of the
layout but without fill. The front end comes to 34,821 cells in synthesis,
under the 40,000 of a whole layout. Each unit took 3 to 9 minutes on four
cores of the shared machine.

Each routed netlist is proved equal to the RTL of its unit with registers
free (mode replace), so a register that layout copies or merges still
passes. A net counts as routed when it carries a wire.

Gate-level simulation
---------------------

``make gates`` synthesizes the front end and runs its unit test on the
netlist with the cell models of the kit, in four states. Every register
starts unknown, and the test checks that ``fe_valid``, ``agc_gain`` and
``agc_settled`` are known once reset ends, then checks every output sample
against its model over 8,811 beats.

Known limits
------------

* The timing branch and clock recovery miss the clock before repair, so
  ``make synth`` fails until they are closed.
* The shipped build misses the layout estimate on a path across the kept
  lane's border (``hold_failed`` to the good flag of the lane status), whose
  slack synthesis can only guess.
* Only three units are laid out. The timing branch, the FFE, the detector,
  clock recovery, the marker unit, the health monitor and the shared units
  have no layout, and no layout covers a path between units.
* Only the front end's netlist has been simulated, and only with its unit
  test. No top-level test has run on a netlist.
* The two-step detector was measured with the front end before its
  recoding, and the lane figures move by 100 to 200 ps between runs.
