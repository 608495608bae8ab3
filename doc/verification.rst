Aljanah-RX verification plan
============================

The top level is checked against a transaction-level model that was written
from the interface chapter alone. The model plays the link partner, the
channel, the ADC and the phase interpolators, and a C++ bench drives
``ajr_top`` through Verilator with it. The bench also plays software on APB
and the link manager on the remap port. Every expected value comes from the
model. The unit testbenches of the MLSE, the timing loop and the deskew path
are described with their units and are not part of this chapter.

Model
-----

The model is a small C++ library in ``dv/model`` (``ajr_model.h`` and
``ajr_checks.h``).

Partner
  Each logical lane carries its own PRBS31 (x^31 + x^28 + 1), two bits per
  symbol with the first bit in the most significant place, so the payload
  symbol is exactly the Gray-coded pair that TDATA carries. An extra stream
  with lane ID 0xF is sent on physical lanes that carry no logical lane (the
  spare at start). Every 4,096 beats all streams send a marker block as the
  interface chapter gives it: sync 0xF9A, the ID, the sequence count, the
  CRC-8 (0x07, initial value 0xFF) and the fill. The partner keeps its own
  physical-to-logical map, so it can move a logical lane onto the spare,
  send one logical lane on two physical lanes, or restart its marker
  sequence at a new phase. Payload beats are kept for 8,192 beats for the
  scoreboard.

Channel
  The symbol-spaced response is the 1+0.6D target with residual ISI, three
  pre-cursors and eight post-cursors:

  ====== ===== ===== ===== ==== ==== ==== ==== ==== ===== ===== ===== =====
  Cursor -3    -2    -1    0    1    2    3    4    5     6     7     8
  Value  0.01  -0.03 0.08  1.00 0.70 0.12 0.06 0.03 -0.02 0.015 -0.01 0.005
  ====== ===== ===== ===== ==== ==== ==== ==== ==== ===== ===== ===== =====

  Between symbol instants the response is interpolated with a raised-cosine
  pulse of roll-off 0.5, truncated at ±6 UI and tabulated at 1/256 UI. SNR
  is E[a²]/σ² with levels ±1 and ±3 (E[a²] = 5) and white Gaussian noise
  added at the ADC input. The ADC gives 8 LSB per level unit, rounded and
  saturated to seven bits. The partner's position in symbols is integrated
  over piecewise-constant frequency offsets, so a frequency step keeps the
  position continuous. Sinusoidal jitter is added to the sampling position.
  Per-lane skew is a whole number of symbols plus a fraction. Lane faults are
  a loss of signal (noise only) with signal detect kept high for a set number
  of beats, a one-UI phase jump either as a step or ramped over a few beats,
  and a noise burst.

PHY
  The bench follows "Clocking and the PHY contract" exactly. Each PI code is
  unwrapped with the step read in -32 to +31, the running sum Φp(b) sets the
  word of beat b + 1, and sample k is taken at (P·(b + 1) + k + Φp(b)/64)·Tref
  while symbols arrive every Tref/(1 + δ). Tref is the symbol period of
  53.125 GBd in every build.

Floating-point receiver
  A double-precision receiver of the same architecture: AGC on the mean
  absolute value, an FFE with the main tap fixed at 1 and the first
  pre-cursor held, sign-sign LMS on the other taps, tentative decisions by
  decision feedback on the 1+αD levels, a Mueller-Muller detector at K
  positions per beat, a second-order loop with a five-beat round trip and the
  4-code clamp, and the sliding-block Viterbi (16 decided symbols, 8 of
  overlap on each side, squared-error metrics without saturation). Its taps
  start from the MMSE solution for the channel above.

Theory
  For the 1+αD trellis with white noise of deviation σ the model uses the
  union bound over error events made of single-level errors:

  SER ≈ Σ\ :sub:`L≥1` Σ\ :sub:`e ∈ {±2}^L` L·(3/4)\ :sup:`L`·Q(d(e)/2σ),
  with d(e)² = Σ\ :sub:`i=0..L` (e\ :sub:`i` + α·e\ :sub:`i-1`)²

  The factor 3/4 is the chance that a symbol can take an error of a given
  sign, and events up to L = 12 are summed. At α = 0.6 the bound reaches
  SER 1e-4 at 17.65 dB.

Link manager
  Accepts, refuses or ignores requests after a set delay, holds
  ``lm_req_ready`` low with a set probability, and can send a response to a
  request that is not outstanding before the real one. On an accept it tells
  the partner to send the logical lane on the spare 8 beats later.

Bench and scoreboard
--------------------

The bench drives the inputs before each rising edge and reads the outputs
between edges, so a handshake is judged on the values that the edge
samples. It checks in every cycle:

* While ``rst_n`` is low and for two cycles after it rises: TVALID low,
  TUSER all ones, TDATA zero, every PI code zero, ``pready``, ``lm_req_valid``,
  ``lm_rsp_ready`` and ``irq`` low and ``lm_status`` zero.
* Outside reset: every ``pi_code`` and ``ref_pi_code`` moves by at most 4
  codes, every lane stays within 2,048 codes (32 UI) of the common phase,
  ``lm_rsp_ready`` is high, and ``lm_req`` holds while it waits for ready.
* Every APB transfer has exactly one wait state, except one started while the
  block is still in reset.
* TVALID low means TDATA zero and TUSER all ones. Once the group is up,
  TVALID is low only in the beat where the partner's marker is due, and two
  low beats in a row are a group loss that fails the test unless the test
  expects one.
* An erased lane has a zero TDATA field. An unflagged lane must carry the
  partner's payload of that logical lane and beat. The first valid beat of a
  group follows the group's marker beat, which is the partner's latest marker
  sent at or before that cycle (the latency is far below 4,096 beats, so this
  is unique), and every later valid beat is the next payload beat.
* A lane at or above the active count, or one the test requires erased (a
  lane in soft reset), must be flagged.

In strict mode every unflagged wrong symbol fails the test. The SER test
counts symbol errors instead and fails only on a word with more than a
quarter of its symbols wrong, which is a misaligned or foreign word.

Every test carries a cycle watchdog (``+watchdog``, 200,000 beats unless the
test file sets it), and every wait has its own bound.

Builds
------

========================= ===================================================
Top                       Build
========================= ===================================================
``ajr_top``               Shipped: 8 + 1 lanes, P = 160, 12 taps
``ajr_top_p32_l1``        One lane and a spare, P = 32, 8 taps
                          (``dv/top/builds``)
``ajr_top_p32_l2``        Two lanes and a spare, P = 32, 8 taps, the build
                          of most ci tests
========================= ===================================================

Builds with other lane counts, with P = 64 and with 16 taps are not yet
written.

Tests
-----

Every test is a ``.test`` file in ``dv/top`` run by ``dv/run_tests.sh``.
Seeds are fixed in the files. The bench brings the link up as software
would: it sets each lane's AGC target for 16 LSB per level unit, loads the
MMSE taps of the channel into the shadow bank through ``BANK_CTRL``, and sets
``BOND_EN`` and ``FREQ_SHARE_EN``.

======================== ===== ===================================================
Test                     Suite What it does and checks
======================== ===== ===================================================
top_model                ci    Marker CRC and layout, MLSE against the theory
                               within 0.2 dB at SER 1e-4 (2·10^6 symbols), the
                               floating-point link error-free at 26 dB
top_registers_l1,        ci    Reset value of every register of the map,
top_registers                  PSLVERR and no change on unmapped addresses and
                               read-only registers, read-back masks, byte
                               strobes, write-only reads, W1C and ``irq``,
                               commit error with RESULT 5, the main tap
top_one_lane,            ci    One lane from ADC to bonded output with no
top_one_lane_seed2             stand-ins, from random initial state, then a
                               clean run of several thousand beats
top_all_lanes_skew       long  Every lane of the shipped build with a random
                               skew up to 64 beats
top_reset_traffic        ci    Lane soft reset under traffic (lane erased, the
                               others untouched, an APB read in the cycle after
                               it ends), then a global reset with a read started
                               in the first cycle after ``rst_n`` rises
top_commit_reject        ci    Commits with two logical lanes on one physical
                               lane, a physical lane that does not exist, lane
                               count 0 and NUM_LANES + 1: RESULT, IRQ, active
                               map unchanged, traffic untouched
top_planned_switch       ci    The partner sends the last logical lane on the
                               spare too, software commits the move, no beat of
                               that lane is erased
top_loss_of_signal       ci    Loss of signal on lane 0 with signal detect
                               high for 200 beats, no unflagged wrong word
top_phase_jump,          ci    One-UI phase jump on lane 0, ramped over 8 beats
top_phase_jump_step            and as a step
top_one_lane_left        ci    Every lane but one loses its signal
top_master_fail_step     ci    A 100 ppm frequency step while the master lane
                               loses its signal, master handed over
top_marker_on_swap       ci    Software bank swaps every few beats across a
                               marker, so that one lands on the marker beat
top_skew_64,             ci    The last logical lane 64 beats behind lane 0,
top_skew_64_late               with the marker at symbol offset 0 or P - 1
top_repair,              ci    A mapped lane loses its signal, the lane manager
top_repair_stale               repairs it through the link manager (with a
                               stale response first in the second test)
top_repair_refused,      ci    The link manager refuses, or never answers with
top_repair_timeout             REPAIR_TIMEOUT at 2,000: interrupt, spare no
                               longer reserved, failed lane stays erased
top_repair_second_failure ci   A second lane fails while the first repair waits
                               on a slow link manager: no second request, and
                               the second repair starts once the first failed
                               lane recovers as the spare
top_repair_reserved_commit ci  A software commit onto the reserved spare gets
                               RESULT 3, and the repair still completes
top_lane_count           ci    Lane count lowered and raised under traffic:
                               the leaving lane is erased at once, the other
                               is never erased
top_duplicate_id         ci    The spare carries lane 0's ID: interrupt, a
                               commit with two ID-0 lanes gets RESULT 4, and
                               traffic is untouched
top_partner_restart      ci    The partner restarts its markers at a new
                               phase: the group goes down and forms anew
top_repair_200           long  200 randomized repair events, zero unflagged
                               errors, worst repair time
top_dark_spare,          long  The spare has no signal for 330,000 beats at
top_dark_spare_minus           +200 and -200 ppm, then takes a repair
top_ser                  long  Model SER curve, then the RTL at the model's SNR
                               for 1e-4 plus 0.3 dB must reach SER ≤ 1e-4
top_jitter               long  +200 ppm and 0.2 UIpp at 2 MHz for 10^7 symbols
                               per lane: no slip (scoreboard) and RMS phase
                               error under 0.02 UI
top_lock_time            long  Cold lock within 30,000 beats at +200 ppm and
                               seeded lock of a lane within 3,000 beats
======================== ===== ===================================================

Measured figures
----------------

The long tests print their figure on one line. No figure has been measured
on the RTL yet.

============================= ============== ===================== ==========
Figure                        Target         Test                  Result
============================= ============== ===================== ==========
SER penalty against the model 0.3 dB         ``top_ser``           not run
RMS phase error               0.02 UI        ``top_jitter``        not run
Cold lock                     30,000 beats   ``top_lock_time``     not run
Seeded lock                   3,000 beats    ``top_lock_time``     not run
Repair                        10,000 beats   ``top_repair_200``    not run
============================= ============== ===================== ==========

The model's own figures, from ``top_model``: the union bound gives SER 1e-4
at 17.65 dB, and the model's Viterbi reaches SER 8.1e-5 there, 0.10 dB
better than the bound.

Cover points
------------

The bench counts a few cover points and prints them at the end of each
run (group marker beats, PI steps of exactly 4 codes, erased beats, remap
requests and responses, commit results). They are counted but not yet
required. The points still to add are: a marker beat read with each lane aligned and not aligned, a
commit rejected for each RESULT code, a remap response accepted, refused,
stale and timed out, a master handoff, a bank swap on a marker beat, a lane
at the window edges (delay DMIN and DESKEW_DEPTH - 1), and a PI step of ±4.

Current state
-------------

Every top-level test except ``top_model`` is marked as a known issue,
because ``ajr_top`` does not connect its units yet and holds its outputs
idle. They were built and run against that top, and each one fails for that
reason, at the first check that needs a live output. ``top_model`` passes.
A first, uncommitted top level was built by hand in the two-lane build
(Verilator took over eight minutes for it). On it the register test failed
only on ``lm_rsp_ready``, which rose one cycle after the reset window, and
the traffic test reached no CDR lock in 60,000 beats at 0 ppm while lane 0
drifted more than 32 UI from the common phase. These results are for work in
progress and are not the state of any commit.

The floating-point receiver's loop tracks 0 and +200 ppm from a zero
integrator, but not -200 ppm, so the model is used only at 0 ppm (the SER
reference).

Not yet checked
---------------

* Counters, the eye histogram and the MSE register against the model.
* Bank loads by APB while LMS swaps run, and the bank contents against the
  model.
* A spare held dark for more than 320,000 beats at ±200 ppm before a repair.
* The round-trip delay of the timing loop.
* Builds with 3 to 8 lanes at P = 32 and 64, and 16 taps.
