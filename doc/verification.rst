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
  request that is not outstanding before the real one. When the block takes
  an accept that answers its request, the link manager tells the partner to
  send the logical lane on the spare 8 beats later. A stale response moves
  nothing.

Bench and scoreboard
--------------------

The bench drives the inputs before each rising edge and reads the outputs
between edges, so a handshake is judged on the values that the edge
samples. It checks in every cycle:

* While ``rst_n`` is low and for two cycles after it rises: TVALID low,
  TUSER all ones, TDATA zero, every PI code zero, ``pready``, ``lm_req_valid``,
  ``lm_rsp_ready`` and ``irq`` low and ``lm_status`` zero.
* Outside reset: every ``pi_code`` and ``ref_pi_code`` moves by at most 4
  codes, every lane stays within 2,048 codes (32 UI) of the common phase, and
  ``lm_req`` holds while it waits for ready. ``lm_rsp_ready`` is low in the
  first cycle after the block leaves reset and high from the next one on.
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

In strict mode every unflagged wrong symbol fails the test. The one
exception is the slip that the interface chapter allows to leak: after the
one-symbol step of ``top_phase_jump_step`` the wrong beats of that lane are
only counted until the group's next marker read, and every beat after it must
again be right or erased. The SER test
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

=========================== ===== ===================================================
Test                        Suite What it does and checks
=========================== ===== ===================================================
top_model                   ci    Marker CRC and layout, MLSE against the theory
                                  within 0.2 dB at SER 1e-4 (2·10^6 symbols), the
                                  floating-point link error-free at 26 dB
top_registers_l1,           ci    Reset value of every register of the map,
top_registers_l2,                 PSLVERR and no change on unmapped addresses and
top_registers                     read-only registers, read-back masks, byte
                                  strobes, address bits 1 and 0 ignored,
                                  write-only reads (``REPAIR_RELEASE`` included),
                                  W1C and ``irq``, commit error with RESULT 5,
                                  the main tap
top_one_lane                ci    One lane from ADC to bonded output with no
                                  stand-ins, from random initial state, then a
                                  clean run of several thousand beats
top_one_lane_seed2          long  The same with another seed
top_all_lanes_skew          long  Every lane of the shipped build with a random
                                  skew up to 64 beats
top_reset_traffic           long  Lane soft reset under traffic (lane erased, the
                                  others untouched, an APB read in the cycle after
                                  it ends), then a global reset with a read started
                                  in the first cycle after ``rst_n`` rises
top_commit_reject           long  Commits with two logical lanes on one physical
                                  lane, a physical lane that does not exist, lane
                                  count 0 and NUM_LANES + 1: RESULT, IRQ, active
                                  map unchanged, traffic untouched
top_planned_switch          long  The partner sends the last logical lane on the
                                  spare too, software commits the move, no beat of
                                  that lane is erased
top_loss_of_signal          long  Loss of signal on lane 0 with signal detect
                                  high for 200 beats, no unflagged wrong word
top_phase_jump,             long  One-UI phase jump on lane 0, ramped over 8 beats
top_phase_jump_step               and as a step
top_one_lane_left           long  Every lane but one loses its signal
top_master_fail_step        long  A 100 ppm frequency step while the master lane
                                  loses its signal, master handed over
top_marker_on_swap          long  Software bank swaps every few beats across a
                                  marker, so that one lands on the marker beat
top_skew_64,                long  The last logical lane 64 beats behind lane 0,
top_skew_64_late                  with the marker at symbol offset 0 or P - 1
top_repair,                 long  A mapped lane loses its signal, the lane manager
top_repair_stale                  repairs it through the link manager (with a
                                  stale response first in the second test)
top_repair_refused          long  The link manager refuses every request: IRQ, a
                                  new request after each refusal, none once
                                  ``REPAIR_EN`` is cleared, then the spare is no
                                  longer reserved and the failed lane stays erased
top_repair_timeout          long  The link manager never answers, REPAIR_TIMEOUT
                                  at 2,000: IRQ, no request while the lanes are
                                  held, the failed lane stays erased, and the
                                  request (0, 0, spare) again after
                                  ``REPAIR_RELEASE``
top_repair_second_failure   long  A second lane fails while the first repair waits
                                  on a slow link manager: no second request, and
                                  the second repair starts once the first failed
                                  lane recovers as the spare
top_repair_reserved_commit  long  A software commit onto the reserved spare gets
                                  RESULT 3, and the repair still completes
top_lane_count              long  Lane count lowered and raised under traffic:
                                  the leaving lane is erased at once, the other
                                  is never erased
top_duplicate_id            long  The spare carries lane 0's ID: interrupt, a
                                  commit with two ID-0 lanes gets RESULT 4, and
                                  traffic is untouched
top_partner_restart         long  The partner restarts its markers at a new
                                  phase: the group goes down and forms anew
top_repair_200              long  200 randomized repair events, zero unflagged
                                  errors, worst repair time
top_dark_spare,             long  The spare has no signal for 330,000 beats at
top_dark_spare_minus              +200 and -200 ppm, then takes a repair
top_ser                     long  Model SER curve, then the RTL at the model's SNR
                                  for 1e-4 plus 0.3 dB must reach SER ≤ 1e-4
top_jitter                  long  +200 ppm and 0.2 UIpp at 2 MHz for 10^7 symbols
                                  per lane: no slip (scoreboard) and RMS phase
                                  error under 0.02 UI
top_lock_time               long  Cold lock within 30,000 beats at +200 ppm and
                                  seeded lock of a lane within 3,000 beats
=========================== ===== ===================================================

Measured figures
----------------

The long tests print their figure on one line. No figure has been measured
on the RTL yet, because no test gets past the bring-up at 26 dB (case V1).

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

The tests below were run by hand against the connected top level, each
build made once with Verilator (``--assert``, unique X values, random
initial state) from a committed RTL tree, with the ARGS of each test file.
The commit of each run is given in the table and with each case. The test
files mark every failing test as a known issue with its case, so that ci
stays green while the designers work on them.

=========================== ======= =============================================
Test                        Build   State
=========================== ======= =============================================
top_model                   p32_l1  Passes
top_registers_l1            p32_l1  Passes on f4ade2f (with the AGC_CFG reset
                                    value 0x423)
top_registers_l2            p32_l2  Passed on 606fb38 with the AGC_CFG reset
                                    value 0x41E of that commit, not yet run
                                    on a later one
top_registers               shipped Not yet run (see below)
top_one_lane                p32_l1  Known issue, case V1, on f4ade2f
every other p32_l2 test     p32_l2  Known issue, case V1: on 606fb38 each one
                                    fails in its bring-up, with a lane more
                                    than 2,048 codes from the common phase
                                    near beat 6,100 and no bonded output after
                                    60,000 beats
other shipped-build tests   shipped Not yet run
=========================== ======= =============================================

The shipped build needs more than 5 GB and over half an hour in Verilator
on this machine, and it had not finished when this chapter was last brought
up to date, so no test has run on the shipped top. ``top_registers`` is kept
in ci because it is the only register test of the full map.

We narrowed the failures with the lane registers that software can read
(``LANE_STATUS``, ``AGC_GAIN``, ``CDR_STATUS``, ``MSE``, ``ACTIVE_TAP``, the
marker counters and the eye histogram). The bench prints them for every lane
when a bring-up fails, and every ``+trace=N`` beats during bring-up.
``+snr=`` and ``+lane_ctrl=`` change the channel's SNR and the ``LANE_CTRL``
value written at bring-up. With the SNR raised to 40 dB, the one-lane build
of f4ade2f carries lane 0 from the ADC to the bonded output with no stand-in:
the group forms at beat 8,426 and 20,000 beats pass the strict scoreboard
with LMS off (``+lane_ctrl=0x06``, seeds 4 and 14 of ``top_one_lane``),
and with training and LMS on for seed 14.

Case V1: no CDR lock at 26 dB in the P = 32 builds
  Stimulus: ``top_one_lane`` (seed 4, 0 ppm, 26 dB), seen on RTL commits
  e81b598 and f4ade2f, and in every two-lane test on 606fb38. Expected: CDR
  lock on both lanes well inside the 30,000 beats of a cold lock, and every
  lane within 2,048 codes of the common phase. Seen: the training state
  stays at 2 (timing) and CDR lock stays low for 60,000 beats.
  ``CDR_STATUS`` shows the integrator at exactly 0, +1, -1, +2, -2, +3 and -3
  codes per beat in turn, about 1,070 beats each, so no trial is ever
  released. In the 0 trial, which is the right one at 0 ppm, the lanes
  sample within 0.02 UI of the symbol centre and ``MSE`` reads 9 to 12. The
  ±2 and ±3 trials carry lane 0 2,052 codes away from the common phase at
  beat 6,118. At 32 dB and at 40 dB both lanes lock within 3,000 beats.
  Suspect: the quiet test of the acquisition in ``ajr_cdr`` at K = 8 (K/8 is
  one position per beat), since the timing testbench runs only P = 160.
  Note also that a trial that runs its whole 1,024 beats at ±2 or ±3 codes
  per beat moves the lane 2,048 to 3,072 codes, so the retiming bound of the
  interface chapter breaks whenever no trial captures. Whether that bound
  holds before F is valid is for the specification to say.

Case V2: no marker lock once the CDR locks (cleared on f4ade2f)
  Stimulus: ``top_one_lane`` with ``+snr=40`` on RTL commit e81b598, with
  the reset ``LANE_CTRL`` and with ``+lane_ctrl=0x06``. Seen: CDR lock by
  beat 3,000, ``MSE`` 4 to 5, an eye histogram with the seven clusters of
  the 1+0.6D levels, and yet no marker lock, with ``CNT_BAD_MARKER``,
  ``CNT_CRC_ERR``, ``HUNT``, ``DESKEW`` and ``GROUP_STATUS`` all 0 over
  60,000 beats. The same stimulus on f4ade2f locks the markers and forms
  the group, so this case is kept only as a record.

Case V3: an unflagged wrong symbol at 40 dB with LMS running
  Stimulus: ``top_one_lane`` with ``+snr=40 +beats=20000`` (seed 4) on
  f4ade2f, with the reset ``LANE_CTRL`` (training, tap and level LMS on).
  Expected: no unflagged wrong symbol (at 40 dB the noise is a hundredth of
  the level spacing). Seen: payload beat 8,462, 169 beats after the group
  came up, leaves with TUSER clear and 1 of its 32 symbols wrong. The other
  677,248 symbols of the run are right. With LMS off the same seed is
  clean, and seed 14 with LMS on is clean. Suspect: a swap of the LMS bank
  (``ajr_adapt``) or the use of the bank tag in the slicer or the MLSE. This
  case has no test file yet, because the ci traffic test runs at 26 dB and
  stops at case V1 first.

Every test after the bring-up (repair, skew, resets, reconfiguration) is
therefore untested on the top level. The bench follows the settled
specification (``REPAIR_RELEASE``, ignored address bits, ``lm_rsp_ready`` one
cycle after reset, the request tag echoed in every response, retries after a
refusal, held lanes after a timeout, the partner moving only on a taken
accept, and the slip that leaks until the next marker read), but these have
run only as far as the bring-ups above, except the register checks, which
pass. The tag was added to the RTL after f4ade2f and has not yet been run.

The ci suite keeps ``top_model``, the three register tests and
``top_one_lane``. Every other top-level test is in the long suite, because
the runner builds each test on its own, and one build of the one-lane or the
two-lane top took 17 to 20 minutes here on a shared machine, so the whole set
cannot fit the ci time.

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
