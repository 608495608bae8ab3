Aljanah-RX design
=================

This chapter explains how the receiver is built, for a colleague who joins
the team. The ports and registers are specified in the interface chapter, and
the repair protocol in its own chapter. Here we describe the units, how they
are connected, their pipelines and their budgets. Each group of units has a
chapter of its own with the details: the lane front end, the lane loops, the
MLSE, bonding, and lane management, health and frequency sharing. Synthesis
results are in "Synthesis and timing of one lane", the proofs and deliberate
test bugs in "Formal proofs and mutants", and the test plan in the
verification chapter.

Overview
--------

::

           per physical lane p (NUM_LANES + 1 copies)                         shared
  adc[p] --> frontend -+-> ffe --> mlse --> marker ----------> deskew buffer[p] --+
  P x 7b               |    ^       ^      (search, lock,       (SRAM, tags)      |
                       |    | bank  |       aligner)                              v
                       |  adapt ----+  (banks, LMS, swap)             xbar and output stage
                       |    ^                                         TDATA, TUSER, TVALID
                       +-> slicer (timing branch) --> cdr --> pi_code[p]          ^
                            |                          ^                          |
                            +--> health ---------------|----------> lane_mgr <----+
                                                       |              ^    ^
                                            freq_share (F, master)    |    +--> link manager
                                                            csr (APB4, shadow registers,
                                                                 counters, irq)

The block runs on one clock, and one cycle is one beat of P symbols per lane.
No unit can stall: every unit takes one beat per lane per cycle and gives one
beat per lane per cycle after a fixed latency, so order is kept by
construction. Flow control reduces to valid bits, tags and erasure flags that
travel with the data.

Each physical lane is an ``ajr_lane``, which holds the lane's front end, FFE,
timing branch, adaptation sequencer, MLSE, clock recovery, marker unit and
health monitor. The shared part holds frequency sharing, the deskew buffers,
the crossbar and output stage, the lane manager, the eye histogram and the
register block.

A lane registers its settings from the register block (gains, shifts,
enables, offsets, trims and targets) and its soft reset once at its
boundary, so they reach the units one beat after the register write. The
bank handshake (``SW_OWN``, commit and shadow writes) is not delayed.

Fixed point
-----------

The widths below are package constants in ``ajr_pkg``. The equalized signal
uses 16 LSB per PAM4 level unit, so the default levels are -48, -16, +16 and
+48 and the 1+αD levels at α = 0.6 reach ±77.

============= ===== =================================================
Signal        Bits  Format
============= ===== =================================================
ADC sample    7     signed
Front end out 8     signed, saturated
Gain          10    unsigned, 7 fractional bits (128 = 1.0)
FFE tap       8     signed, 6 fractional bits (64 = 1.0)
Equalized     8     signed, saturated
Level         8     signed
α             8     unsigned, 8 fractional bits
Expected      9     signed, L[a] + α·L[b]
Slicer error  8     signed, saturated
MLSE error    7     signed, saturated at ±63 before squaring
Branch metric 12    unsigned
Path metric   14    unsigned, wrapping
Phase step    22    signed, codes with 16 fractional bits
Integrator    24    signed, codes per beat with 16 fractional bits
============= ===== =================================================

Tap and window conventions
--------------------------

Tap j multiplies the front-end sample x[n + NUM_PRE - j], so taps 0 to
NUM_PRE - 1 are the pre-cursors (tap NUM_PRE - 1 is the first pre-cursor),
tap NUM_PRE is the main tap and the rest are post-cursors. The FFE needs
NUM_PRE samples of the next beat for the last outputs of a beat, so instead of
waiting a beat it shifts its output window back by NUM_PRE symbols: output k
of beat b is the equalized symbol b·P + k - NUM_PRE. The MLSE shifts its
window back by MLSE_OVERLAP the same way. The marker aligner finds the marker
at any symbol offset, so these fixed shifts never show at the output.

Lane datapath
-------------

=============== ======================================================= =======
Unit            Job                                                     Beats
=============== ======================================================= =======
ajr_frontend    Offset, gain (trim times AGC), saturation; AGC loop     1
ajr_ffe         P outputs, NUM_TAPS taps from the beat's bank           2
ajr_slicer      Timing branch: K positions straight from the ADC word,  3
                tentative decisions and errors
ajr_adapt       Shadow and two datapath banks, sign-sign LMS, swaps,    n/a
                training sequence
ajr_mlse        4-state 1+αD sliding-block Viterbi, Gray decoding       36
ajr_cdr         Mueller-Muller detector, loop filter, clamp, phase      1
                accumulator, lock detector
ajr_marker      Marker search, lock, aligner, tags                      3
ajr_health      MSE, fast quality detector with the closed-eye check,   n/a
                failure declaration, acquisition timeout
ajr_phase_watch The lane's phase against the common phase since its     n/a
                last good marker, the phase alarm
=============== ======================================================= =======

The MLSE latency is ``ajr_mlse_latency(CFG)``: the 32 trellis steps of a
block at ACS_PER_STAGE steps per stage, plus four stages for branch metrics,
best-state selection and decoding. The shipped build runs one step per stage,
because two steps missed the period by 221 ps at the slow corner while one
step leaves 152 ps (see the MLSE chapter). Swaps are spaced by ``ajr_swap_guard(CFG)``
beats, which covers the FFE and the MLSE with two beats to spare.

Timing loop round trip
~~~~~~~~~~~~~~~~~~~~~~

A code leaves the block in beat b and sets the phase of the ADC word that
arrives in beat b + 1. The timing branch takes that word beside the front end,
with the taps already scaled by the beat's gain, and reduces each value to two
carry-save rows in the same stage. Its values stage adds and rounds, its
decision stage decides, and the clock-recovery stage sums the detector, adds
the proportional term to F + Ip (added a beat ahead), clamps and accumulates.
The new code is therefore driven in beat b + 5, which is the 5-beat round trip
that the jitter budget needs. The front end's own register is not in the loop.

The decision stage is the longest of these at the shipped size, and a
register inside it would add a beat to the round trip, so the stage is built
for a short path instead. Every position decides with one pulse model, the
one chosen from the fits of beats at least three cycles old, and eight
positions also run the other two models for the fit. From a single register
a value's net to the threshold compares and level differences cost over
500 ps before repair at P = 160 (case T18 of the design review), so the
values stage loads every value into a register copy of its own for each
previous level and each model that its position runs, and once more for the
errors against the target, and each position has its own copy of the
chosen model's thresholds and expected levels. Synthesis is told to keep
all these copies apart, because it would otherwise join equal registers.
Inside the stage, each path takes its two newest decisions, its error and
the sum of its two newest costs from tables formed for every decision of
the second oldest symbol, so a path ends in one select instead of a chain
of four (case T22).

Unit interfaces
---------------

Every unit takes ``CFG``, ``clk`` and ``rst_n``. Lane units also take
``soft_reset``, a synchronous, active-high hold from the lane's register of
its soft reset.
``banks`` is ``ajr_bank_t [1:0]``, indexed by the bank tag. Arrays are packed,
highest index first, and indexed by symbol or lane.

ajr_frontend
  in: ``adc_valid``, ``adc_data[P][ADC_W]``, ``fe_offset``, ``fe_gain_trim``,
  ``agc_run``, ``agc_target``, ``agc_shift``.
  out: ``fe_valid``, ``fe_data[P][FE_W]``, ``agc_gain[GAIN_W]``,
  ``scale_factor[GAIN_W]`` and ``scale_offset`` (the gain and offset of the
  next cycle's samples), ``agc_settled``.

ajr_ffe
  in: ``in_valid``, ``in_data[P][FE_W]``, ``active_sel``, ``banks``.
  out: ``out_valid``, ``out_data[P][EQ_W]``, ``out_tag``.

ajr_slicer
  in: ``in_valid``, ``in_data[P][ADC_W]`` (the ADC word), ``in_sign[P]`` (the
  sign bits of ``fe_data``, a cycle later), ``scale_factor`` and
  ``scale_offset`` (from the front end, a cycle ahead), ``active_sel``,
  ``banks``.
  out: ``pd_valid``, ``pd_tag``, ``pd[K]`` of ``ajr_pd_pos_t`` (decision and
  previous decision, errors, equalized value, and the signs of the front-end
  samples under each tap for LMS). It reads the bank only in the cycle two
  before the beat's ADC word.

ajr_adapt
  in: ``lms_en``, ``level_adapt_en``, ``lms_shift``, ``swap_interval``,
  ``train_en``, ``agc_en``, ``cdr_en``, ``bank_sw_own``, ``bank_commit``,
  ``bank_wr``, ``pd_valid``, ``pd_tag``, ``pd[K]``, ``agc_settled``,
  ``cdr_lock``.
  out: ``banks``, ``active_sel``, ``swap_pending``, ``shadow``,
  ``train_state``, ``agc_run``, ``cdr_run``.

ajr_mlse
  in: ``in_valid``, ``in_data[P][EQ_W]``, ``in_tag``, ``banks``.
  out: ``out_valid``, ``out_data[P][SYM_W]`` (Gray-decoded).

ajr_cdr
  in: ``cdr_run``, ``signal_detect``, ``kp_shift``, ``ki_shift``,
  ``lock_thresh``, ``pd_valid``, ``pd[K]``, ``freq``, ``freq_valid``,
  ``common_step``, ``transfer``.
  out: ``pi_code``, ``step``, ``integrator``, ``tracking``, ``cdr_lock``.
  The accumulator is reset only by ``rst_n``. ``transfer`` must stay within
  ±1/256 code per beat, the frequency unit's clamp, because the integrator
  adds it to its low bits only.

ajr_marker
  in: ``soft_reset``, ``in_valid``, ``in_data[P][SYM_W]``, ``force_unlock``,
  ``hunt_restart``, ``hunt_id``, ``hunt_id_valid``.
  out: ``out_valid``, ``out_data[P][SYM_W]``, ``out_marker``,
  ``out_marker_good``, ``out_seq[SEQ_W]``, ``locked``, ``marker_id``, and
  one-cycle events ``good_marker``, ``bad_marker``, ``crc_error``,
  ``lock_loss``, ``id_mismatch``.

ajr_health
  in: ``pd_valid``, ``pd[K]``, ``signal_detect``, ``cdr_lock``,
  ``marker_lock``, ``good_marker``, ``bad_marker``, ``good`` (the lane's
  good state), ``mapped``, ``hold_failed``, ``mse_thresh``,
  ``mse_window_log2``, ``burst_thresh``, ``bad_marker_thresh``,
  ``closed_thresh``, ``acq_timeout``, ``quality_limit``.
  out: ``mse``, ``quality_ok`` (fast detector), ``quality_restart``,
  ``quality_hold``, ``quality_alarm``, ``failed``, ``failed_event``,
  ``acq_failed``, ``quality_timeout``.

ajr_phase_watch
  in: ``tracking``, ``step``, ``common_step``, ``good_marker``,
  ``marker_lock``.
  out: ``alarm`` (one cycle, restarts the hunt), ``alarm_held`` (until the
  lane is marker-locked again).

ajr_freq_share
  in: ``enable``, ``pref_master``, ``transfer_shift``, per lane
  ``healthy``, ``tracking``, ``integrator``, ``step``.
  out: ``freq``, ``freq_valid``, ``transfer``, ``common_step``, ``master``,
  ``master_valid``, ``master_change``, ``ref_pi_code``, and per lane copies
  of the first four (``lane_freq``, ``lane_freq_valid``, ``lane_transfer``,
  ``lane_common_step``).

ajr_deskew
  in: ``bond_en``, per lane ``wr_valid``, ``wr_data[P][SYM_W]``,
  ``wr_marker``, ``wr_marker_good``, ``wr_seq``, ``wr_good``,
  ``lane_reset``, ``group_lanes``.
  out: per lane ``rd_data``, ``rd_marker``, ``rd_seq``, ``rd_good``,
  ``aligned``, ``skew_error``, ``delay``; ``group_up``, ``marker_beat``,
  ``read_phase``, ``expected_seq`` and events ``align_drop[p]``,
  ``skew_event[p]``, ``group_down``. Read data shows a beat written at time t
  at t + Dp + 2, and ``marker_beat`` is high at φR + 2.

ajr_xbar
  in: ``map_active``, ``lanes_active``, per lane read data and tags,
  ``aligned``, ``good_now``, ``failed``, ``marker_id``; ``group_up``,
  ``marker_beat``.
  out: ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tuser`` (registered),
  per lane ``erased_beat``.

ajr_lane_mgr
  in: global shadow map, lane count, ``commit``, ``repair_en``,
  ``repair_timeout``, ``repair_release``, per lane status and
  ``lane_reset``, link-manager request ready and response.
  out: ``map_active``, ``lanes_active``, commit result, per lane
  ``mapped``, ``hunt_restart`` and its next value ``hunt_restart_next``,
  ``hunt_id``, ``reserved``, ``held``,
  ``hold_failed``, ``repair_event``, repair status, ``rsp_dropped_count``,
  link-manager request and status, and ``irq_event`` with its causes.

ajr_eye_hist
  in: ``start``, ``lane``, ``window``, per lane ``pd_valid`` and ``pd``.
  out: ``eye_bins[64]``, ``busy``, ``done``. Bin i counts equalized values v with
  v >>> 2 equal to i - 32.

ajr_csr
  in: APB request, ``glob_stat``, per lane ``lane_stat`` and ``lane_event``,
  interrupt events.
  out: APB response, ``glob_cfg``, per lane ``lane_cfg``, ``irq``.

Signals between units
~~~~~~~~~~~~~~~~~~~~~

A block that meets the clock must be made of units whose own timing adds up
along every path that crosses them. We therefore keep one rule for every
signal that passes between units: it leaves its unit from a register, or
from fixed wiring of register bits (a slice, a field of a struct, a
constant), or it is listed below with the share of the 3,011.7 ps period
that each side may use. A signal that leaves from a register uses about
150 ps of the beat on the sending side, and the receiving unit may take the
rest less the wire between the two. The remaining tenth of the period is
left for the wires and the clock skew between units.

The registered signals are these. Inside the lane: ``fe_valid``,
``fe_data`` and ``agc_gain`` of the front end, the outputs of the FFE, the
timing branch and the MLSE, ``banks``, ``active_sel`` and ``train_state``
of the adaptation unit, every output of clock recovery (``pi_code`` is the
integer part of the phase register), the marker unit's beat, tags,
``marker_id`` and events, the health monitor's ``mse``, ``quality_ok``,
``quality_alarm``, ``failed_event`` and ``acq_failed``, and the phase
watch's outputs. Between the lanes and the shared units: every output of
frequency sharing, the lane manager's ``hunt_id``,
``hunt_id_valid``, ``reserved``, ``held``, ``map_active`` and
``lanes_active``, the register block's ``glob_cfg`` and ``lane_cfg``, the
crossbar's outputs and the eye histogram's outputs. ``transfer`` and the
health monitor's ADC valid joined this list with the changes of cases T6
and T7 of the design review, and clock recovery's signal detect, which now
comes from the same register of the lane, with case T9. With case T15 the
lane's soft reset and its remaining uses of the ADC's valid (the status bit
and the marker unit's forced unlock) joined it too.

The soft reset reaches the lane from a register of the register block, but
late in the beat, and behind the lane's port it drove the synchronous reset
of every unit. The lane now registers it where it enters, in one copy for
each unit, one for the lane's own logic and one on its ``lane_reset`` port
for the deskew buffer and the lane manager. The copies are loaded with the
same bit in the same beat, and synthesis is told to keep them apart. Every
part of the block therefore sees a lane's soft reset in the same cycle, one
beat after the register bit.

The bank handshake (``SW_OWN``, the commit pulse and the shadow writes) also
comes straight from registers of the register block, and it keeps that
timing, because the interface specification fixes the edge at which a
commit swaps the banks. Its loads are in the adaptation unit alone: the
swap decision and the shadow's write enables. The register block may use
10% of the beat for it, wire to the lane included, and the adaptation unit
80%.

A value that a shared unit hands to every lane leaves from one register
per lane, and that register has no loads outside its lane. Frequency
sharing keeps its own ``freq``, ``freq_valid``, ``transfer`` and
``common_step`` and loads a copy of each for every lane in the same beat
(``lane_freq`` and the others), so the lanes see the same values with the
same latency. A single register into all nine lanes drives dozens of
loads through one net, and the timing before repair does not buffer that
net (case T12 of the design review). Synthesis is told to keep the copies
apart. The register block's ``glob_cfg`` also reaches every lane, but
only registers at the lane's entry read it.

The signals below do not leave from a register. Shares are of the period,
and the two sides with the wire allowance add up to at most 100%.

================ ===================== ================ ========= =========
Signal           From, logic           To               From      To
================ ===================== ================ ========= =========
``healthy``      lane, AND of clock    frequency        10%       80%
                 lock, health state,   sharing
                 signal detect, fast
                 quality alarm and
                 soft reset (all
                 registers)
``marker_lock``, lane, decode of a     lane manager,    10%       80%
``failed``       state register        crossbar,
                                       register block
``aligned``      deskew buffer, decode crossbar, lane   10%       80%
                 of a state register   manager,
                                       register block
``lane_stat``,   lane, fields of       register block,  15%       75%
``lane_event``   registers, the active lane manager
                 bank's select, an OR
                 of event registers;
                 top, OR of the lane
                 manager's
                 ``reserved`` and
                 ``held``
``hold_failed``  lane manager, from    lane (good       30%       50%
                 the lane status of    state),
                 the same beat         crossbar (OR
                                       with ``failed``)
``confirmed``    phase watch, OR of    lane (good       10%       80%
                 its armed register    state)
                 and an AND of good
                 marker, tracking and
                 CDR lock (registers)
``good_now``     lane, AND of CDR      deskew buffer,   10%       40%
                 lock, failure,        crossbar
                 resets, signal,
                 marker lock,
                 quality, quality
                 hold, phase alarm,
                 ``confirmed`` and
                 ``hold_failed``
``force_unlock`` lane, OR of soft      marker unit      10%       80%
                 reset, signal
                 detect, quality
                 restart and phase
                 alarm (all
                 registers)
``agc_shift``    lane, AGC shift       front end        15%       75%
                 setting, plus two in
                 the adapting
                 training states
``is_master``    top, compare of       lane manager,    10%       80%
                 frequency sharing's   register block
                 master registers
``irq_event``    top, OR over the      register block   15%       75%
                 lanes of event
                 registers, rising
                 edge of the eye
                 histogram's done
``mapped``,      lane manager, decode  lane (health),   20%       70%
``group_lanes``  of the map registers  deskew buffer
``read_phase``,  deskew buffer,        register block   30%       60%
``expected_seq`` select of registers
``agc_run``,     adaptation, setting   front end, clock 30%       60%
``cdr_run``,     and training state    recovery, lane
``swap_pending``                       status
``locked_next``  marker unit, next     phase watch,     40%       50%
                 lock state            health monitor
``hunt_restart`` lane manager, next    lane (register   60%       30%
(next value)     value of its hunt     at its entry)
                 restart, from the
                 release, the accepted
                 response and the
                 relock
``apb_rsp``,     register block,       block ports      as the    as the
``lm_status``    lane manager                           ports     ports
================ ===================== ================ ========= =========

The chain from the lane status through the lane manager's ``hold_failed``
and the lane's ``good_now`` into the deskew buffer crosses three units in
one beat: the lane takes 10%, the lane manager 30%, the lane again 10% and
the deskew buffer 40%, with 10% for the wires. The marker unit's
``locked_next`` counts its 40% from the edge, so it includes the 10% of
``force_unlock`` ahead of it. The lane manager's ``hunt_restart_next`` also
counts from the edge, so its 60% includes the 1.0 ns input delay of the
link manager's response. Each lane registers it where it enters, and that
register holds the lane manager's ``hunt_restart`` of the same cycle, so
only a register reads it past the lane's border. ``healthy`` used to take the
ADC's valid straight from the block's port, and frequency sharing gated its
``transfer`` with the master's health in the same beat, so one path ran from
the ADC port through a lane, frequency sharing and every lane's integrator.
Both ends are now registers.

A registered signal leaves the receiving side the rest of the beat, and a
miss there is the receiver's to fix. The detector's ``pd``, for example,
leaves the timing branch from its register, and its paths end in clock
recovery's loop stage, which takes the detector's tree, the gain shift and
the phase sum in one beat. Synthesis builds that stage's registers with a
margin (case T10).

``make synth`` reports every signal of these two lists that has source
registers of its own (``syn/unit_signals.txt``). The lane is synthesized once
and reused, so a path that crosses its border is timed against synthesis's
estimate of that border, while paths inside the lane and between the shared
units are timed flat. The synthesis chapter gives the figures.

Deskew buffer
-------------

Each physical lane's buffer is a single-port SRAM behind ``ajr_ram_1rw``,
two beats to a word, written in odd cycles and read in even ones. The RAM
gives read data only in the cycle after a read, so the lane keeps the beats
it still needs in two holding registers of one beat each. With
DESKEW_DEPTH = 256 beats a lane needs 128 words of 662 bits (two beats of 320
data bits and 11 tag bits), which maps to eleven 128 x 64 macros. The depth
covers 2W + DMIN + 1 = 161 beats with room to spare.

Budgets
-------

============================ ==============================================
Item                         Figure
============================ ==============================================
Payload                      4,095/4,096 x 2,560 bits x 332.03 MHz
                             = 849.8 Gb/s
Timing loop round trip       5 beats
Worst PI step needed         2.048 codes/beat (200 ppm) + 0.24 codes/beat
                             (0.2 UIpp at 2 MHz), limit 4
Repair                       first marker within 4,096 beats of the
                             restarted hunt, the second 4,096 later, then
                             alignment within the buffer delay, under
                             8,500 of the 10,000 beats allowed
Deskew storage               9 x 256 beats x about 335 bits
FFE                          9 x 160 x 12 multipliers of 8 x 8 bits
MLSE                         9 x 10 blocks x 32 add-compare-select steps
                             per beat, one per stage
============================ ==============================================
