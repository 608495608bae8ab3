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
  sequence at a new phase. It can also damage one marker on one physical
  lane by moving chosen header symbols to the other outer level. Payload
  beats are kept for 8,192 beats for the scoreboard.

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
  send the logical lane on the spare 8 beats later, also when the block no
  longer waits for it. A stale response moves nothing.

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
  The step is the code difference read in -32 to +31, as the interface
  chapter unwraps it, and every run prints how many codes and beats the
  step check saw and the largest step. A run that clocked the block but
  checked no beat fails. ``top_phase_clamp`` first checks the unwrapping
  against twelve steps worked out by hand, among them ±4, ±5 and the two
  ends of the range.
* A lane that is not tracking stays where it stopped against the common
  phase. The bench knows when a lane stops tracking, because it drives
  signal detect and writes ``LANE_CTRL`` (soft reset set or ``CDR_EN``
  clear). It takes the lane's distance to the common phase 16 beats later,
  to allow for the status delay, and from then on fails the test when the
  lane has moved more than the bound from there. The interface chapter
  states that such a lane advances by exactly the common step but gives
  no tolerance, so the bound is the PHY's 2,048 codes for now
  (``+hold_codes=N`` sets another). Every run prints the worst distance
  seen.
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

In strict mode every unflagged wrong symbol fails the test, with no
exception for slips. The SER test
counts symbol errors instead and fails only on a word with more than a
quarter of its symbols wrong, which is a misaligned or foreign word. A test
can also give one logical lane its own limit on the wrong symbols of an
unflagged word while the other lanes keep the scoreboard's rule.

A test can add its own check in every cycle (a lane kept failed, a lane
kept aligned). The bench also records the cycle of every rise of a lane's
CDR lock on ``lm_status``, every rise of ``lm_req_valid`` and every refusal
taken, for the tests that time repairs and hold-offs.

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
``ajr_top_p64_l4``        Four lanes and a spare, P = 64, 16 taps, the
                          larger build of the failing cases
``ajr_top_p32_l8``        Eight lanes and a spare, P = 32, 8 taps
========================= ===================================================

The small builds sit in ``dv/builds`` (``dv/top/builds`` for the one-lane
build) with their file lists, and each has its C++ main in ``dv/top``.
Together they cover 1, 2, 4 and 8 lanes, P = 32, 64 and 160, and 8, 12 and
16 taps at the top level. The build times below are of the bench's
harness build with the flow's simulator command and two compile jobs, as
``dv/run_tests.sh`` makes it, on the shared 8-core machine.

==================== ===================== =====================
Build                Load average near 5   Load average 25 to 30
==================== ===================== =====================
``ajr_top_p32_l2``   16 s                  61 to 75 s
``ajr_top_p64_l4``   15 to 18 s            56 to 139 s
``ajr_top_p32_l8``   13 to 17 s            49 s
==================== ===================== =====================

Under the heavier load a test of the four-lane build simulated about 50
beats a second. Verilator's lint (``--lint-only -Wall``) of the two new
builds gives the same two unused-signal warnings as that of
``ajr_top_p32_l2``, and slang passes both.

Tests
-----

Every test is a ``.test`` file in ``dv/top`` run by ``dv/run_tests.sh``.
Seeds are fixed in the files. A test that fails on an issue not yet mended
carries a ``KNOWN_ISSUE`` line, which describes the issue, and a
``KNOWN_ERROR`` line, which names the failed checks that the issue causes.
The C++ bench counts every failed check under its message as written in the
bench, before the values are filled in, and lists each distinct one with its
count just before its verdict, for example::

   failed checks: 1
   failed 2 times: lane %d: unflagged beat %lld has %d of %d symbols wrong
   TEST FAILED

``KNOWN_ERROR`` is an extended regular expression that must match each
``failed`` line whole, count included. The runner reports the test as a
known issue, which does not fail the run, only when the bench reached its
verdict with exit code 1 and every line of its list matches. Any other
failed check fails the test, and so do a build failure, a time-out, a
crash, a missing list and a ``KNOWN_ISSUE`` line without ``KNOWN_ERROR``.
The cycle watchdog, a test stopped by an exception and an error that the
model reports (a failed RTL assertion or ``$error``) are never excused. A
failed assertion normally stops the model before the bench's verdict. With
a raised error limit (``+verilator+error+limit+N``) the model runs on, and
the bench counts the error as a failed check of its own. A test that passes
in spite of its known issue passes, and the runner says so. ``make
test-runner`` checks each of these verdicts on a small fixture bench in
``dv/runner``.

The bench brings the link up as software
would: it sets each lane's AGC target for 16 LSB per level unit, loads the
MMSE taps of the channel into the shadow bank through ``BANK_CTRL``, and sets
``BOND_EN`` and ``FREQ_SHARE_EN``.

=============================== =============== =======================================================
Test                            Suite           What it does and checks
=============================== =============== =======================================================
top_model                       ci              Marker CRC and layout, MLSE against the theory within
                                                0.2 dB at SER 1e-4 (2·10^6 symbols), the floating-point
                                                link error-free at 26 dB
top_registers_l1,               ci, long        Reset value of every register of the map but the three
top_registers_l2,               (shipped)       below, PSLVERR and no change on unmapped addresses and
top_registers_l4,                               read-only registers, read-back masks, byte strobes,
top_registers_l8,                               address bits 1 and 0 ignored, write-only reads
top_registers                                   (REPAIR_RELEASE included), W1C and irq, commit error
                                                with RESULT 5, the main tap, a software bank load
top_registers_added_l1,         ci              HEALTH_CFG (with CLOSED_THRESH), REPAIR_HOLDOFF and
top_registers_added_l2,                         ACQ_TIMEOUT: reset values, read-back masks and a byte
top_registers_added_l4                          strobe, LANE_STATUS bits 16 to 18 clear after reset,
                                                0x064 unmapped
top_one_lane                    ci              One lane from ADC to bonded output with no stand-ins,
                                                from random initial state, then a clean run of several
                                                thousand beats
top_one_lane_seed2              ci              The same with another seed
top_traffic_l4,                 ci, long (l8)   The same on every lane of the four-lane and eight-lane
top_traffic_l8                                  builds
top_marker_reads_l8             ci              The eight-lane build through two group marker reads.
                                                Every lane, the spare included, must be aligned at the
                                                first and no logical lane erased from the link coming
                                                up to that read. Lanes 3 to 8 are then put in soft
                                                reset, and at the second read exactly they must be
                                                not aligned, while lanes 0 to 2 stay clean
top_all_lanes_skew              long            Every lane of the shipped build with a random skew up
                                                to 64 beats
top_reset_traffic               ci              Lane soft reset under traffic (lane erased, the others
                                                untouched, an APB read in the cycle after it ends),
                                                then a global reset with a read started in the first
                                                cycle after rst_n rises
top_commit_reject               ci              Commits with two logical lanes on one physical lane, a
                                                physical lane that does not exist, lane count 0 and
                                                NUM_LANES + 1: RESULT, IRQ, active map unchanged,
                                                traffic untouched
top_planned_switch,             long            The partner sends the last logical lane on the spare
top_planned_switch_l4                           too, software commits the move, no beat of that lane is
                                                erased
top_loss_of_signal              ci              Loss of signal on lane 0 with signal detect high for
                                                200 beats, no unflagged wrong word
top_phase_jump,                 long, ci (step) One-UI phase jump on lane 0, ramped over 8 beats and as
top_phase_jump_l4,                              a step
top_phase_jump_step
top_skew_drift,                 ci, long (l4)   After bring-up the delay of a mapped lane other than
top_skew_drift_plus,                            the master drifts by +2 UI and back at a quarter UI per
top_skew_drift_l4                               marker period, with the other lanes still, at 0 ppm and
                                                at +200 ppm (``_plus``). Its clock recovery follows, so
                                                its symbols do not move, and the watch's sum between
                                                two good markers stays near 16 codes, under its 32. No
                                                beat of any lane may be erased, the drifting lane keeps
                                                its marker lock, and its phase against a still lane
                                                must follow the delay within 16 codes
top_skew_drift_master           long            The same drift on the master lane. The common phase
                                                follows it, so every other lane moves by about 16 codes
                                                per marker period against its watch, and again no beat
                                                of any lane may be erased
top_skew_drift_fast,            ci, long (l4)   A mapped lane other than the master drifts by one UI
top_skew_drift_fast_l4                          over half a marker period, placed between two markers,
                                                so its watch must fire before the next one (marker lock
                                                lost with PHASE_ALARM). Only that lane may be erased.
                                                No alarm can come once a marker has passed after the
                                                drift, so the lane must be clean again once the group
                                                has read the second marker after the drift, at most
                                                DESKEW_DEPTH + 43 beats after that marker's ADC word
                                                (data path 41, aligner 1, read 2 and the largest delay,
                                                DESKEW_DEPTH - 1)
top_skew_drift_straddle         long            The same drift centred on a marker, so that the watch
                                                sees half a UI on each side, right at its limit. The
                                                lane may be erased or not, under the same bound
top_phase_step_quarter,         ci (2 + 1),     The phase of a payload lane that is not the master
_l4, _shipped,                  long            steps by +0.25 UI (16 codes) and, three marker periods
top_phase_step_quarter_low_snr,                 later, by -0.25 UI, at 26 dB and at 19.45 dB
_low_snr_l4, _low_snr_shipped                   (``_low_snr``) on the 2 + 1, four-lane and shipped
                                                builds. Its code must move 16 codes down and then 16
                                                up within 4 (a higher phase samples later, and a slip
                                                is a whole UI more or less), and the lane must keep
                                                CDR lock. The other lanes are never erased, and the
                                                stepped lane is clean again within 2 marker periods
                                                plus its delay plus 61 beats (K = 8) or 59 (K = 16 or
                                                32) of each step and unerased over the last 1,000
                                                beats of each. The lane rides each step in quality
                                                hold, so it must keep its marker lock on
                                                ``lm_status`` in every cycle, read CDR and marker
                                                lock in ``LANE_STATUS`` 2,000 beats after the step
                                                and locked, aligned and good without an alarm at
                                                its end, and its erased payload beats, from the
                                                first to the last with the marker beats left out,
                                                must span at most MARKER_PERIOD + 384. The low-SNR
                                                runs are brought up at 26 dB and count symbol
                                                errors, failing a word with more than a quarter of
                                                its symbols wrong or more than 32 wrong symbols in
                                                the 256 beats plus the path after a step, and the
                                                26 dB runs are strict
top_phase_clamp                 ci              Brought up at 0 ppm, the partner sweeps to +2,148 ppm
                                                (4.4 codes a beat at P = 32, past the 4-code clamp)
                                                over 1,000 beats, holds 24 beats and sweeps back, and
                                                then the same to -2,148 ppm. Every lane must take a run
                                                of at least 8 steps of exactly -4 and of +4 codes
                                                while CDR-locked, and every lane must be clean again
                                                within 8 marker periods of each sweep (the group may
                                                go down meanwhile). The interface chapter gives no
                                                bound for a sweep past the clamp, so this one only
                                                asks that the link comes back, after F is cleared
                                                (below). Strict scoreboard throughout
top_relock                      ci              A marker-locked payload lane that is not the master
                                                has ``CDR_EN`` cleared 64 beats after a marker, which
                                                drops its CDR lock and disarms its phase watch, while
                                                its data moves by +1 UI over a third of a marker
                                                period. ``CDR_EN`` is then set and the lane locks on
                                                the next symbol. The test requires that the lock
                                                fell, that it rose again before the lane's next
                                                marker and that the lane's symbols moved by one UI
                                                against another lane. No beat of the lane may leave
                                                unflagged from 8 beats after the lock loss until that
                                                marker has been read (its ADC word plus 41 beats plus
                                                the lane's delay), the other lane is never erased,
                                                and every lane is clean again within 4 marker
                                                periods. Health settings at their reset values,
                                                strict scoreboard
top_step_sweep,                 ci, long        One lane's sampling phase steps by +0.125 UI, back,
top_step_sweep_low_snr,         (``_master``)   then -0.125 UI and back, and the same at 0.25 and
top_step_sweep_master,                          0.375 UI, at 26 dB (strict) and 19.45 dB
top_step_sweep_master_low_snr                   (``_low_snr``). The lane is a payload lane that is
                                                not the master, or in ``_master`` the master after
                                                it has been moved onto logical lane 0. Each step is
                                                a shot, checked as described below
top_step_marker                 ci              Quarter-UI steps and their steps back, with the first
                                                stepped ADC word 2 words before, on and 2 words
                                                after the word that holds the first symbol of one
                                                of the lane's markers, 26 dB
top_step_swap                   ci              Quarter-UI steps and their steps back, each followed
                                                by a software bank load (the model's taps, α one
                                                LSB from the active value) whose first word on the
                                                new bank comes 2, 12 and 48 beats after the first
                                                stepped word. The first ``BANK_CTRL`` read after
                                                the commit must find the swap done and the new α
                                                active, 26 dB
top_step_train,                 ci              Steps faster than the loop settles: eight steps of
top_step_train_low_snr                          alternately +0.25 and -0.25 UI, 16 beats apart,
                                                three steps of 0.125 UI 24 beats apart each way and
                                                back, and quarter-UI steps taken back after 64
                                                beats, at 26 and 19.45 dB
top_one_lane_left               ci              Every lane but one loses its signal
top_master_fail_step            ci              A 100 ppm frequency step while the master lane loses
                                                its signal, with the master first moved onto the
                                                lane of logical lane 0 if the spare holds it: the
                                                failed lane carries a logical lane, master handed
                                                over, every other lane clean at the end
top_master_fail_step_low_snr,   ci, long        The same at 19.45 dB on the 2 + 1 and the shipped
_shipped                        (shipped)       build, brought up at 26 dB: the failed lane carries
                                                a logical lane, master handed over, no surviving
                                                lane erased, no word with more than a quarter of
                                                its symbols wrong
top_handoff_start,              ci, long        The CDR master, on a payload lane, loses its signal
top_handoff_middle,             (``_shipped``)  during a step of +100 ppm or -100 ppm (``_minus``):
top_handoff_settled,                            in the step's first beat, once F has made half its
top_handoff_second, each also                   way, or once F has settled. In ``_second`` the lane
``_minus``, ``_low_snr`` and                    that takes over loses its signal 16 beats after it
``_shipped``                                    does. 2 + 1 and shipped builds, 26 and 19.45 dB
                                                (``_low_snr``). Surviving lanes stay up and are
                                                never erased, every move of the master follows the
                                                election, and F, read about every three beats,
                                                keeps the clamp, the hold of 64 beats and the new
                                                master's transfer (see below)
top_freq_step,                  ci, long        The same step of +100 ppm or -100 ppm (``_minus``)
top_freq_step_minus, each also  (``_shipped``)  with no lane taken down, at 26 and 19.45 dB
``_low_snr`` and ``_shipped``                   (``_low_snr``) on the 2 + 1 and shipped builds.
                                                Every lane must ride it under the checks of the
                                                handoff tests, the master must keep its role, and F
                                                must settle on the new offset
top_handoff_late_shipped_1      long            Shipped build at 26 dB, lane skews spread over up to
to ``_5``                                       64 beats and a partner offset of -79 to +72 ppm (one
                                                per test): a +100 ppm step, and the master's
                                                adc_valid falls 100 to 300 beats later. Under the
                                                checks of the handoff tests no surviving logical
                                                lane may be erased or carry a wrong symbol from the
                                                step to 3,000 beats after the failure, and a master
                                                must then be elected on another lane
top_phase_step_others,          ci, long        The sampling phase of one lane steps by +0.25 UI
top_phase_step_others_low_snr,  (``_shipped``)  and, three marker periods later, by -0.25 UI. The
top_phase_step_others_master,                   stepped lane is the highest payload lane that is
each also ``_shipped``                          not the master, or in ``_master`` the master after
                                                it has been moved off the spare. Every other lane
                                                is held to the checks of the handoff tests from the
                                                first step to three marker periods after the
                                                second, must end locked, aligned (if mapped) and
                                                good without an alarm in ``LANE_STATUS``, and must
                                                count no lock loss. The master must keep its role
                                                unless it is the stepped lane, and F must hold over
                                                every handoff. The stepped lane itself is left to
                                                ``top_phase_step_quarter``
top_marker_on_swap,             ci              Three software bank swaps on lane 0, one per marker
top_marker_on_swap_late                         period, aimed by the specified count so that the
                                                first word on the new bank is the word before the
                                                marker's first ADC word, that word and the word
                                                after it. Each must be done with the new α active in
                                                the first ``BANK_CTRL`` read after its commit, no
                                                logical lane may be erased and no unflagged word
                                                wrong, and the covered run must hit the lane's
                                                cover property of each aim. Bring-up loads the banks
                                                more than 100 words away from any marker, and
                                                ``SW_OWN`` then stays set on every lane, so no other
                                                swap comes near a marker. In ``_late`` lane 0 lags by
                                                P - 2 symbols, which puts the marker's first symbol in
                                                the last NUM_PRE samples of its ADC word
top_skew_64,                    ci, long        The last logical lane 64 beats behind lane 0, with the
top_skew_64_late,                               marker at symbol offset 0 or P - 1
top_skew_64_late_l4
top_window_edges,               ci              Lane 0 forms the group alone while the other lanes are
top_window_edges_depth                          in soft reset, then the last lane joins W beats later
                                                (delay DMIN) or DESKEW_DEPTH - 1 - W - DMIN beats
                                                earlier (delay DESKEW_DEPTH - 1): DESKEW of both lanes,
                                                every lane clean
top_repair,                     ci, long (l8)   A mapped lane loses its signal, the lane manager
top_repair_stale,                               repairs it through the link manager (with a stale
top_repair_l8                                   response first in the second test)
top_repair_refused              ci              The link manager refuses every request: IRQ, a new
                                                request after each refusal, none once REPAIR_EN is
                                                cleared, then the spare is no longer reserved and the
                                                failed lane stays erased
top_repair_holdoff              ci              The link manager refuses after 30 beats with
                                                REPAIR_HOLDOFF at 2,000: each new request rises at
                                                least 2,000 and at most 3,000 beats after the refusal
                                                was taken
top_repair_timeout              ci              The link manager never answers, REPAIR_TIMEOUT at
                                                2,000: IRQ, no request while the lanes are held, the
                                                failed lane stays erased, and the request (0, 0, spare)
                                                again after REPAIR_RELEASE
top_repair_en_clear             ci              REPAIR_EN is cleared 500 beats after the request, with
                                                the accept due 3,000 beats after it: no repair
                                                outstanding 100 beats later, no new request, the other
                                                lanes untouched, then REPAIR_RELEASE and REPAIR_EN set
                                                again and the lane is repaired
top_soft_reset_failed           ci              Lane 0 fails and its request waits 3,000 beats for the
                                                accept. Software holds lane 0 in soft reset for 100
                                                beats while its signal returns. Lane 0 must read failed
                                                on lm_status in every cycle until logical lane 0 leaves
                                                clean from the spare (rule 6), with one request
top_repair_second_failure,      long            Lane 0 fails and its request waits on a slow link
top_repair_second_failure_l4                    manager. Every other mapped lane then fails. No second
                                                request, the first repair must complete although no
                                                mapped lane is aligned, and the output is restored once
                                                the failed lanes return
top_repair_reserved_commit      ci              A software commit onto the reserved spare gets RESULT
                                                3, and the repair still completes
top_dead_lane,                  ci              The last logical lane has no signal from reset, or
top_dead_lane_no_lock                           signal detect high over noise of about a signal's
                                                level. With ACQ_TIMEOUT at 5,000 the lane must read
                                                failed on lm_status within 10,000 beats of reset (and
                                                show LANE_STATUS bit 18 without CDR lock in the second
                                                test), then be repaired onto the spare
top_early_loss,                 ci              One-lane build with REPAIR_EN: lane 0 loses its
top_early_loss_acq_off,                         signal for good 50 to 250 beats after logical lane 0
top_early_loss_cdr,                             first leaves good data (four points across the range,
top_early_loss_cdr_acq_off                      each from reset), or is cut to noise with adc_valid
                                                high so that its CDR lock falls (``_cdr``), with
                                                ACQ_TIMEOUT at reset or zero (``_acq_off``). The lane
                                                must read failed on lm_status within 16 beats of the
                                                loss or of the lock's fall, not by the acquisition
                                                timeout, the request must follow within 32 beats, and
                                                logical lane 0 must be clean on the spare for 200
                                                beats within 10,000 beats of the loss
top_join_at_takedown,           ci              One-lane build: the only mapped lane loses its signal
top_join_at_takedown_neighbours                 before a marker, and the link manager's accept (after
                                                230 to 250 beats) is aimed at 0 to 30 beats after
                                                that marker reaches the lane, so the spare is due to
                                                join at the marker read two marker periods after the
                                                one that dropped lane 0. The group must stay up (no
                                                IRQ_GROUP_DOWN, no two low TVALID beats) and logical
                                                lane 0 must be restored within 10,000 beats. The
                                                second test aims the accept 60 to 10 beats before and
                                                40 to 60 beats after the marker
top_damaged_marker              ci              Three header symbols (one each in the sync word, the
                                                sequence count and the CRC) of one marker on the last
                                                logical lane are flipped: the lane stays aligned on
                                                lm_status in every cycle, CNT_ALIGN_ERR and IRQ_STATUS
                                                bit 8 do not move, and the lane is clean at the end
top_idle_hold,                  long            At +200 and -200 ppm the spare is held 20,000 beats
top_idle_hold_minus                             each in soft reset, with CDR_EN clear and without
                                                signal, under the bench's check of lanes that are not
                                                tracking, with the mapped lanes clean
top_lane_count                  ci              Lane count lowered and raised under traffic: the
                                                leaving lane is erased at once, the other is never
                                                erased
top_duplicate_id                ci              The spare carries lane 0's ID: interrupt, a commit with
                                                two ID-0 lanes gets RESULT 4, and traffic is untouched
top_partner_restart,            long            The partner restarts its markers at a new phase: the
top_partner_restart_l4                          group goes down and forms anew
top_repair_200,                 long            200 randomized reconfiguration events at 26 dB, at 0,
top_repair_200_plus,                            +200 and -200 ppm (the last at 0 ppm on the four-lane
top_repair_200_minus,                           build), described below
top_repair_200_l4
top_dark_spare,                 long            The spare has no signal for 330,000 beats at +200 and
top_dark_spare_minus,                           -200 ppm, then takes a repair
top_dark_spare_l4,
top_dark_spare_minus_l4
top_ser                         long            Model SER curve, then the RTL at the model's SNR for
                                                1e-4 plus 0.3 dB must reach SER ≤ 1e-4
top_jitter                      long            +200 ppm and 0.2 UIpp at 2 MHz for 10^7 symbols per
                                                lane at 26 dB: no slip (scoreboard) and RMS phase error
                                                under 0.02 UI on physical lanes 0 to 7
top_jitter_low_snr,             long            The same on every physical lane, at 19.45 dB (the
top_jitter_low_snr_minus,                       first two) or 25 dB, at +200 ppm or -200 ppm
top_jitter_25,                                  (``_minus``), described below
top_jitter_25_minus
top_lock_time                   long            Cold lock within 30,000 beats at +200 ppm and seeded
                                                lock of a lane within 3,000 beats. ``LANE_STATUS``
                                                of every lane is read every 256 beats during the
                                                cold lock and the 5,000 beats after it, and for one
                                                marker period after the seeded lock, and no lane may
                                                show ``PHASE_ALARM``. The alarm is held until the
                                                lane has relocked on two markers, longer than any
                                                gap between reads
=============================== =============== =======================================================

The ``top_step_*`` tests share one way of checking a shot, which is one
step or a group of steps of the lane's sampling offset. The bench changes
the model's offset between two ADC words, and every output word is checked
by the scoreboard as usual. For each shot the bench also requires:

* The lane's code, averaged over 512 beats before the first step and over
  the last 512 beats of the shot, moves by -64 codes per UI of net offset,
  within 4 codes. A shot that the lane need not ride (a 0.375 UI step or a
  train) may instead slip by one whole UI either way, never by more,
  because after a CDR lock loss the frequency is held and the proportional
  path alone takes the lane to the nearest stable point (lane loops
  chapter, "Acquisition"). Every step test runs at 0 ppm, where a locked
  lane's code holds still between steps. With a frequency offset the code
  moves throughout and this check fails (in a hand run at +200 ppm the
  code moved 3,817 to 5,182 codes in each shot).
* On a single step of at most 0.25 UI the lane keeps its CDR lock (case
  V18 of the design review). After any lock loss it locks again within
  3,000 beats, the seeded lock target.
* The lane leaves no erased beat after its deadline and none in the 1,000
  or more beats from the deadline to the end of the shot. The deadline is
  the later of the last step plus the closed-eye latency (10 beats at
  K = 8), two marker periods, 41 beats to the deskew buffer, the lane's
  delay, 2 beats of read and 8 of output registers, and the last CDR lock
  loss plus 3,000 beats and the same two marker periods and path. This is
  the rule of "Bonded output" that a lane taken down by a check is erased
  until it has locked on two good markers and rejoined at the group's
  read, and that after a lock loss it waits for a good marker taken with
  CDR lock.
* No other lane is erased during the shot, except in ``_master`` when the
  master lost its lock or stepped by more than 0.25 UI. The common phase
  then follows the master, so the other lanes' phase watches may fire, and
  they must meet the same deadline.
* At 19.45 dB the scoreboard counts symbol errors and fails a word with
  more than a quarter of its symbols wrong. The shot also fails when more
  than 32 wrong symbols (a word's worth) leave unflagged on the lane within
  256 beats plus the path of any step. The channel's own error events,
  at about one symbol in 10^4, left up to 10 in the 512 beats before a
  step.

Each shot prints the code's movement, the CDR and marker lock falls and
rises, the erased span against the deadline, the unflagged wrong symbols
near the steps and in the 512 beats before, the worst word near the steps
and elsewhere, the lane's lock-loss, bad-marker and alignment counters,
and the alarms in ``LANE_STATUS`` 1,000 beats after the step. In
``_master`` a step that takes the master down hands the role to another
lane, and the bench moves it back (``PREF_MASTER`` and 200 beats of soft
reset of the new master) before the next shot. The logical lane that the
lane in soft reset carries must be erased from the output beat two cycles
after the setting write's ``pready`` up to and including that of the cycle
after the clearing write's ``pready`` (interface specification, "Reset").

The names of the tests on the larger builds end in the build (``_l4``,
``_l8``). They run the test function of the two-lane test of the same name
with the same seed.

``top_repair_200`` and its variants draw 200 events from a generator of
their own, seeded from the test's seed, so the mix is the same on every run.
Each event is a repair (40 %), a planned switch (15 %), a software bank
load of a random lane (20 %), a master handoff (10 %) or a lane count
change (15 %), and the bench waits for every active lane to be clean for
200 beats and then 500 to 3,000 beats more before the next one. In a repair
a mapped lane below the active count loses its signal, with signal detect
held for 0 to 300 beats. The lane lost in the previous repair comes back as
an idle spare, in half of the repairs only 20 beats after the new failure,
so that the spare's CDR lock then comes after it. The repair is timed from
the later of the failure and the spare's last CDR lock rise on
``lm_status`` to the beat in which every active lane has delivered 200
clean beats, and the worst of these must stay within 10,000 beats. A
planned switch waits for a marker after the partner's change (E2 of the
repair protocol), then for the spare aligned with the lane's ID, commits,
and requires that no beat of the lane is erased. A master handoff sets
``PREF_MASTER`` to another lane and holds the master in soft reset for 200
beats, during which the logical lane it carries must be erased from the
output beat of the cycle after the lane is held (interface specification,
"Reset"), and the master must then have moved to another lane, unless no other
lane is healthy by its ``LANE_STATUS`` (signal detect and CDR lock, not
failed, no quality alarm). The master is elected among the healthy lanes
only, and a lane whose quality alarm is set is not healthy (interface
specification, "Frequency sharing"), so with no such lane the block is
right to leave F without a master. The run then prints a note instead. A lane count change commits the active
map as read back with a count from 1 to NUM_LANES. The scoreboard is strict
throughout, and a scoreboard failure does not end the run.

The jitter tests with a stated SNR (``top_jitter_low_snr``,
``top_jitter_25`` and their ``_minus`` variants) bring the link up at
26 dB with the offset and the jitter already applied. At SER 1e-4 a word of
160 symbols is clean only 98.4 % of the time, so no lane would get the
clean streak of 1,000 beats that the bring-up waits for. The channel then
drops to the test's SNR, and after 2,000 beats the test measures 10^7
symbols per lane. The partner has one
transmit clock and the block one common frequency ("Frequency sharing"),
so every lane sees the same offset, and each sign has its own run.

For each physical lane the test takes the sampling position of the first
sample of every word against the partner's symbol grid, centred on the
lane's circular mean over the first 2,000 beats. The RMS phase error is the
deviation of that error about its mean. The error is also unwrapped from
beat to beat, so a whole-UI slip, which the wrapped error hides, shows as a
departure of half a UI or more from the centre and is counted as a slip.
Every mapped lane must stay under 0.02 UI with no slip and no beat beyond
0.45 UI, and the spare's figure is printed. At 25 dB the scoreboard is
strict. At 19.45 dB the channel itself leaves about one symbol in 10^4
wrong, so the scoreboard counts symbol errors there and fails a word with
more than a quarter of its symbols wrong (a shifted or foreign word), as in
``top_ser``. The test prints the SNR beside each figure, with the symbol
error count and the erased beats of every lane.

The handoff tests (``top_handoff_*``) bring the link up at 26 dB, move the
master off the spare as ``top_master_fail_step`` does, drop to the test's
SNR and wait until every lane is locked and no logical lane has been erased
for 2,000 beats. The partner's frequency then steps by 100 ppm and the
master loses its signal, with signal detect held for 50 more beats. The
middle case takes the master down in the beat after F has first been read
half way from its value before the step to the value of the new offset,
and the settled case once F has stayed within 5 % of that way from it for
2,048 beats. At P = 32 F wanders by about 1.5 % of the way once settled,
so a tighter bound would not be met. In these two cases the lane that holds
the role at that point is taken down, which is the first master unless the
step itself has moved the role. In ``_second``, ``PREF_MASTER`` names
the lane that is to take over, and that lane loses its signal 16 beats
after it shows the master flag, well inside the first hold. It is the spare
in the 2 + 1 build, where no other payload lane would be left, and the
highest other payload lane in the shipped build. The case ``none``
(``top_freq_step``) takes no lane down and waits until F has settled as
the settled case does, and then for two more marker periods.

From the step to the end, two marker periods after the last handoff, the
test checks in every cycle that each surviving lane shows signal detect,
CDR lock and marker lock on ``lm_status`` and is not failed (a mapped lane
must also be aligned), and that no surviving logical lane is erased. Every
move of the master flag must go to the lane that the election gives:
``PREF_MASTER`` if it is healthy, or else the lowest-numbered healthy lane.
A quality alarm also takes a lane out of the election but shows only in
``LANE_STATUS``, so when the flag leaves a lane that the test did not take
down, or passes over a lane that ``lm_status`` shows CDR-locked and not
failed, the test reads that lane's ``LANE_STATUS`` at once and fails unless
it shows the quality alarm, a failure or no CDR lock. The scoreboard is
strict at 26 dB and counts symbol errors at 19.45 dB, as in the jitter
tests.

F is read from ``FREQ_STATUS`` in back-to-back APB reads, one every three
beats. Every eighth read is ``MASTER_STATUS`` instead, which must show F
valid and a master, or ``LANE_STATUS`` of the next surviving lane, which
must show no phase or quality alarm and no failure. At 19.45 dB a
surviving lane may leave at most 32 wrong symbols unflagged within 563
beats (256 beats and the longest path to the output) of the step and of
the master's failure, as in the step tests. The channel alone leaves about
9 there at P = 160. These checks are made on F:

* Between two reads F moves by at most 256 (1/256 code) per beat.
* Every read from 4 beats after a move of the master flag on ``lm_status``
  to 4 beats before the end of the hold gives the same F. The hold ends 64
  beats after the last move of a chain of moves each within 64 beats of the
  one before, and the 4 beats at each end cover the status and read
  registers. Every chain is checked, those that a step causes before the
  master's failure included.
* After a chain that leaves a new master, F moves again within 80 beats of
  its last move. The new master's first transfer lands 64 beats after the
  move, and up to four other reads may come between two reads of F. The
  settled case's own handoff is left out, since its new master's integrator
  holds almost nothing.
* At the end F lies within 5 % of the way, plus 512, of -δ·P·64·2^16 for
  the new offset δ (-67,109 at +100 ppm and P = 160, -13,422 at P = 32).

For 48 beats from the step and from the master's failure the log gives,
beat by beat, each lane's move against the common phase since the step and
its sampling offset from the partner's symbol centres, both in codes.

Short soft resets and signal-detect glitches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_pulse_*`` tests hit one lane, or two at once, with a short pulse
while every lane carries traffic, and then check that the lane goes down
and comes back by the rules of "Bonded output" while the other lanes never
notice. A pulse is one of these:

* ``LANE_CTRL.SOFT_RESET`` set and cleared again by two APB writes. Every
  transfer takes a setup cycle and two access cycles, so the shortest soft
  reset that software can make is 3 cycles. Pulses of 1 and 2 cycles cannot
  be made through the register and are not tested. The bench checks that
  the bit was set for exactly the cycles asked for.
* ``adc_valid`` held low for 1, 2 or 3 cycles, with the ADC words still
  carrying the signal, so only the erasure rules can tell a missed glitch.

Before each pulse the test waits until every lane, the spare included, is
CDR-locked, marker-locked, aligned and not failed, clears every lane's
counters and ``IRQ_STATUS``, and then waits a random 0 to MARKER_PERIOD - 1
beats, so the pulses land at random beat phases against the markers and
the group's reads. For each shot the bench requires:

* The strict scoreboard holds throughout, on every lane.
* Every output beat of the hit lane that holds a symbol of the first ADC
  word of the pulse, or of any later word, leaves erased. For a glitch that
  word is the first with ``adc_valid`` low, and for a soft reset it is the
  word of the first cycle in which the bit reads set. A good state that is
  low 59 beats after a word erases every beat with a symbol of it, and both
  events lower it well within that.
* Once erased, the lane stays erased until its first clean beat, and at
  that beat ``lm_status`` must show that its marker lock fell and rose again
  since the pulse and that it is aligned and CDR-locked. From then on it is
  never erased again in the shot.
* ``LANE_STATUS`` of each hit lane, read so that it completes 50 to 55
  cycles after the first hit word, shows no CDR lock, marker lock,
  alignment or good state, and shows the lane failed after a glitch and
  not failed after a soft reset. This checks the 59-beat bound itself. The
  erasure check above would also pass a good state that falls later, as
  long as the lane's deskew delay still covers it.
* That first clean beat comes within 3,000 beats (the seeded lock target)
  plus two marker periods plus the path of 41 + Dp + 2 + 8 beats after a
  soft reset. A glitch also fails the lane, and a failed lane writes no
  good marker, so it joins one marker later and has three marker periods.
  An idle spare is back when ``lm_status`` shows it locked, aligned and
  not failed again, within the same bound.
* The hit lane loses its marker lock and its CDR lock, and takes the CDR
  lock again within 3,000 beats. A glitch shows it failed on ``lm_status``,
  a soft reset never does.
* After a soft reset, ``LANE_CTRL`` of the lane is read back in the first
  cycle after the clearing write (0x3E, with the one wait state that the
  bench checks for every transfer).
* A soft reset of 9 cycles or more also reads ``LANE_STATUS`` during the
  pulse, completing at least 5 cycles after the bit was set, and finds CDR
  lock, marker lock, aligned, good, failed and both alarms clear.
* No other logical lane is erased, and no other physical lane loses its
  CDR lock, marker lock or alignment or is shown failed on ``lm_status``.
* When the master was hit, ``MASTER_STATUS`` about 250 beats after the
  pulse names another lane, and F stays valid in every shot.
* 600 beats after the hit lanes are back, every lane reads ``LANE_STATUS``
  with signal detect, CDR lock, marker lock, aligned and good set, its own
  marker ID (15 on the spare), and failed, both alarms and the acquisition
  timeout clear.
* Counters since the shot: a glitch counts exactly one alignment error on
  each hit lane, because the deskew still holds the lane aligned at the
  group's next read, and a soft reset at most one (only when it meets a
  read). The other lanes count no alignment error and no lock loss, and
  no more erased beats than the group's marker beats in the shot.
  ``CNT_ERASED`` of a hit payload lane is within 16 beats of the erased
  beats seen at the output. The interface specification does not say
  whether the counter takes the group's marker beats, so those are allowed
  on top.
* ``IRQ_STATUS``: lane failed after a glitch of a mapped lane and never
  after a soft reset, alignment drop after every glitch, no group down, and
  master change exactly when the master was hit.

=============================== ======= ========================================================
Test                            Suite   Pulses, in order
=============================== ======= ========================================================
top_pulse_soft_reset            ci      2 + 1 build. Soft resets of 3 cycles on a payload lane
                                        that is not the master, 3 on the spare, 10, 4 and 3 on
                                        the payload lane, 10 on the spare and 5 on the payload
                                        lane
top_pulse_soft_reset_master     ci      2 + 1 build. Soft resets of 3, 3, 10, 4, 3, 10 and 5
                                        cycles on whichever lane is the master at the time, so
                                        the role moves at every shot
top_pulse_soft_reset_l4         long    Four-lane build. The first three shots of
                                        ``top_pulse_soft_reset``
top_pulse_glitch                ci      2 + 1 build. ``adc_valid`` low for 1 cycle on a payload
                                        lane, the master and the spare, 2 and 3 cycles on the
                                        payload lane, 2 on the master and 3 on the spare
top_pulse_glitch_pair           ci      2 + 1 build. ``adc_valid`` low for 1, 2 and 3 cycles on
                                        a payload lane and the spare at once
top_pulse_glitch_pair_l4        ci      Four-lane build. ``adc_valid`` low for 1 cycle on two
                                        payload lanes that are not the master, and 2 cycles on
                                        one of them and the spare
top_pulse_marker                ci      2 + 1 build. ``adc_valid`` low for 1 cycle and a soft
                                        reset of 3 cycles, each with its first hit word on the
                                        word before, the word of and the word after the first
                                        symbol of one of the payload lane's markers
top_pulse_repeat                ci      2 + 1 build. Pulses that come again while the lane is
                                        still down: a soft reset of 3 cycles repeated 100 and
                                        1,500 beats after the first, and ``adc_valid`` low for 1
                                        cycle repeated 300 and 1,500 beats after the first. The
                                        bounds then run from the second pulse
top_pulse_random_l4             long    Four-lane build, 40 pulses drawn from the seed: a soft
                                        reset of 3 to 12 cycles or a glitch of 1 to 3 cycles, on
                                        any physical lane, and a glitch on a second lane in half
                                        the glitches
=============================== ======= ========================================================

All eight ci tests pass on the design as it stands (RTL of ef44f1e, whose
lanes register their soft reset and signal detect), each run alone through
``dv/run_tests.sh ci NAME`` in the simulator without coverage, which ``make
test`` also uses for the four-lane build. They took 38 to 144 s of CPU time
each (62, 55, 144, 88, 41, 119, 69 and 38 s in the order of the table, on
the shared machine). They also pass on the RTL of eab9d29, before the lanes
registered those two inputs. Of the 2 + 1 tests only
``top_pulse_glitch_pair`` was run in Verilator's covered build (on eab9d29,
where it passed). The figures below come from the runs on ef44f1e.

==================================== =============== =============== ================
Figure                               Soft reset      Glitch          Bound
==================================== =============== =============== ================
Payload lane back (first clean beat) 4,444 to 8,324  8,326 to 12,421 11,331 after a
                                                                     reset, 15,427
                                                                     after a glitch
Idle spare back                      4,873 to 7,490  4,469 to 8,269  the same
CDR lock back                        551 to 639      444 to 450      3,000
First erased beat, ahead of the      131 to 132      130 to 131      none
first beat that must be erased
==================================== =============== =============== ================

Returns and lock times are in beats after the end of the pulse, and the
last row in beats of the partner. Every lane had a deskew delay of 88 beats
in these runs, which sets the bounds.

``top_pulse_random_l4`` (``dv/run_tests.sh long top_pulse_random_l4``)
passed on ef44f1e: 40 shots (20 soft resets, 10 glitches on one lane and 10
on two), 7 of which moved the master, in 439,173 beats and 1,295 s of CPU
time, with the longest return 12,225 beats after its pulse. It also passed
on eab9d29 (426,885 beats, longest return 12,378 beats), there with the
bench as it was before the read-back of ``LANE_CTRL`` after a soft reset.

The erasure starts about 130 beats ahead of the first beat that must be
erased, because the lane's current good state also erases what it has
buffered (rule 5 of "Bonded output"). A glitch of one cycle costs the lane
up to about three marker periods of erased beats and a health failure. A
soft reset counts no lock loss in ``CNT_LOCK_LOSS``, and a glitch counts
one.

Quality hold, the quality limit and threshold writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check the rules of "Bonded output" for a lane whose fast
quality check fires while its CDR lock is kept, the ``QUALITY_LIMIT`` that
fails a lane held too long, the     rule that no register write fires a check
by itself, and the timing of signal detect on ``lm_status``. Each runs on
the 2 + 1 build at 26 dB with the strict scoreboard unless the table says
otherwise.

``top_quality_limit`` cannot see the lane's hold count, so it keeps two
bounds of it from ``LANE_STATUS``, read back to back (one read every three
cycles) from the moment the lane's SNR drops. A read with CDR lock, marker
lock and the quality alarm set counts as held. The upper bound adds every
interval between reads that touches a held read and is cleared only after
the good bit has been seen set for two marker periods, which surely holds
a whole period from one marker to the next. The lower bound adds only the
intervals between two held reads and is cleared whenever the good bit has
been set for nearly one marker period. The lane must fail with
``FAILED`` and ``QUALITY_TIMEOUT`` set together once the lower bound is past
``QUALITY_LIMIT``, and it must not fail before the upper bound has reached
it. Both allow 8 beats for each hold seen and each marker period passed,
for the reads and the status register.

=================================== ======= ========================================================
Test                                Suite   What it does and checks
=================================== ======= ========================================================
top_quality_limit,                  ci      With ``REPAIR_EN`` set, a mapped lane that is not the
top_quality_limit_17db,                     master drops to 16 dB with the default
top_quality_limit_master,                   ``QUALITY_LIMIT`` (12,288), or to 17.5 dB with
top_quality_limit_spare                     ``QUALITY_LIMIT`` at 1,024 (``_17db``), while the other
                                            lanes stay at 26 dB. In ``_master`` the lane is the
                                            master (moved first onto logical lane 0 if the spare
                                            holds the role), and in ``_spare`` it is the idle
                                            spare, both at 16 dB. The lane must be seen in quality
                                            hold, keep its CDR and marker lock on ``lm_status``
                                            until it fails, must not be the master 200 beats into
                                            its first hold, and must fail by the bounds above, with
                                            interrupt 6. The failed spare must raise no request.
                                            For a mapped lane the request (l, p, spare) must go out
                                            within 2,000 beats, the logical lane must move onto the
                                            spare and leave clean within 10,000 beats of the
                                            failure, with interrupt 2 and no repair outstanding,
                                            and after the partner leaves the noisy lane every lane
                                            must stay clean for 2,000 beats with one request in
                                            all. No other logical lane may be erased. With its
                                            noise back at 26 dB the failed lane must have
                                            recovered within six marker periods, and
                                            ``QUALITY_TIMEOUT`` must never read set without
                                            ``FAILED``. The noisy lane fails a word with half its
                                            symbols wrong or more (a shifted or foreign word has
                                            about three quarters wrong), because the channel
                                            alone leaves some wrong symbols at these SNRs, and the
                                            other lanes are strict
top_quality_count,                  ci      With repair off and ``QUALITY_LIMIT`` at 2,048, a
top_quality_count_off                       payload lane that is not the master drops to 16 dB,
                                            must be failed by the limit with ``QUALITY_TIMEOUT``,
                                            and must read recovered within six marker periods of
                                            its noise going back to 26 dB. It is then degraded
                                            again at once. Its count survives the failure and the
                                            recovery, so unless it has read good for a whole
                                            marker period by then, ``lm_status`` must show it
                                            failed within 8 cycles of the first read that shows
                                            the new hold. In ``_off`` ``QUALITY_LIMIT`` is zero and
                                            the lane at 16 dB must never fail or lose its marker
                                            lock while it is held for more than twice the default
                                            limit, and must leave clean once its noise is back
top_glitch_repair,                  ci,     With ``REPAIR_EN`` set, ``adc_valid`` low for one cycle
top_glitch_repair_l4                long    at a random beat phase on a payload lane that is not
                                    (l4)    the master, then on the master (or logical lane 0 when
                                            the spare is the master), then on the first shot's
                                            logical lane on its new lane. For each: the lane shows
                                            failed on ``lm_status`` and stays so until the map has
                                            moved, exactly one request (l, p, spare), the logical
                                            lane erased in every beat from 59 beats after the
                                            glitch until the map read shows it on the spare (11
                                            beats allowed for the read and the output), clean from
                                            the spare within 10,000 beats of the glitch, interrupts
                                            2 and 6, no repair outstanding, no other logical lane
                                            erased and no other lane's lock lost. After each
                                            repair the partner sends the idle stream on the failed
                                            lane, which must lock on ID 15 and recover as the next
                                            spare
top_threshold_writes_mse,           ci      Writes under traffic, each 200 to 1,500 beats after the
top_threshold_writes_burst,                 last, four rounds of: ``HEALTH_MSE`` between 0x400,
top_threshold_writes_window,                0x800 and 0xFFFF (``_mse``), ``BURST_THRESH`` between
top_threshold_writes_window_tight,          0, 4, 8 and 15 and the bad-marker threshold between 0,
top_threshold_writes_closed,                1, 4 and 15 (``_burst``), the MSE window between 6, 8
top_threshold_writes_energy,                and 10 (``_window``), the MSE window between 4, 6, 8,
top_threshold_writes_excursion,             10 and 12 with ``HEALTH_MSE`` at 0x20, about four
top_threshold_writes_acq,                   times the lanes' MSE at 26 dB (``_window_tight``),
top_threshold_writes_quality                ``CLOSED_THRESH`` from 0 to 20 and 255 and back and
                                            from 20 to 40 and 255 (``_closed``), ``ENERGY_LIMIT``
                                            between 0, 48, 96 and 255 (``_energy``),
                                            ``EXCURSION_LIMIT`` between 0, 192 and 255 on the
                                            2 + 1 build, whose reset value is 0 (``_excursion``),
                                            ``ACQ_TIMEOUT`` between 0, 1, 0xFFFF and 30,000
                                            (``_acq``) and ``QUALITY_LIMIT`` between 0, 1, 0xFFFF
                                            and 12,288 (``_quality``), as whole words and by byte
                                            strobes. Every value leaves a healthy lane alone. No
                                            logical lane may be erased, no lane may lose a lock or
                                            its alignment or fail on ``lm_status``, every lane's
                                            ``LANE_STATUS``, read before each write and over the 64
                                            beats after it, must show the lane up and good with no
                                            failure, alarm or timeout, and ``IRQ_STATUS`` must end
                                            without lane failed, alignment drop, lock loss or group
                                            down
top_quarter_step_aimed              ci      Quarter-UI steps of a payload lane that is not the
                                            master, alternately +0.25 and -0.25 UI, each with its
                                            first stepped ADC word at -2, 0, 2, 8, 20, 44, -1, 1,
                                            4, 30, 40 and 64 words from the word that carries the
                                            first symbol of one of the lane's markers, and each
                                            shot three marker periods long. The offsets span the
                                            41 beats from an ADC word to its beat in the deskew
                                            buffer, so a hold that ended at the marker before the
                                            step would let stepped beats through. Each shot: marker
                                            lock kept on ``lm_status``, the erased payload span at
                                            most MARKER_PERIOD + 384 beats, ``LANE_STATUS`` locked,
                                            aligned and good without an alarm 1,000 beats before
                                            the shot ends, a clean lane at the end, the strict
                                            scoreboard throughout, and no other lane erased
top_signal_detect                   ci      With repair off, ``adc_valid`` low for 1, 2, 3, 7, 1
                                            and 1 cycles on a payload lane, the master, the spare,
                                            the payload lane, the master and the spare, each once
                                            every lane is up again. ``lm_status`` signal detect of
                                            the lane is compared in every cycle from 4 before the
                                            fall to 6 after the rise: low from two cycles after the
                                            first cycle with ``adc_valid`` low up to two cycles
                                            after the last, as the interface chapter gives it
                                            ("Link-manager port"). The lane's marker lock on
                                            ``lm_status`` must be high up to two cycles after the
                                            fall and low from the third
=================================== ======= ========================================================

The writes of ``_window`` and ``_window_tight`` change the MSE window under
traffic, which the lane management chapter says should go with a lane soft
reset. The interface chapter still asks that no write fire a check, so the
tests hold the design to that.

On the RTL of ac9c5b7, before quality hold, the quarter-step tests, the
aimed steps, the quality-limit and hold-count tests, ``_closed``,
``_window_tight``, ``_quality`` and ``top_signal_detect`` failed. The
stepped lane lost its marker lock at every step and was erased over up to
8,318 payload beats, 0x068 answered with PSLVERR, a write of
``CLOSED_THRESH`` from zero took every lane down, a shorter MSE window
failed every lane, and signal detect on ``lm_status`` fell a cycle early.
``top_glitch_repair``, ``_l4`` and the other threshold writes passed there.
Every test of this section but ``top_signal_detect`` passes on the RTL of
the quality-hold work (8d6c575), and all of them pass on it merged with the
registered signal detect of ``lm_status`` (4d24435), each run through
``dv/run_tests.sh ci NAME`` or ``long NAME`` in the simulator without
coverage. The figures below come from the merged runs.

====================================== ====================================================
Test                                   Result on 8d6c575 with 4d24435
====================================== ====================================================
top_phase_step_quarter                 Erased payload spans of 2,565 and 2,049 beats, no
                                       marker lock drop
top_phase_step_quarter_low_snr         561 and 4,138, no marker lock drop
top_phase_step_quarter_l4              2,566 and 2,050
top_phase_step_quarter_low_snr_l4      561 and 4,140
top_phase_step_quarter_shipped         2,566 and 2,049
top_phase_step_quarter_low_snr_shipped 561 and 4,139
top_quarter_step_aimed                 4,156 to 4,223 over the twelve shots
top_quality_limit                      Failed 12,364 beats after the drop with 12,285 to
                                       12,294 beats of hold counted, logical lane clean from
                                       the spare 7,104 beats after the failure
top_quality_limit_17db                 Failed after 1,020 to 1,023 beats of one hold, clean
                                       from the spare 6,120 beats after the failure
top_quality_limit_master               The master left for lane 0 within 204 beats of the
                                       hold, failed after 12,285 to 12,294 beats held, clean
                                       from the spare 7,029 beats after the failure
top_quality_limit_spare                Failed after 12,282 to 12,291 beats held, no request
top_quality_count                      Failed again on ``lm_status`` one cycle before the
                                       first status read that showed the new hold
top_quality_count_off                  32,085 beats held in 32,769 with no failure
top_glitch_repair                      Logical lane clean from the spare 4,611, 7,557 and
                                       5,272 beats after the glitch
top_glitch_repair_l4                   4,462, 7,563 and 5,254 beats
====================================== ====================================================

The 17.5 dB lane of ``top_quality_limit_17db`` falls into the hold only now
and then, so it needs the lower ``QUALITY_LIMIT``. The lane management
chapter ("Health monitor") gives a run by hand of such a lane with the
default limit, in which it was never failed.

Measured figures
----------------

The long tests print their figure on one line. The table gives the
requirement's target and what each test printed in the runs described
under "Current state". The SER, jitter and lock-time tests are written for
the shipped build. The rows marked p32_l2 come from the same test run by
hand on the two-lane build (``+test=NAME`` with the seed of the test file)
before the shipped build could be simulated. They describe that build only,
and are not the figures the requirements ask for. Note that ``top_ser`` builds its model
curve with the model receiver's 12 taps whatever the build. That matches
the shipped build, but on the 8-tap p32_l2 build it compares against a
receiver with more taps than the RTL, and its SER row there is not a
like-for-like penalty.

============================= ============== ============================= ======================================
Figure                        Target         Test (build)                  Result
============================= ============== ============================= ======================================
SER penalty against the model 0.3 dB         ``top_ser`` (shipped)         meets: model SER 1e-4 at 19.38 dB,
                                                                           RTL SER 4.4e-5 at 19.68 dB over
                                                                           2.56·10^7 symbols (target ≤ 1e-4)
                                             ``top_ser`` by hand           misses: model SER 1e-4 at 19.45 dB,
                                             (p32_l2, seed 21)             RTL SER 2.2e-4 at 19.75 dB over
                                                                           1.28·10^6 symbols (target ≤ 1e-4)
                                             ``top_ser`` (shipped,         not measured: the bring-up at
                                             d4eb7c5)                      0 ppm fails (case V16)
RMS phase error               0.02 UI        ``top_jitter`` (shipped)      meets: 0.0178 UI at +200 ppm over
                                                                           10^7 symbols per lane, no slip
                                             ``top_jitter`` by hand        misses: 0.0212 UI at +200 ppm over
                                             (p32_l2, seed 22)             10^7 symbols per lane, no slip,
                                                                           3 unflagged wrong beats (case V8)
                                             ``top_jitter_low_snr``        meets: 0.0186 UI at +200 ppm and
                                             and ``_minus`` (shipped,      19.45 dB, 0.0185 UI at -200 ppm
                                             d4eb7c5)                      and 19.45 dB, worst of every
                                                                           mapped lane over 10^7 symbols per
                                                                           lane, no slip
                                             ``top_jitter_25`` (shipped,   meets: 0.0162 UI at +200 ppm and
                                             d4eb7c5)                      25 dB, no slip, no wrong symbol;
                                                                           -200 ppm not finished
Cold lock at +200 ppm         30,000 beats   ``top_lock_time`` (shipped)   2,354 beats
                                             ``top_lock_time`` by hand     537 beats
                                             (p32_l2, seed 23)
Seeded lock                   3,000 beats    ``top_lock_time`` (shipped)   587 beats
                                             ``top_lock_time`` by hand     567 beats
                                             (p32_l2, seed 23)
Repair, worst of 200 events   10,000 beats   ``top_repair_200``,           8,829 beats at 0 ppm, 9,003 at
                                             ``_minus`` and ``_plus``      -200 ppm and 8,961 at +200 ppm,
                                             (p32_l2)                      from the spare's lock or the
                                                                           failure, no wrong symbol
Repair, one event             10,000 beats   ``top_repair`` (p32_l2)       7,365 beats
Repair onto a spare dark for  10,000 beats   ``top_dark_spare``,           8,243 beats at +200 ppm and at
330,000 beats                                ``top_dark_spare_minus``      -200 ppm
                                             (p32_l2)
Lane count commit at the      4 cycles       ``top_lane_count``            2 cycles
output                                       (p32_l2)
============================= ============== ============================= ======================================

``top_repair_200`` and its variants count each repair from the beat in
which the spare's CDR lock rises on ``lm_status``, or from the failure
when the spare was locked before it, to the beat in which every active
lane has delivered 200 clean beats. Every other repair time is counted
from the beat in which the channel drops the failed lane's signal to the
beat in which every logical lane has delivered 200 clean beats again, so
it includes the failure detection, the request,
the link manager's 40-beat answer and the spare's new marker lock. The
requirement counts from the spare's CDR lock. In these tests the spare is
CDR-locked before the failure, so the printed time is an upper bound of
the required figure.

The model's own figures, from ``top_model``: the union bound gives SER 1e-4
at 17.65 dB, and the model's Viterbi reaches SER 8.1e-5 there, 0.10 dB
better than the bound.

Cover points
------------

The test plan's cover points are the ones in the table below, and the bench
counts each of them under the name given there. ``dv/coverage_report.sh``
holds the same list. The bench prints every point at the end of each run,
with a count of zero where it was not hit, so a run's log shows what it
reached. A test whose file lists points in ``COVERS`` fails in its covered
run when one of them is not hit there. The other points are counted and
reported, and a missed one fails no test.

The report of ``make coverage`` lists every point of the plan with its count
summed over the ci suite and the tests that hit it. A point that no ci test
hits is shown as not hit. The report fails when a point of the plan is
counted by no test that ran, or when the bench counts a point that the plan
does not list, so the two lists cannot drift apart.

========================================== =======================================
Cover point                                Counted when
========================================== =======================================
``group marker beat``                      The output's TVALID is low in the
                                           group's marker beat
``marker read, lane p aligned``,           In the group's marker beat at the
``marker read, lane p not aligned``        output, by lane p's aligned bit on
                                           ``lm_status``. The plan has one pair
                                           for each of the physical lanes 0 to 8,
                                           and a build counts its own lanes.
``erased beat``                            Every erased output lane beat
``pi step of +4 codes``,                   A lane's ``pi_code`` moves by exactly
``pi step of -4 codes``                    +4 or -4 codes while the lane tracks
                                           its signal: signal detect is high,
                                           ``SOFT_RESET`` is clear, ``CDR_EN`` is
                                           set, CDR lock is high on ``lm_status``
                                           and the channel model has not cut the
                                           lane to noise
``remap request``                          A request is taken on ``lm_req``
``remap response accepted``,               A response is taken that answers the
``remap response refused``                 request with accept or refusal
``remap response stale``                   A response is taken that answers no
                                           outstanding request
``remap request timed out``                A read of ``IRQ_STATUS`` shows bit 4
                                           newly set while the last request taken
                                           has had no answer
``commit result 0`` to                     The first read of ``LANES_ACTIVE``
``commit result 5``                        with the pending bit clear after a
                                           ``COMMIT`` write gives that result
``master handoff``                         The master flag on ``lm_status`` moves
                                           from one lane to another
``bank swap at a marker word``             A commit that the bench aimed is found
                                           done, with the new bank active, in the
                                           first ``BANK_CTRL`` read after it, and
                                           its first word on the new bank is
                                           within one word of the marker's first
                                           ADC word
``bank swap on a marker beat``             The same, with that first word exactly
                                           the marker's first ADC word
``lane at deskew delay DMIN``,             A read of a lane's ``DESKEW`` gives
``lane at deskew delay DESKEW_DEPTH - 1``  DMIN or DESKEW_DEPTH - 1 while the lane
                                           is aligned on ``lm_status``
``threshold tie``                          In the timing-branch testbench, a
                                           decision of the deciding model's best
                                           pass has a value exactly on a threshold
``pass tie``                               Two passes of the deciding model have
                                           the same summed error and different
                                           decisions
``saturated shifted level``                The best pass of the early or late
                                           model decides with a shifted level that
                                           saturated
``choice tie``                             The early and late averages are equal
                                           and both below their limits, so the
                                           early model is chosen
``early beaten on average``                The early model's beat and average are
                                           below zero but the late average is
                                           lower
``late by bias``                           The late model is chosen only because
                                           of its bias (its average or its beat is
                                           not below zero)
========================================== =======================================

The phase-step points leave out a lane that does not track, because such a
lane follows the common phase. They also leave out a lane before its CDR
lock, and a lane whose signal the channel model has cut while its signal
detect is still high, because such a loop reaches the step limit while it
searches or chases noise. Counted without the lock and the model's loss of
signal, the top-level ci tests give 82 steps of +4 and 255 of -4 codes
(``top_dead_lane_no_lock``, ``top_repair`` and ``top_repair_stale``), and
counted as in the table only ``top_phase_clamp`` hits them, with 552
steps of +4 and 565 of -4 codes (seed 61, section "Current state"). The
deskew points need the lane to be aligned, because only then is the delay
in ``DESKEW`` the one at which the group reads the lane.

The window-edge points are hit by ``top_window_edges`` and
``top_window_edges_depth``, and the commit results 1, 2 and 5 by
``top_commit_reject``, 3 by ``top_repair_reserved_commit`` and 4 by
``top_duplicate_id``. The counts of every point are given
under "Coverage" below.

The bank swap points follow the count of the interface specification
("The word on which a swap takes effect"). With ``SW_OWN`` set for at least
G edges and the lane's last swap at least G edges back, the first word on
the new bank is the ADC word on ``adc_data`` in the cycle in which the
``COMMIT`` write completes. The bench finds the marker's first ADC word from
the channel model, as the word one of whose samples lies nearest the
marker's first symbol, at the lane's phase code of the moment. For example,
in ``top_marker_on_swap`` the first symbol of marker beat 16,484 is sample 1
of ADC word 16,484, and the swap aimed at that word is written from cycle
16,482 so that ``pready`` is high in cycle 16,484. The bench counts the two
points only for the commits that it aims under those two conditions, which
are those of ``top_marker_on_swap``. The software bank loads of bring-up
and of the randomized events are not aimed, and they count neither point.

No port shows the word, so the bench's points rest on the count as
specified. The lane has a cover property for each of the three words
(``c_swap_word_before_marker``, ``c_swap_on_marker_word`` and
``c_swap_word_after_marker``), hit when the first word on the new bank is
the word before the marker's first word, that word or the word after it.
``top_marker_on_swap`` and ``_late`` list all three in their ``COVERS``
lines, so the covered run of each fails unless every one is hit. Neither
test makes another swap near a marker on any lane, so each property can
only be hit by its own aim, and an aim that landed one word off in either
direction would leave the property at one end unhit. We checked that once
with a copy of the bench whose aims were one word late. Its covered run hit
``c_swap_on_marker_word`` and ``c_swap_word_after_marker`` once each and
``c_swap_word_before_marker`` not at all. The copy is not kept.

A bank that differs from the old one only in α leaves the output stream
and the erasure mask unchanged, so the swaps themselves put out no wrong
word. That no beat mixes two banks is left to the lane's assertion.

Coverage
--------

The ci suite runs once, and that run gives both the verdicts and the
coverage. ``make test`` builds every ci test with Verilator's
``--coverage-line``, which also records the arms of ``if``, ``case`` and
``?:`` as branches, and ``--coverage-user``, which counts every ``cover
property`` of the RTL. Tests that differ only in their arguments share one
build. A C++ harness writes its own data before it returns (under ``#if
VM_COVERAGE``), a SystemVerilog testbench writes it at ``$finish``, and the
runner fails a test that leaves no data. The ci tests of the shipped, the
four-lane and the eight-lane tops run in the team's simulator without
coverage (the runner's ``UNCOVERED_TOPS``), because Verilator's covered
builds of these tops cost far more than the simulator's (see "Cost of each
step" below). They share one build per top, as the covered tests do.
``make coverage-report`` then runs
``dv/coverage_report.sh``, which merges the data of the tests that passed or
failed as known issues, counts each RTL line and branch arm once over every
instance and parameter set, and writes ``build/coverage/summary.txt``.
``make coverage`` is ``make test`` followed by the report. The target is 90%
of the lines and 90% of the branches. The report fails below it, and also
when a test fails, when an RTL file has no data, when a cover property of
the RTL has no label or is counted by no test, or when no test printed a
cover point.

A test file can name cover points that its own run must hit, in a line
such as::

    COVERS="remap response stale" "remap request timed out"

A name is either the label of a ``cover property`` in the RTL, counted over
every instance, or a point of the bench, which prints ``cover NAME: COUNT``
for every point it knows at the end of a test. A bench point whose name has
spaces goes in double quotes. In the covered run the runner fails the test
when a point is not hit, and also when it is not found in the run's data at
all, which a known issue does not excuse. A test that the covered run takes
without coverage has the bench's report and no coverage data. Its bench
points are checked from the report in the same way, and a cover property of
the RTL in its ``COVERS`` line is not found, so the test fails.
``top_marker_reads_l8`` lists bench points only. The report also counts the
plan points that these tests print.

Because every line and branch arm is counted once over every instance, a
line that any lane of any build reaches is covered, and a lane of the 2 + 1
build covers the lane's code as well as a lane of the eight-lane build
does. What the four-lane and eight-lane tops alone can reach is the code
whose path depends on the lane count or on P, such as the lane-manager,
crossbar and deskew decisions for lanes 3 to 8 and the 16-tap equalizer at
P = 64 inside a lane. The unit testbenches of the lane manager and of the
bonding path (``tb_lane_mgr`` and ``tb_bond``, eight lanes) and of the
equalizer (``tb_ffe``, 16 taps at P = 64) run at those sizes. Whether they
reach every such line that the two tops reached has not been checked, and
the figures below come from a run that still had the two tops covered.

The figure leaves out the following, each for the reason given:

============================== ===============================================
Left out                       Reason
============================== ===============================================
Assertion blocks               The concurrent assertions and their helper
                               logic under ``ifndef SYNTHESIS``, which
                               synthesis never sees. They run
                               in every covered test, and a failing one fails
                               the test.
``rtl/macro/*.sv``             Simulation models of the SRAM macros, which
                               synthesis replaces with the macros.
Testbenches and build          Not RTL (``dv/``).
wrappers
Verilator's ``block`` records  They count entries into a statement block, not
                               the arms of a decision, so they are neither
                               lines nor branches.
============================== ===============================================

The report finds the ``ifndef SYNTHESIS`` blocks in the sources at each
run, so a block added on another branch is left out without a change here.
Branch arms are taken from the merged coverage points (``if``, ``elsif``,
``else``, ``case`` items and both arms of ``?:``), each counted once per
source position, because Verilator's info file lists a line's points as
branches only where the line has more than one instance.

The figures below come from the ``make coverage`` run of the ci suite in
the CI job on commit a9b31f4, the design as it stands (section "Current
state"). Every ci test passed in its covered build, except
``top_phase_jump_step`` and ``top_phase_step_quarter``, which fail as their
known issues (cases V4 and V18) and whose data is counted. The shipped-build
test ``top_all_lanes_skew_short`` is left out of the covered run. The run
took 2,189 s beside the other steps.

========= ====================== ========= =========================
Measure   Covered                Target    Make target
========= ====================== ========= =========================
Lines     97.3% (2,303 of 2,368) 90%       ``make coverage``
Branches  96.6% (771 of 798)     90%       ``make coverage``
========= ====================== ========= =========================

The units below full coverage are listed here. Every other RTL file has
all its lines and branch arms covered. The missed points of the earlier
run are named in the last column. The points that clock recovery and the
timing branch have missed since their restructuring have not been gone
through one by one.

====================== ============== ============= ================================
File                   Lines          Branches      Missed in the earlier run
====================== ============== ============= ================================
ajr_adapt.sv           154 / 173      57 / 63       The saturation arms of two
                                                    adders, the ``default`` arm of
                                                    the training state machine and
                                                    the ``default_bank`` function,
                                                    which no ci test reaches
ajr_slicer.sv          95 / 101       27 / 30       The error saturation function
ajr_cdr.sv             283 / 305      109 / 115     A return to the acquisition
                                                    search and the integrator's
                                                    upper clamp
ajr_health.sv          154 / 155      57 / 59       The ``default`` arm of the
                                                    state machine
ajr_lane_mgr_repair.sv 159 / 160      65 / 66       The ``default`` arm of the
                                                    state machine
ajr_csr.sv             356 / 372      84 / 93       Every line of the two
                                                    access-kind functions, which
                                                    the request decode calls for
                                                    each transfer, shows no count.
                                                    The register tests reach every
                                                    kind, and why no line inside
                                                    them is counted was not looked
                                                    into (one branch arm before the
                                                    decode moved into the setup
                                                    phase)
====================== ============== ============= ================================

A ``default`` arm is entered only from a state value that no named
transition produces. The saturation and clamp arms need inputs that no ci
test gives. None of these has a directed test yet, because the figures meet
the target without them.

``build/coverage/annotated`` holds the sources with the count of every
point, which shows each missed line.

The cover points below were counted with the bench as it now stands, in a
run of the 37 top-level ci tests of the small builds through
``dv/run_tests.sh ci``, one test at a time. These are the top-level tests
that ``make coverage`` ran before the skew-drift and quarter-step tests
were added. The ``make coverage`` run of the CI job on commit a9b31f4,
with those tests, counted 110 group marker beats in 27 tests, 193,976
erased beats in 23, 9 master handoffs in 7, and 78 and 32, 91 and 19, and
83 and 26 marker reads of lanes 0, 1 and 2 aligned and not aligned. It gave
the other points as below and showed the same points not hit. Seven of these tests
(``top_repair_refused``, ``top_repair_reserved_commit``,
``top_repair_stale``, ``top_repair_timeout``, ``top_window_edges``,
``top_window_edges_depth`` and ``top_traffic_l8``) were also run in their
covered builds, which printed the same counts, and ``make coverage-report``
on those seven gave the report described above. The long tests in the last
column were run the same way through ``dv/run_tests.sh long``.

====================================== ========== ===================================
Point                                  ci count   Tests that hit it
====================================== ========== ===================================
group marker beat                      60         23 ci tests
erased beat                            153,407    19 ci tests
pi step of +4 codes, -4 codes          0 and 0    None then (see below)
remap request                          16         10 ci tests
remap response accepted                8          7 ci tests
remap response refused                 5          ``top_repair_refused``,
                                                  ``top_repair_holdoff``
remap response stale                   1          ``top_repair_stale``
remap request timed out                1          ``top_repair_timeout``
commit result 0                        1          ``top_lane_count``
commit result 1 and 2                  1 and 1    ``top_commit_reject``
commit result 3                        1          ``top_repair_reserved_commit``
commit result 4                        1          ``top_duplicate_id``
commit result 5                        6          5 ci tests
master handoff                         8          7 ci tests
bank swap at a marker word             0          None
bank swap on a marker beat             1          ``top_marker_on_swap``
lane at deskew delay DMIN              1          ``top_window_edges``
lane at deskew delay DESKEW_DEPTH - 1  1          ``top_window_edges_depth``
marker read, lane 0 aligned, not       32 and 28  17 and 12 ci tests
marker read, lane 1 aligned, not       48 and 12  18 and 8 ci tests
marker read, lane 2 aligned, not       33 and 26  16 and 11 ci tests
marker read, lanes 3 and 4 aligned,    0          Long tests only: ``top_skew_64_late_l4``,
not                                               ``top_planned_switch_l4``,
                                                  ``top_phase_jump_l4`` and
                                                  ``top_repair_l8`` (each point by
                                                  two to four of them)
marker read, lanes 5 to 7 aligned,     0          Long test only: ``top_repair_l8``
not, and lane 8 not aligned
marker read, lane 8 aligned            0          None
====================================== ========== ===================================

The ci tests of the 4-lane and 8-lane builds counted above
(``top_traffic_l4``, ``top_traffic_l8`` and the register tests) end before
their group's first marker read, so in that run only lanes 0 to 2 were read.
``top_marker_reads_l8`` now takes the eight-lane build through two group
marker reads, and it hits the aligned and the not-aligned point of every
lane from 3 to 8 once each. The idle spare (marker ID 0xF) reads aligned
at the first of them, as the spare of the two-lane build does in
``top_marker_on_swap``. The new test replaces ``top_traffic_l8``
in the ci suite, which now runs in the long suite, because it checks the
same lanes over a longer run. The run of the new test is given under
"Current state".

The counts in the table above predate ``top_phase_clamp``, the one ci test
that moves a locked lane's code by 4 codes in one beat. The quarter-UI
steps of ``top_phase_step_quarter`` are followed at 2 to 3 codes a beat,
``top_phase_jump`` and ``top_phase_jump_l4`` move the sampling phase by a
whole symbol (1 UI), which leaves the phase detector nothing to follow, and
the frequency step of ``top_master_fail_step`` does not bring a locked loop
to its limit. A locked loop reaches the clamp only when the partner's
frequency asks for more than 4 codes a beat, which ``top_phase_clamp``
sweeps to. In its run every lane lost CDR lock at about ±2,100 ppm on the
way up, some 70 beats after the rate passed 4 codes a beat, so the steps
counted are those taken at the clamp before the lock dropped.

On a shared machine ``make coverage`` can be slowed down with
``JOBS=4 BUILD_JOBS=1``. The covered builds go through ccache where it is
installed (CI installs it), which makes a rerun rebuild only what changed.

A self-running unit testbench runs in the team's simulator in an uncovered
run and in Verilator in a covered one, so its own code must mean the same in
both. Verilator 5.052 runs two constructs differently from the simulator,
and the timing branch's testbench used both:

* An unpacked array assigned from a queue's ``pop_front()`` is copied one
  element at a time, and the queue is popped once for every element.
  Verilator warns of it as ``SIDEEFFECT`` in the build log. In the timing
  branch's testbench the fits of the model choice came from a queue of
  three-element arrays, so each choice mixed the fits of three beats and the
  queue ran empty early. The reference then chose other models than the
  design, and ``slicer_p32_t8``, ``slicer_p64_t16`` and ``slicer_p80_t8``
  failed in their covered builds. The testbench now reads the head of the
  queue before deleting it, and fails when the queue of fits and the queue
  of their beats differ in length.
* ``$display`` of ``$signed()`` on a field of a packed struct prints the
  struct's bits above the field too, when the field's sign bit is clear.
  Such a field then shows as a number far outside its width, although the
  comparisons see the right value. The testbench prints these fields
  through ``int'()``.

A ``SIDEEFFECT`` warning in a covered build's log should therefore be read
as a testbench fault, because the runner builds with ``-Wno-fatal`` and the
build goes on.

Continuous integration
----------------------

``.ci/run`` is the CI job. After installing its packages and checking that
every tool is on the path, it starts every step at once, except that ``make
test`` waits for the few seconds of ``make test-runner``. The tests take one
job per core, and the short steps run beside them and fill the cores while
the tests wait on their longest builds and runs.

======================== ============== ==================================
Step                     Jobs           Starts
======================== ============== ==================================
``make lint`` (``-j 2``) 2              At once, then ``make elab``
``make formal``          2              At once, five proofs
``make mutants``         1 per 4 cores  At once
``make test-runner``     2              At once
``make test``            1 per core     When ``make test-runner`` ends
``make coverage-report`` 1              When ``make test`` ends
======================== ============== ==================================

The ci suite runs once, in the covered builds described under "Coverage",
and that run gives the test verdict. Until this arrangement the job ran the
suite twice, once in the team's simulator for the verdict and once in
Verilator for coverage. The test verdict is the summary line of ``make
test``. The job fails when any step fails, and it prints each step's wall
time, CPU time and peak memory (``build/ci-STEP.time``). The runner also
writes the CPU time and memory of every test's build and run to
``resources.txt`` in its results folder, and ends with their sum and the
longest test.

``make mutants`` runs a mutant's tests one at a time, cheapest first, and
stops at the first test that fails a check. One failing test decides the
outcome, and a build failure or a time-out does not stop the run, so every
outcome is the same as with all tests run. The mutants run in the team's
simulator on their own copies of the design, and each test that killed a
mutant is then run on an unmutated copy, where it must pass.

The job passed in a fresh clone of commit 5bb4304 on 8 cores in 2,843 s,
with two shipped-build simulations and a synthesis on the machine for its
first 10 minutes. It used 17,800 s of CPU time, of which the tests took
15,652 s (the 60 covered builds 14,280 s and the runs 1,371 s), the mutants
1,501 s, the proofs 293 s and lint and elab 194 s. The four-lane top's
covered build (2,282 s of CPU time, 2,531 s of wall time on one compile
job) was the last to finish and set the job's length. 118 tests passed and
9 failed as their known issues. A first run of the same suite on the same
machine under a heavier load had the covered builds of the four- and
eight-lane tops time out at the old limit of 3,600 s, which is why a
covered build now has 7,200 s.

Lint of the shipped build
~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator's ``--lint-only`` runs the whole conversion of the flattened
design down to the emitted C++, which it then drops. Its ``--stats`` output
of the shipped top lists every stage through ``emit`` and 1.15 GB of C++,
and each lane instance is converted on its own. The shipped top took
367 s of CPU time and 7.9 GB. One lane as its own top takes 38 s and
0.9 GB, so the nine lanes are nearly all of it. In the lane the MLSE takes
about half (its ten trellis blocks hold 320 branch-metric units and 1,280
four-way minimums, each converted separately) and the slicer about a
quarter. We tried a branch-metric unit with narrow signals per metric in
place of the loop over packed arrays. It cut the MLSE's C++ by 28% and its
memory by 15% but not its CPU time, so the RTL stays as it was.

``make lint`` therefore runs Verilator three times:

* the lane as its own top at the shipped configuration,
* the shipped top with the lane replaced by a shell of the lane's ports,
  which make cuts from ``rtl/ajr_lane.sv`` whenever that file changes,
* the 2 + 1 lane build (``ajr_top_p32_l2``) whole.

Every RTL line is linted at the shipped parameters this way. What
Verilator no longer sees at the shipped parameters is the flattened design
across the lane boundary, such as a combinational path that leaves a lane
and comes back to it (``UNOPTFLAT``). It sees that in the small build, and
slang and ``make elab`` check the shipped top whole. ``make lint`` takes
68 s of CPU time in all, with 0.9 GB at most.

Cost of each step
~~~~~~~~~~~~~~~~~

The job of commit e65a3b3, the last one that ran the ci suite twice, passed
in 1,995 s on the 8 cores with one shipped-build simulation beside it:

=================== ======== ========== ======
Step                Wall     CPU time   Peak
=================== ======== ========== ======
lint and elab       106 s    80 s       1.1 GB
``make formal``     343 s    285 s      0.1 GB
``make test``       511 s    2,059 s    1.6 GB
``make coverage``   1,992 s  8,084 s    2.8 GB
``make mutants``    250 s    764 s      1.0 GB
=================== ======== ========== ======

That is about 11,300 s of CPU time, or 94 minutes on two cores with both
busy, against the 75-minute limit for a two-core machine. The covered
builds took 7,557 s of it, and the plain run of the same tests 2,059 s. A
plain build through the team's simulator is cheap (32 s to 46 s of CPU time
for a top-level test in a run of commit 0bff786), but every test builds its
own, and a test of the shipped top ran for 517 s.

A covered top-level build is almost all C++ compile time. Verilator takes
40 s to convert the one-lane top, which gives 86 MB of C++. With ``-j N``
Verilator also joins its C++ files into N files, so with one compile job
a top became a single file, and that of the four-lane top took 3.4 GB.
Compiled file by file (``--output-groups 0``) the four-lane top peaked at
2.1 GB and took 1,904 s of CPU time, about the 1,876 s of the single file.
Built alone on three cores of the loaded machine, the one-lane top took
451 s file by file and 474 s in four files. The eight-lane top at P = 32
turns the lane class alone into 224 MB of C++ and took 1,547 s.

The lane's C++ grows with the number of lane instances, because Verilator
emits the lane's code once for every instance. We converted the three P = 32
tops with the covered build's options and no compile (``verilator --cc``
as the runner calls it, on commit d5a3afa):

=================== ===== ========= ============== ============== =========
Top                 Lanes All C++   Lane class     Functions per  Convert
                                    with its MLSE  lane instance  CPU time
=================== ===== ========= ============== ============== =========
``ajr_top_p32_l1``  2     84.2 MB   80.2 MB        38 to 42       43 s
``ajr_top_p32_l2``  3     118.7 MB  115.0 MB       36 to 42       68 s
``ajr_top_p32_l8``  9     282.2 MB  273.7 MB       46 to 62       212 s
=================== ===== ========= ============== ============== =========

(MB as Verilator counts them, 2^20 bytes.) The first lane costs about
80 MB and each further lane 28 to 35 MB. Verilator flattens the design and
optimizes each lane instance against its own port connections, so the
lane's code reads the signals of the top directly (in ``ajr_top_p32_l2``
the lane code names the top's ``adc_data`` 18,474 times, each instance its
own slice of it). Every instance then gets functions of its own, named for
its scope, which Verilator's merging of equal functions cannot join. The
two detector blocks of each lane are copied in the same way. Coverage is
not the cause: without ``--coverage-line`` and ``--coverage-user`` the
2 + 1 build gave 111.3 MB with the same copies.

We tried five ways to keep one copy, each on the 2 + 1 build. ``-fno-gate``
gave 115.5 MB, and ``-fno-gate -fno-dfg`` 135.5 MB, with each further lane
still holding about 16 MB of its own. ``-fno-inline`` gave 101.9 MB, with
the slicer now copied for each instance. Marking the lane's inputs public left
the copies as they were (119.8 MB). A hierarchical build with the lane as a
``hier_block`` converted the lane alone into 47.8 MB, but the top's
conversion did not put the block in place of its lanes and emitted them
in full again (119.8 MB), most likely because the lane's only parameter is
a packed structure. None of these is used.

The optimization level stays at ``-O1`` for the code that runs every cycle.
At ``-O0`` the one-lane top built in 176 s of CPU time instead of 346 s,
but its 5,000-beat traffic test ran for 54 s instead of 11 s, and
``ajr_top_p32_l2`` is shared by 31 tests. A unit build (``ffe_p64_t12``)
took 55 s instead of 66 s and ran for 1.0 s instead of 0.1 s.

The job of commit a880764 was run in a fresh clone with an empty ``HOME``,
held to two cores (``taskset -c 0,1``). One sample of the running
processes showed no other job on those two cores, and the other six carried
other users' builds and runs, at a load average between 7 and 48 on the
whole machine. The side steps ended first:

======================== ======== ========== =======
Step                     Wall     CPU time   Peak
======================== ======== ========== =======
lint and elab            339 s    124 s      1.1 GB
``make formal``          685 s    430 s      0.1 GB
``make mutants``         1,925 s  1,183 s    1.0 GB
======================== ======== ========== =======

The mutants gave 24 killed, 4 proved equivalent and the 2 listed
survivors, and every proof passed. The four top-level covered builds took
588 s, 720 s, 1,547 s and 1,904 s of CPU time (``ajr_top_p32_l1``,
``_p32_l2``, ``_p32_l8`` and ``_p64_l4``), 4,759 s together. After
60 minutes the job had 6 of its 58 builds done and no test run, so it
cannot end within the 75 minutes. Its end was not awaited for this
chapter. On these figures the whole job needs about 10,000 s of CPU time,
a tenth less than before. Dropping the plain run saved about 2,000 s, but
here the mutants and the proofs took 1,183 s and 430 s, against 764 s and
285 s on the 8 cores. The package step took 7 s in a run of commit
0bff786. The 8-core time of this arrangement has not been measured.

Top-level builds in the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Since commit c6191b0 the covered run takes the tests of the four-lane and
eight-lane tops through the team's simulator, as it does those of the
shipped top, because Verilator copies the lane for each instance (see
above) and the simulator builds the same harness in a fraction of the
time. The builds below were made by ``COVERAGE=1 JOBS=2 BUILD_JOBS=1
dv/run_tests.sh ci 'top_*'`` on commit c6191b0 (the covered run of every
top-level ci test, ``make test`` cut down to dv/top), at a load average of
about 30 on the 8 cores. Their CPU time and peak memory come from the
runner's ``.time`` files. The covered figures before the change are those
of the CI job on 5bb4304.

=================== ======================== =========================
Build               Covered in Verilator     In the simulator
=================== ======================== =========================
``ajr_top_p64_l4``  2,282 s                  50 s, 1.1 GB
``ajr_top_p32_l8``  1,693 s                  36 s, 0.7 GB
``ajr_top``         not built                96 s, 2.6 GB
=================== ======================== =========================

The shipped top was built in the simulator before as well, by its one
test, and is now made in the first pass with the other builds. In the
same run the covered builds of ``ajr_top_p32_l1`` and ``_p32_l2``, which
did not change, took 488 s and 644 s of CPU time (0.6 GB and 0.9 GB), both
through an empty ccache.

That run passed: 43 of the 46 tests passed and the other three failed as
their known issues (``top_phase_jump_step``, ``top_phase_step_quarter`` and
``_low_snr``). It took 1,971 s of CPU time, of which builds 1,218 s and runs
753 s. The five tests of the two tops ran for 134 s of CPU time in the
simulator (``top_marker_reads_l8`` 70 s, ``top_traffic_l4`` 46 s and the
three register tests 18 s). Only ``top_marker_reads_l8`` has a covered run
to compare with, 46 s (see "Current state"), so the runs cost a few tens of
seconds more. ``top_marker_reads_l8`` passed with its twelve points hit in
the bench's report. The runner was also tried on a copy of that test whose
``COVERS`` line named a bench point, an RTL cover property and an unknown
name, and on one that named a bench point the run does not hit. Both
copies failed, the first with the property and the unknown name not found
and the second with the point not hit.

``dv/coverage_report.sh``, which ``make coverage-report`` runs, on the
data of that run, the top-level tests alone, gave 95.9% of the lines (2,381 of 2,482) and 94.3% of the branches
(773 of 820), with every plan point and the three cover properties of the
RTL hit. The report on the whole ci suite after this change has not been
made yet, so any drop against the figures under "Coverage" is not known.
The same report without the five tests of the one-lane top lost three
lines and two branch arms of clock recovery, so that build stays covered.

On the CI job's figures the change takes the job from 17,800 s to about
14,000 s of CPU time. That is still more than a two-core machine can give
in 75 minutes, and the covered unit builds (about 9,000 s) are the bulk of
what is left.

We also measured the compiler's share once more, on files of the covered
``ajr_top_p32_l2`` build compiled one by one without the precompiled
header. Four files of code that runs every cycle took 30.3 s of CPU time
at ``-O1``, 22.8 s at ``-Og`` and 14.9 s at ``-O0``, and with those and
two files of once-only code at ``-O0``, GCC 12 took 40.8 s where clang 14
took 34.2 s. A whole covered build of ``ajr_top_p32_l1`` with ``-Og`` for
that code took 364 s of CPU time against the 488 s above, but its
5,000-beat ``top_one_lane`` run took 8.1 s instead of 4.4 s and
``top_model`` 1.2 s instead of 0.6 s, with the same coverage data. Scaled
to the whole suite, a quarter off the covered builds (about 10,300 s after
the change above) against runs 85% longer (1,371 s in the CI job) would
save some 1,400 s, but that rests on one build and two runs. Longer runs
also come closer to their time-outs, so the level stays at ``-O1`` until a
whole covered run at ``-Og`` has been made. Clang is not installed by
``.ci/run``.

Most of the remaining CPU time is in the covered unit builds at P = 160,
which are unchanged here. There the lane is a single instance, and only
the detector's blocks are copied: in ``tb_lane_dut`` at P = 160 (211 MB of
C++ in all) eight of the ten blocks carry 1.8 MB of functions of their own
each, 14 MB together.

Unit builds and the side steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests that differ only in their arguments share a covered build, so a
setting that only the testbench reads costs a build of its own when it is
a parameter. Three such pairs now pass the setting at run time or name the
same design, and one test moved to a smaller beat:

=========================== ==================================================
Test                        Change
=========================== ==================================================
``slicer_noise_p160_t12``   ``+beats=10000`` in place of the parameter
                            ``BEATS``, so it shares the build of
                            ``slicer_p160_t12``
``marker_p32_last_offset``  ``+shift=31`` in place of the parameter ``SHIFT``,
                            so it shares the build of ``marker_p32``
``cdr_k32``                 No ``POSITIONS=32``, which is the build's own K at
                            P = 160, so it shares the build of ``cdr_p160``
``slicer_p80_t8``           Was ``slicer_p160_t8``. At P = 80 the timing
                            branch has 16 positions 5 symbols apart, so eight
                            taps keep the same 6-sample history and two
                            pre-cursors as at P = 160. The 32 positions of
                            P = 160 stay checked by ``slicer_p160_t12`` and its
                            noisy run.
=========================== ==================================================

The noisy run gives the same count of wrong decisions (125 of 63,904) as
before, and ``marker_p32_last_offset`` and ``cdr_k32`` print the same logs in
the team's simulator. The covered builds were measured as ``make test``
makes them (``COVERAGE=1 dv/run_tests.sh ci PATTERN``, one compile job each),
under ``taskset -c 2-7`` on the shared machine at a load average of 25 to
35, so they are higher than on a quiet machine. Before is commit d5a3afa,
after is 6be8ecb:

============================================ ============== ============
Covered build                                Before         After
============================================ ============== ============
``slicer_p160_t12``                          747 s          not rebuilt
``slicer_noise_p160_t12``                    747 s          shared
``slicer_p160_t8``, now ``slicer_p80_t8``    380 s          276 s
``marker_p32``                               88 s           62 s
``marker_p32_last_offset``                   73 s           shared
``cdr_p160``                                 not measured   78 s
``cdr_k32``                                  not measured   shared
============================================ ============== ============

The build of ``slicer_p160_t12`` was not measured again on 6be8ecb, since
its key and its design are those of d5a3afa and only the testbench reads
the beat count from an argument. The two clock-recovery builds of d5a3afa
gave the same C++ to the byte (11,353,270 bytes from Verilator with the
covered build's options), so the build that ``cdr_k32`` no longer makes is
one ``cdr_p160`` build.

``make mutants`` used to run every named test on an unmutated copy first
and then each mutant's tests in the order of the longest time-out, which
put a shipped-size test first in most units. It now runs each mutant's
tests one at a time, cheapest first, stops at the first kill, and runs only
the killing tests on an unmutated copy. On d5a3afa the step took 1,217 s of
CPU time (1,092 s of wall time, three mutants at a time), of which the
first runs on the unmutated copy took about 260 s and the equivalence
proofs of the four survivors about 370 s. On 6be8ecb it took
952 s (3,163 s of wall time, one mutant at a time), of which the mutants'
tests took about 230 s and the killing tests on the unmutated copy 54 s.
Both runs gave 24 killed, 4 proved equivalent and 2 waived.

``make lint`` took 156 s of CPU time and ``make elab`` 12 s on d5a3afa.
Nearly all of the lint is Verilator's conversion of ``ajr_top_p32_l2``
whole (106 s) and of the lane at the shipped size (41 s), which check
different things (see "Lint of the shipped build"), so neither changed.
``make formal`` (``FORMAL_JOBS=2``) took 305 s of CPU time on 6be8ecb, and
every proof passed.

Current state
-------------

Runs of the known-issue checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on the RTL of commit 2951de8 with the bench's list of
failed checks, each through ``dv/run_tests.sh``. The three ci tests ran in
their covered Verilator build, as ``make test`` runs them, and the two step
tests gave the same failed checks in the team's simulator. Their
``KNOWN_ERROR`` lines are taken from these runs. The long tests take theirs
from their known issues and the bench's checks. Of them only
``top_handoff_second_shipped`` (538 s) and ``top_step_sweep_master_low_snr``
(238 s) were run, in the team's simulator, and the other 20 shipped-build
tests were not.

=================================== ======================================================
Test                                Failed checks
=================================== ======================================================
``top_phase_jump_step``             2,823 unflagged wrong beats of lane 0 (KNOWN)
``top_step_sweep_low_snr``          One unflagged beat of logical lane 0 with 9 of 32
                                    symbols wrong (KNOWN). Both -0.375 UI steps are erased
                                    within their deadline
``top_step_train_low_snr``          The square wave's lane erased 12,173 beats after the
                                    step against 11,414 (KNOWN)
``top_handoff_second_shipped``      Erased surviving lanes 6 times and surviving lanes with
                                    an alarm 7 times, with no unflagged wrong word (KNOWN)
``top_step_sweep_master_low_snr``   The named CDR lock loss on the -0.25 UI step and one
                                    unflagged beat of logical lane 0 with 9 of 32 symbols
                                    wrong, a burst of the detector 7,660 beats after that
                                    step (KNOWN)
=================================== ======================================================

``top_step_sweep_master_low_snr`` first also failed "lane not erased although
the test requires it" 10 times, once in each move of the master (first at
cycle 9,441). The bench required the old master's logical lane erased from
the output beat of the cycle after the soft reset's ``pready``, one cycle
before the lane is held, and that beat was correct. The check now starts at
the beat two cycles after the ``pready`` and ends with the beat of the cycle
after the clearing write's ``pready`` (interface specification, "Reset"), and
the run on the RTL of commit 1a9fe4d gave only the two failed checks above,
on the same beats as before. The 9-symbol word is one run of wrong symbols
(13 to 21) in a beat of a settled, good lane that no check erased, 7,660
beats after the step and with the lane's sampling point within 0.04 UI of
where it sat before the step. A run of the same test with the bench also
printing every unflagged word with 3 or more wrong symbols found 203 more,
each one run of 3 to 8 symbols, on both logical lanes (8 on the unstepped
lane 1 twice), so we take it for the detector's error burst of the known
issues, not for a transient of the step. ``top_step_sweep_master`` had the
same 10 failures of the soft-reset check and now fails only on output word
18,828 of logical lane 0, which leaves with 1 of 32 symbols wrong and
unflagged 4 words after the +0.125 UI step at word 18,824, with no check
fired. That word is now its known issue.

On a copy with a deliberate test bug in the deskew lane's read data (bit 0
of one beat in 512 flipped on every lane), ``top_phase_jump_step`` stops on
the RTL assertion ``aligned_read_in_order`` about 240 beats after the group
comes up, with no list of failed checks, and fails, as does
``top_phase_step_quarter``. The runner before this check reported the first
as KNOWN.

Runs of the merged design
~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level runs below were made on the RTL of commit be00f6c, which
merges the error-energy check of the health monitor, clock recovery's
registered signal detect and split sums of F, and the timing branch's pulse
models with clock recovery's limits on the correction and the integrator's
input. The design as it stands differs from it only in that every lane
takes frequency sharing's outputs from register copies of its own, loaded
with the same values in the same beat. They ran through ``dv/run_tests.sh
long NAME`` (the shipped-build runs in one build of the team's simulator)
on the shared 8-core machine beside a synthesis run and a CI run, so their
times are only a guide. The timing-loop runs were made on commit 160e468 of
the pulse-model work and are given in the chapter on the loops.

====================================== ======== ===================================================
Test                                   Build    Result
====================================== ======== ===================================================
top_lock_time                          shipped  Passes: cold lock of every lane 4,267 beats, seeded
                                                590 beats, no ``PHASE_ALARM`` in 14,560 beats
top_phase_step_quarter_l4              p64_l4   Passes: -16.52 and +15.73 codes, no CDR lock drop,
                                                6,661 and 6,147 beats erased, no wrong word
top_phase_step_quarter_low_snr_l4      p64_l4   Passes: -16.63 and +15.94 codes, no CDR lock drop,
                                                4,656 and 8,238 beats erased, SER 6.67e-5
top_phase_step_quarter_shipped         shipped  Passes: -16.30 and +15.76 codes, no CDR lock drop,
                                                6,661 and 6,147 beats erased, 0 of 30,713,600
                                                payload symbols wrong, 1,181 s
top_phase_step_quarter_low_snr_shipped shipped  Passes: -15.94 and +15.87 codes, no CDR lock drop,
                                                4,656 and 8,236 beats erased, SER 6.41e-5, 1,221 s
top_jitter_low_snr                     shipped  Passes: worst lane 0.0186 UI, no slip, SER 9.6e-5,
                                                no erased beat, 2,135 s
top_jitter_low_snr_minus               shipped  Passes: worst lane 0.0186 UI, no slip, SER 9.19e-5,
                                                no erased beat, 2,038 s
top_jitter_25                          shipped  Passes: worst lane 0.0166 UI, no slip, 0 of
                                                82,539,520 payload symbols wrong (strict), 2,099 s
top_jitter_25_minus                    shipped  Passes: worst lane 0.0166 UI, no slip, 0 of
                                                82,539,520 wrong (strict), 2,026 s
top_repair_200                         p32_l2   Passes: 200 events (71 repairs, 35 planned
                                                switches, 49 bank loads, 18 handoffs, 27 count
                                                changes), 0 of 37,956,256 payload symbols wrong,
                                                worst repair 8,950 beats
top_master_fail_step_low_snr_shipped   shipped  Fails: master handed over, no unflagged wrong
                                                word, but surviving lanes 3, 4, 6 and 7 erased
                                                about 5,140 beats; a copy with the error-energy
                                                check off (limit 0) passes
top_step_sweep_master                  p32_l2   Fails as its known issue (one word, 1 of 32
                                                wrong, on 1a9fe4d)
top_step_sweep_master_low_snr          p32_l2   Fails as its known issue
====================================== ======== ===================================================

The ci tests of the 2 + 1 build that ride the step were also run on that
RTL before the CI run: ``top_phase_step_quarter`` and ``_low_snr`` pass
with CDR lock kept through both steps, and ``top_step_sweep``,
``top_step_marker`` and ``top_step_swap`` pass. ``top_repair_200``,
``top_master_fail_step_low_snr_shipped`` and ``top_repair_200_l4`` ran on
f1543b6, the design as it stands. ``top_repair_200_l4`` passes: 0 of
184,807,552 payload symbols wrong, worst repair 8,791 beats, in 4,130 s.

Runs of the step-shot tests on the error-energy check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made after merging commit 16d6375, which adds the health
monitor's error-energy check and clock recovery's registered signal detect
and split sums of F. The widened stable range of the timing detector had
not been merged. They ran through ``dv/run_tests.sh`` two or three at a
time on the shared machine. ``top_step_sweep_master_low_snr`` was run with
the bench of commit 9e12007, whose wait after moving the master no longer
asks a 19.45 dB link for a clean streak, and the others with the bench of
the runs below, so their steps land on the same beats. Every test still
fails, and its test file gives the failure.

=============================== ======== ==================================================
Test                            CPU run  Change against the runs below
=============================== ======== ==================================================
top_step_sweep                  89 s     None: the same shots, the same word with 2 of 32
                                         symbols wrong at 26 dB and the same slips
top_step_sweep_low_snr          90 s     The error-energy check takes the lane down on
                                         every quarter-UI step and one eighth-UI step, and
                                         no step leaves more than 15 wrong symbols in its
                                         window. Left: the -0.25 UI step from the
                                         centre slips one UI, a -0.375 UI step leaves the
                                         lane erased 12,165 beats against 11,387, and word
                                         112,682 of logical lane 0 as before
top_step_sweep_master           136 s    None
top_step_sweep_master_low_snr   118 s    No step leaves more than 18 wrong symbols in its
                                         window (worst word 5 of 32). Three quarter-UI steps
                                         lose lock and slip one UI, and the last +0.375 UI
                                         step slips two UI. One word of logical lane 0 with
                                         9 of 32 wrong leaves 2,861 beats before a step
top_step_marker                 48 s     The +0.25 UI step 2 words after a marker word now
                                         also leaves the lane erased past its deadline
                                         (12,383 beats against 11,384)
top_step_swap                   44 s     None
top_step_train                  52 s     None: the square wave still walks 7 UI
top_step_train_low_snr          53 s     The staircases no longer leave wrong symbols near
                                         the steps. The two shots past their deadline stay
=============================== ======== ==================================================

The existing phase-step tests ran on the same merge.
``top_phase_step_quarter_low_snr`` passes, ``top_phase_step_quarter`` and
``top_phase_jump_step`` fail as their known issues, and ``top_relock``,
``top_phase_clamp`` and ``top_phase_jump`` pass.

Runs of the step-shot tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made on the RTL of commit 2b74a5f, before the
error-energy check, through ``dv/run_tests.sh ci NAME`` (the ``_master`` pair through
the same command before they moved to the long suite, since each run took
more than 3 minutes of CPU time), three at a time on
the shared 8-core machine at a load average of 25 to 30. CPU time is user
time of the run alone. Every test below fails, and each stays in with its
failure as a known issue in its test file. A step is named by its first
stepped ADC word, and an output word by the partner's payload beat that it
carries.

=============================== ======== ======== ==================================================
Test                            SNR      CPU run  Result
=============================== ======== ======== ==================================================
top_step_sweep                  26 dB    122 s    12 shots, 151,479 beats. Output word 10,639 of
                                                  logical lane 1 leaves with 2 of 32 symbols wrong
                                                  and unflagged, 4 words after a +0.125 UI step,
                                                  with no check fired. The -0.25 UI step back
                                                  from +0.25 UI drops CDR lock and slips one UI,
                                                  and the first +0.375 UI step slips three UI
                                                  (-216.23 codes against -24)
top_step_sweep_low_snr          19.45 dB 131 s    15 words with 9 to 15 of 32 symbols wrong leave
                                                  unflagged within 36 beats of the -0.25 UI step
                                                  back, and 101 wrong symbols after a +0.25 UI step,
                                                  with no check fired. The -0.25 UI step from the
                                                  centre loses lock and slips one UI. Word 112,682
                                                  of logical lane 0, which no step touched, leaves
                                                  with 10 of 32 wrong
top_step_sweep_master           26 dB    200 s    Output word 35,205 of the master's logical lane
                                                  leaves with 2 of 32 wrong, 3 words after a -0.125
                                                  UI step, with no check fired. Both -0.25 UI steps
                                                  lose lock and slip one UI. Ten of the twelve
                                                  shots moved the master role to the other lane
                                                  (quality alarm or lock loss)
top_step_sweep_master_low_snr   19.45 dB 203 s    The master rides both -0.375 UI steps with its
                                                  lock kept and no check fired, and words with up to
                                                  19 and 23 of 32 symbols wrong leave unflagged (286
                                                  and 563 wrong symbols near the steps). Three
                                                  quarter-UI steps lose lock and slip one UI
top_step_marker                 26 dB    75 s     The -0.25 UI step 2 words before a marker word
                                                  loses lock, slips one UI and leaves the lane
                                                  erased 12,392 beats against its deadline of
                                                  11,393. The +0.25 UI step 2 words after a marker
                                                  word loses lock without a slip. No wrong word
top_step_swap                   26 dB    67 s     Every swap landed on its aimed word with the new
                                                  α active. Every -0.25 UI step loses lock, slips
                                                  one UI and leaves the lane erased 11,752 to more
                                                  than 12,385 beats against deadlines of about
                                                  11,390. No wrong word
top_step_train                  26 dB    85 s     The square wave walks the lane 7 UI (-449.02
                                                  codes) with one CDR lock loss, erased throughout.
                                                  Every other train is followed. No wrong word
top_step_train_low_snr          19.45 dB 72 s     The square wave and both quarter-UI steps taken
                                                  back after 64 beats lose lock and slip one UI.
                                                  After the square wave and the -0.25 UI one the
                                                  lane stays erased 12,173 and 12,167 beats against
                                                  deadlines of 11,398 and 11,380
=============================== ======== ======== ==================================================

Two patterns run through these runs. First, at 26 dB every quarter-UI
step and some eighth-UI steps set the lane's quality alarm, and the lane is
erased for one to two marker periods, while two eighth-UI steps set no
alarm and left a word with 2 wrong symbols. At 19.45 dB the same steps set no alarm, and the
lane's words stay unflagged through the transient. Second, after a CDR lock
loss the lane's marker lock returns at the second marker after the step, as
the marker-lock rules give, but the lane reads aligned only one marker
period later (marker lock back 7,567 and aligned 11,754 beats after the
step in the first swap shot that lost lock, against 91 beats between the
two without a lock loss). That extra period is what takes the lane past
its deadline.

The outcome of a shot depends on the exact beat of the step. A hand run
of the six ci tests on a copy whose bench made one more register read
before the first shot, which moved every unaimed step by 3 beats, gave
other results: in ``top_step_sweep`` no word was wrong and only the
-0.25 UI step back lost lock, the square wave of ``top_step_train``
walked 3 UI instead of 7, and ``top_step_marker``, whose steps are aimed,
gave the same shots as above.

``top_step_sweep_low_snr`` was also run by hand on a copy with every step
set to zero, which is not in the project. That run made no step at all,
and still left two words with more than a quarter of their symbols wrong:
word 40,451 of logical lane 1 (9 of 32) and word 112,682 of logical lane 0
(10 of 32, the same word as in the stepped run), at SER 1.49e-4 over
8.1·10^6 symbols. The most wrong symbols unflagged in the 395 beats after
a (zero) step was 9, which supports the limit of 32 above. At 19.45 dB the
P = 32 build therefore leaves a word with 9 or more of its 32 symbols
wrong about once in 1.3·10^5 words without any event, so the counting
scoreboard's quarter-word rule can fail a 19.45 dB test of that build by
itself.

Runs of the swap-word and marker-read tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made through ``dv/run_tests.sh ci NAME`` on the shared
8-core machine at a load average of about 18, one or two of our jobs at a
time. The covered runs of the swap tests were made on this bench merged
with the lane's three swap-word cover properties, built with Verilator's
``--coverage-user`` beside ``--coverage-line`` so that the properties are
counted, and their counts were read from each test's ``coverage.dat``. The
runner there did not yet read the ``COVERS`` key, so the line was left out
of that copy and the counts were checked by hand.

=============================== ======= ======= ================================================
Test                            Build   CPU run Result
=============================== ======= ======= ================================================
top_marker_on_swap              p32_l2  31 s    Passes, 30,834 beats, 1,433,792 payload symbols
                                                and none wrong. The three swaps land on ADC words
                                                12,387, 16,484 and 20,581, one before, on and one
                                                after the words of marker beats 12,388, 16,484
                                                and 20,580, whose first symbol is sample 1
top_marker_on_swap, covered     p32_l2  35 s    Passes, each of the three properties hit once
top_marker_on_swap_late,        p32_l2  24 s    Passes, the same words, with the marker's first
covered                                         symbol at sample 31, each property hit once
top_marker_reads_l8             p32_l8  71 s    Passes, 16,818 beats. The group's marker reads
                                                leave the output in cycles 12,521 and 16,617,
                                                with every lane aligned at the first and lanes 0
                                                to 2 alone at the second, and each marker-read
                                                point of lanes 3 to 8 is hit once
top_traffic_l8 (long now)       p32_l8  56 s    Passes, for comparison, 12,426 beats, ending 95
                                                beats before the first marker read
=============================== ======= ======= ================================================

Both swap tests were then run covered once more on this bench merged with
the lane's properties and with the runner that reads ``COVERS``, through
``COVERAGE=1 dv/run_tests.sh ci 'top_marker_on_swap*'``. Both passed with
their five listed points hit, each of the three properties once, in 12 s
of CPU time each on a quieter machine. ``top_marker_reads_l8`` passed its
covered run there in the same way, with its twelve listed points hit, in
46 s of CPU time. Its covered build of ``ajr_top_p32_l8`` took 1,309 s of
CPU time and 1.6 GB.

The CPU time of a run is user and system time from ``run.time``. The build
of the bench harness took 25 s to 36 s of CPU time, and the covered build
of ``ajr_top_p32_l2`` 691 s at first and 104 s again through ccache, in
0.7 GB. Against the suite as it was, the ci suite gains
``top_marker_reads_l8`` and ``top_marker_on_swap_late`` and loses
``top_traffic_l8``, and ``top_marker_on_swap`` runs 30,834 beats in place
of 51,321 (31 s of CPU time in place of 52 s), so the runs of the suite
take about 25 s more CPU time, and the suite has one harness build more.

The 41 top-level ci tests of the small builds were then run on commit
f2ab382, one at a time, to count the cover points of the plan. That is
every top-level ci test of that commit but ``top_all_lanes_skew_short``,
whose shipped build the covered run leaves out as well, and it came before
``top_marker_on_swap_late``. 39 passed, and ``top_phase_jump_step`` and
``top_phase_step_quarter`` failed as their known issues (cases V4 and V18).
They took 1,135 s of CPU time in runs and 1,465 s in builds. Every point
of the plan was hit except ``pi step of +4 codes`` and ``pi step of -4
codes``, which no ci test hits ("Cover points"). The points that the ci suite
had not hit before were counted as follows:

====================================== ======= ============================
Point                                  Count   Tests that hit it
====================================== ======= ============================
bank swap at a marker word             3       ``top_marker_on_swap``
bank swap on a marker beat             1       ``top_marker_on_swap``
marker read, lanes 3 to 8 aligned      1 each  ``top_marker_reads_l8``
marker read, lanes 3 to 8 not aligned  1 each  ``top_marker_reads_l8``
====================================== ======= ============================

The other points were hit as in the earlier count, for example 107 group
marker beats in 28 tests, 9 master handoffs in 7 tests and every commit
result from 0 to 5.

Runs of the phase-step, clamp, relock and alarm checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are of the design as it stands, before the rules of the
interface chapter ("Bonded output") that a lane is good again only after a
good marker at its locked position taken with CDR lock, and that only a
CDR-locked lane arms its phase watch, have reached the RTL. Each test was
run with the arguments of its test file on a bench built as the runner
builds it, on the shared machine at a load average of 25 to 30. CPU time
is user time.

=================================== ======== ======== ===================================================
Test                                Build    CPU time Result
=================================== ======== ======== ===================================================
top_phase_clamp                     p32_l2   93 s     Passes, 50,386 beats. At ±2,148 ppm every lane's
                                                      sampling error moved 9.4 to 9.5 codes in the 24
                                                      held beats (0.39 codes a beat, the excess over the
                                                      clamp),
                                                      and no step passed 4 codes. Each lane took 181 to
                                                      188 steps of +4 and 182 to 192 of -4 codes while
                                                      CDR-locked (longest runs 55 to 92), 552 and 565 on
                                                      the cover points. Every lane lost CDR lock near
                                                      ±2,100 ppm, the group went down, and every lane was
                                                      clean again 18,461 and 18,439 beats after the
                                                      sweeps, with no wrong symbol in 317,632
top_relock                          p32_l2   23 s     Fails as its known issue. Lane 1's CDR lock fell at
                                                      beat 8,363, three beats after ``CDR_EN`` was
                                                      cleared, and rose at 10,204, before its next marker
                                                      at 12,389, with marker lock kept, and its symbols
                                                      had moved by +1.02 UI. Its 1,838 beats up to that
                                                      marker's read left unflagged and shifted (44,128
                                                      wrong symbols)
top_phase_step_quarter              p32_l2   55 s     Fails as its known issue (case V18): the step back
                                                      slips the lane 240 codes with a CDR lock loss, no
                                                      unflagged wrong word
top_phase_step_quarter_l4           p64_l4   267 s    Fails as its known issue (case V18): the step back
                                                      is followed (+16.07 codes) but drops CDR lock, and
                                                      the lane is clean again 10,251 beats after it
                                                      against the bound of 8,339, no unflagged wrong word
top_phase_step_quarter_low_snr      p32_l2   60 s     Fails as its known issue: one word with 9 of 32
                                                      symbols wrong left unflagged two beats after the
                                                      +0.25 UI step, and the step back slips the lane 305
                                                      codes with a CDR lock loss. SER 1.8e-4 over the
                                                      steps
top_phase_step_quarter_low_snr_l4   p64_l4   194 s    Fails as its known issue: the step back slips the
                                                      lane 240 codes with a CDR lock loss. SER 6.5e-5, no
                                                      word with more than a quarter wrong
top_lock_time by hand               p32_l2   14 s     Passes: cold lock 627 beats, seeded 575 beats, no
                                                      ``PHASE_ALARM`` in 10,545 beats
top_lock_time by hand               p32_l8   62 s     Passes: cold lock 451 beats, seeded 551 beats, no
                                                      ``PHASE_ALARM`` in 10,597 beats
top_lock_time by hand, seeds 23     p64_l4   141 s    Both pass (the CPU time is of the two): cold lock
and 24                                                566 and 526 beats, seeded 555 and 563 beats, no
                                                      ``PHASE_ALARM``
=================================== ======== ======== ===================================================

After each sweep of ``top_phase_clamp`` F read -3.029 and then +3.012 codes
a beat, with no master (``MASTER_STATUS`` 0x20), back at 0 ppm. Every lane
had lost its lock during the sweep, so the transfer had stopped and F held
the frequency of the sweep, as "Frequency sharing" specifies. The lanes,
seeded from that F, did not keep a lock until F was cleared 8,192 beats
after the last healthy lane, and the link then came back from a cold lock,
which is why each recovery took about 18,400 beats.

A half-UI step was also tried by hand on the 2 + 1 build at 26 dB, on a
copy of the step test with ±0.5 UI in place of ±0.25 UI that is not in the
project. It asks the loop to move 32 codes either way, and the scoreboard
found no wrong word in either run. With seed 52 both steps dropped the
lane's CDR lock and moved its code 110.67 codes down and then 28.87 up, and
the lane was clean again 10,764 and more than 12,287 beats after the steps,
beyond the bound of 8,341, as in case V18. With seed 53 the step back went
the other way (-31.84 codes, a slip of one symbol), the lane's marker lock
dropped, and it was clean again within the bound after both steps.

The shipped-build runs (``top_phase_step_quarter_shipped``,
``_low_snr_shipped`` and ``top_lock_time`` with its alarm check) were not
made, because the shipped bench is built and run only in the machine's one
slot for large jobs, which other work held through the time available. The
alarm check has therefore not been seen to fire. The small builds lock at
+200 ppm in under 1,024 beats, within their first trial, and took no phase
alarm, while the false alarm of a lane on a wrong trial (case V17) was seen
on the shipped build only.

``top_relock`` was also run on the RTL of commit d21d3d2, which has the
relock rule and the armed-watch rule, with the same bench. It passed in
17,618 beats (31 s of CPU time): the lock fell and rose at the same beats,
the symbols moved by +1.02 UI, no beat of the lane left unflagged up to its
next marker's read, and no symbol was wrong. ``top_phase_clamp`` passed on
that RTL too, with the same steps and lock losses, and every lane was clean
again 18,461 and 22,535 beats after the sweeps, one marker period later
than on the design as it stands after the second.

The relock test needs no change of the health settings: the data moves by
one UI over a third of a marker period while the lane's clock recovery is
off, and no fast quality check fired at its reset value (the lane kept its
marker lock). The 9-symbol word at 19.45 dB is not a shift, since the
lane's code moved the expected 16 codes. It is the step's own transient,
which at that SNR took no check of the lane past its limit (the lane was
not erased after that step at all), while at 26 dB the same step dropped
the lane's marker lock and erased it for 6,660 beats.

Runs after the repair-time fix
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are of the lane manager's branch with the fix of the repair
time (case M1 of the design review), the rule for ``lm_status.failed``
through a soft reset (case V10) and the bench's new check of the master
handoff:

* ``top_repair_200``, ``top_repair_200_minus`` and ``top_repair_200_plus``
  passed in strict mode: 200 events each (71, 79 and 73 repairs, 35, 30
  and 38 planned switches, 49, 40 and 37 bank loads, 18, 20 and 19 master
  handoffs, 27, 31 and 33 count changes), no symbol error in 3.8·10^7,
  4.0·10^7 and 4.9·10^7 payload symbols, worst repair 8,829, 9,003 and
  8,961 beats, 2,727 to 2,791 s each with the three running at once.
  Every handoff moved the master, so the bench's note for a handoff with
  no healthy lane left was never printed.
* The ci tests ``top_soft_reset_failed`` (strict), ``top_repair``
  (7,365 beats, as before), ``top_repair_stale``, ``top_repair_refused``,
  ``top_repair_reserved_commit``, ``top_repair_timeout``,
  ``top_repair_en_clear``, ``top_repair_holdoff``, ``top_phase_jump``,
  ``top_damaged_marker``, ``top_loss_of_signal``,
  ``top_master_fail_step``, ``top_commit_reject``, ``top_duplicate_id``,
  ``top_lane_count``, ``top_marker_on_swap``, ``top_reset_traffic``,
  ``top_one_lane``, ``top_one_lane_left``, ``top_dead_lane``,
  ``top_dead_lane_no_lock``, ``top_skew_64``, ``top_window_edges``,
  ``top_window_edges_depth``, ``top_one_lane_seed2``, ``top_model``,
  ``top_registers_l2``, ``top_registers_added_l2``, ``top_traffic_l4``
  and ``top_traffic_l8`` passed, and ``top_phase_jump_step`` failed as its
  known issue (2,823 beats, case V4). The register tests of the other
  builds and ``top_all_lanes_skew_short`` were not run on this branch.
* ``make format-check`` and both linters on the shipped build and on
  p32_l2 were clean.
* The unit tests of the marker unit (``marker_*``), the health monitor
  (``health``, ``health_k8``, ``phase_watch``), the lane manager
  (``lane_mgr``, ``_l1``, ``_l2`` and ``lane_mgr_long``), the path
  testbench (the 13 ``bond_*`` tests of the ci suite), ``deskew_window``
  and ``lane_p32`` with its ±200 ppm variants passed.

Runs on d4eb7c5
~~~~~~~~~~~~~~~

These runs were made on the design of commit d4eb7c5 with the present
bench, each through ``dv/run_tests.sh`` one test at a time
(``JOBS=1 BUILD_JOBS=2``), at most two at once, on the shared 8-core
machine at a load average of 7 to 23. Run times are the runner's, build
included. Every test below runs under ``make test-long`` except
``top_phase_jump`` and ``top_master_fail_step_low_snr``, which are in the
ci suite (``make test``).

===================================== ======== ======== ========= ==========================================
Test                                  Build    SNR      Run time  State
===================================== ======== ======== ========= ==========================================
top_jitter_low_snr                    shipped  19.45 dB 3,197 s   Passes: worst RMS phase error 0.0186 UI
                                                                  (lane 1, lanes 0.0180 to 0.0186, spare
                                                                  0.0183) at +200 ppm over 10^7 symbols per
                                                                  lane, no slip, 8,209 of 8.25·10^7 payload
                                                                  symbols wrong (SER 9.95e-5), no lane
                                                                  erased
top_jitter_low_snr_minus              shipped  19.45 dB 2,230 s   Passes: worst 0.0185 UI (lane 4, lanes
                                                                  0.0181 to 0.0185, spare 0.0184) at
                                                                  -200 ppm, no slip, 7,479 of 8.25·10^7
                                                                  symbols wrong (SER 9.06e-5), no lane
                                                                  erased
top_jitter_25                         shipped  25 dB    1,726 s   Passes: worst 0.0162 UI (lane 4, lanes
                                                                  0.0159 to 0.0162, spare 0.0160) at
                                                                  +200 ppm, no slip, strict scoreboard, 0 of
                                                                  8.25·10^7 symbols wrong, no lane erased
top_jitter_25_minus                   shipped  25 dB    --        Not finished on d4eb7c5 (its run stopped
                                                                  with no output). On e65a3b3, the design
                                                                  as it stood: passes in 1,773 s, worst
                                                                  0.0163 UI (lane 7, lanes 0.0161 to
                                                                  0.0163, spare 0.0162) at -200 ppm, no
                                                                  slip, strict, 0 of 8.25·10^7 symbols
                                                                  wrong
top_ser                               shipped  25.68 dB 2,455 s   Fails in its bring-up at 0 ppm (case V16):
                                                                  no RTL SER. Model SER 1e-4 at 19.38 dB
top_all_lanes_skew                    shipped  26 dB    1,200 s   Fails in its bring-up at 0 ppm (case V16):
                                                                  lane 3 never locks, 0 of 6.08·10^7
                                                                  payload symbols wrong
top_master_fail_step_low_snr          p32_l2   19.45 dB 44 s      Passes: master moved onto lane 0, which
                                                                  then fails during a +100 ppm step, master
                                                                  handed to lane 1, lane 1 never erased,
                                                                  SER 1.3e-4 over 12,491 beats
top_master_fail_step_low_snr_shipped  shipped  19.45 dB 754 s     Passes: master lane 4 (logical 4) fails
                                                                  during a +100 ppm step, master handed to
                                                                  lane 0, the other seven lanes never erased,
                                                                  SER 7.7e-5 over 12,491 beats
top_phase_jump                        p32_l2   26 dB    44 s      Passes
top_phase_jump_l4                     p64_l4   26 dB    154 s     Passes
top_skew_64_late                      p32_l2   26 dB    50 s      Passes
top_skew_64_late_l4                   p64_l4   26 dB    219 s     Passes
top_planned_switch                    p32_l2   26 dB    66 s      Passes
top_planned_switch_l4                 p64_l4   26 dB    111 s     Passes
top_partner_restart                   p32_l2   26 dB    59 s      Passes
top_partner_restart_l4                p64_l4   26 dB    218 s     Passes
top_repair_second_failure             p32_l2   26 dB    66 s      Passes
top_dark_spare                        p32_l2   26 dB    372 s     Passes: repair 8,243 beats at +200 ppm
top_dark_spare_minus                  p32_l2   26 dB    367 s     Passes: repair 8,243 beats at -200 ppm
top_repair_second_failure_l4          p64_l4   26 dB    103 s     Passes
===================================== ======== ======== ========= ==========================================

``top_ser`` brings the link up 6 dB above its measuring point, here at
25.68 dB, and waits up to 60,000 beats for every lane. Its model curve
came out as before (SER 1e-4 at 19.38 dB), so the RTL was to be measured at
19.68 dB.

The data-integrity cases below must each pass in strict mode on the 2 + 1
build and on a build of four or more lanes. Every case already had both
tests, each with its own file and a strict scoreboard, so no variant was
added.

=============================== ============================== ==================================
Case                            2 + 1 build                    Four-lane build
=============================== ============================== ==================================
Phase jump                      ``top_phase_jump``: passes     ``top_phase_jump_l4``: passes
64-beat skew, late start        ``top_skew_64_late``: passes   ``top_skew_64_late_l4``: passes
Dark spare at -200 ppm          ``top_dark_spare_minus``:      ``top_dark_spare_minus_l4``: not
                                passes                         run here
Partner restart                 ``top_partner_restart``:       ``top_partner_restart_l4``: passes
                                passes
Planned switch                  ``top_planned_switch``: passes ``top_planned_switch_l4``: passes
Dark spare at 26 dB with repair ``top_dark_spare``: passes     ``top_dark_spare_l4``: not run
                                                               here
Repair with a second failure    ``top_repair_second_failure``: ``top_repair_second_failure_l4``:
                                passes                         passes
200 reconfiguration events      ``top_repair_200``: not run    ``top_repair_200_l4``: not run
                                here (known issue, repair      here
                                time)
=============================== ============================== ==================================

The four-lane dark-spare tests simulate 330,000 beats of the P = 64 build
(about half an hour each at the four-lane build's speed in these runs),
and the event tests 200 events (one to two hours on the 2 + 1 build
before), while the shipped-build runs took the two simulations that the
shared machine allowed at once, so none of them was run here. ``top_dark_spare_minus_l4`` and ``top_repair_200_l4``
have not yet been run to the end on any design.

Two findings about the existing tests:

* ``top_jitter`` runs at 26 dB and +200 ppm only, measures physical lanes
  0 to 7 (the spare is left out), and counts a slip only as a wrapped
  phase error beyond 0.45 UI, so a whole-UI slip is left to its strict
  scoreboard. It does not print the SNR. The new jitter tests add the
  unwrapped slip count, the spare, the SNR and the -200 ppm runs.
* In ``top_master_fail_step_low_snr``, which has the seed (13) and the
  26 dB bring-up of ``top_master_fail_step``, the master after bring-up
  was the spare (physical lane 2). If ``top_master_fail_step`` finds the
  same master, as its identical bring-up suggests, it fails a lane that
  carries no payload. The new test first moves the role onto the lane of
  logical lane 0 (``PREF_MASTER`` and 200 beats of soft reset of the
  spare) and fails that lane. On the shipped build the master was a mapped
  lane (physical lane 4). A later run of ``top_master_fail_step`` as it
  was passed, and the same bring-up with a print shows the spare as master
  (``MAP_ACTIVE`` 0xFFFFFF10), so that test failed the spare. It now moves
  the master in the same way, and both fail when the lane they fail carries
  no logical lane.

Runs on the design as it stands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are of the design after the register block's decode, the deskew
buffer's joining distance and the common phase before F is valid were
changed (cases T5 and V17 of the design review), through
``dv/run_tests.sh`` with seven long tests at once and the ci suite on two
jobs beside them:

* The ci suite: 112 passed and 0 failed, with ``top_phase_jump_step`` and
  ``top_phase_step_quarter`` failing as their known issues (1,140 s wall,
  2,748 s of CPU time).
* ``make mutants``: 24 killed, 4 proved equivalent, 2 waived, on the table
  with ``m37`` to ``m39`` drawn in place of the three rows whose lines went
  (section "Formal proofs and mutants").
* ``make formal``: every proof passed once the deskew proof also proved the
  joining distance, which its induction needs since the distance is counted
  down (``deskew_order``, 116 s).
* ``make pnr`` of the register block, frequency sharing, the deskew lane
  and the two-lane deskew buffer, and ``make gates-top``, all passed
  (``doc/timing.rst``).

The data-integrity cases each pass in strict mode on the 2 + 1 build and on
the four-lane build:

=============================== ============================== ==================================
Case                            2 + 1 build                    Four-lane build
=============================== ============================== ==================================
Phase jump                      ``top_phase_jump``             ``top_phase_jump_l4``
64-beat skew, late start        ``top_skew_64_late``           ``top_skew_64_late_l4``
Dark spare at -200 ppm          ``top_dark_spare_minus``       ``top_dark_spare_minus_l4``
Partner restart                 ``top_partner_restart``        ``top_partner_restart_l4``
Planned switch                  ``top_planned_switch``         ``top_planned_switch_l4``
Dark spare at 26 dB with repair ``top_dark_spare``             ``top_dark_spare_l4``
Repair with a second failure    ``top_repair_second_failure``  ``top_repair_second_failure_l4``
200 reconfiguration events      ``top_repair_200``, ``_minus`` ``top_repair_200_l4``
                                and ``_plus``
Skew drift, slow and fast       ``top_skew_drift``,            ``top_skew_drift_l4``,
                                ``top_skew_drift_fast``        ``top_skew_drift_fast_l4``
=============================== ============================== ==================================

``top_phase_jump``, ``top_skew_drift`` and ``top_skew_drift_fast`` are in
the ci suite and passed in the run above. The other 2 + 1 tests of the
table and every four-lane test are in the long suite. One run of sixteen
long tests at six at a time (475 s wall) passed them all, together with
``top_skew_drift_master`` and ``top_skew_drift_straddle``, while
``top_phase_step_quarter_l4`` failed as its known issue (case V18). The
longer runs on this design:

======================= ======== ======== ==========================================
Test                    Build    Run time State
======================= ======== ======== ==========================================
top_repair_200          p32_l2   1,291 s  Passes: 200 events (71 repairs, 35 planned
                                          switches, 49 bank loads, 18 handoffs, 27
                                          count changes), 0 of 3.77·10^7 payload
                                          symbols wrong, worst repair 9,009 beats
top_repair_200_minus    p32_l2   1,320 s  Passes: 200 events (79, 30, 40, 20 and
                                          31), 0 of 4.03·10^7 wrong, worst repair
                                          8,866 beats
top_repair_200_plus     p32_l2   1,349 s  Passes: 200 events (73, 38, 37, 19 and
                                          33), 0 of 4.95·10^7 wrong, worst repair
                                          8,811 beats
top_repair_200_l4       p64_l4   5,185 s  Passes: 200 events (74 repairs, 31 planned
                                          switches, 36 bank loads, 27 handoffs, 32
                                          count changes), 0 of 1.84·10^8 payload
                                          symbols wrong, worst repair 8,797 beats
top_dark_spare_l4       p64_l4   1,607 s  Passes: repair onto a spare dark for
                                          330,000 beats at +200 ppm in 8,243 beats,
                                          0 of 8.76·10^7 payload symbols wrong
top_dark_spare_minus_l4 p64_l4   1,582 s  Passes: the same at -200 ppm, 8,243
                                          beats, 0 of 8.76·10^7 wrong
top_all_lanes_skew      shipped  524 s    Passes: every lane clean 8,982 beats after
                                          bring-up, 0 of 9,613,920 payload symbols
                                          wrong
======================= ======== ======== ==========================================

After the CI job, four shipped-build tests ran at once on the same RTL
(commit e9e52cd, whose later commits change documents only):

======================== ======== ======== =========================================
Test                     Build    Run time State
======================== ======== ======== =========================================
top_lock_time            shipped  259 s    Passes: cold lock of every lane at +200
                                           ppm in 5,131 beats, seeded lock in 605
top_jitter_low_snr       shipped  1,573 s  Passes: worst RMS phase error 0.0186 UI
                                           (lane 1, lanes 0.0181 to 0.0186, spare
                                           0.0184) at +200 ppm and 19.45 dB over
                                           10^7 symbols per lane, no slip, 7,816 of
                                           8.25·10^7 payload symbols wrong (SER
                                           9.47e-5), no lane erased
top_jitter_low_snr_minus shipped  1,553 s  Passes: worst 0.0186 UI (lane 5, lanes
                                           0.0183 to 0.0186, spare 0.0185) at
                                           -200 ppm, no slip, SER 8.54e-5, no lane
                                           erased
top_jitter_25            shipped  1,537 s  Passes: worst 0.0164 UI (lane 4, lanes
                                           0.0160 to 0.0164, spare 0.0161) at
                                           +200 ppm and 25 dB, no slip, strict, 0
                                           of 8.25·10^7 symbols wrong
======================== ======== ======== =========================================

Four more ran at once after them, on commit 8031ce7 (documents only since
a9b31f4):

===================================== ======== ======== ==================================
Test                                  Build    Run time State
===================================== ======== ======== ==================================
top_master_fail_step_low_snr_shipped  shipped  484 s    Passes: master lane 2 (logical 2)
                                                        fails during a +100 ppm step,
                                                        master handed to lane 0, 1,048 of
                                                        13,997,280 payload symbols wrong
                                                        (SER 7.5e-5), no surviving lane
                                                        erased
top_ser                               shipped  642 s    Passes: RTL SER 4.06e-5 over
                                                        2.56·10^7 symbols at 19.68 dB,
                                                        model SER 1e-4 at 19.38 dB
top_jitter                            shipped  1,392 s  Passes: worst RMS phase error
                                                        0.0162 UI at +200 ppm and 26 dB
                                                        over 10^7 symbols per lane, 0 of
                                                        8.13·10^7 payload symbols wrong
top_jitter_25_minus                   shipped  1,410 s  Passes: worst 0.0163 UI (lane 7,
                                                        lanes 0.0161 to 0.0163, spare
                                                        0.0162) at -200 ppm and 25 dB, no
                                                        slip, strict, 0 of 8.25·10^7
                                                        symbols wrong
===================================== ======== ======== ==================================

The worst drift of a lane that was not tracking, against the common phase
from where it stopped, was 526, 528, 485 and 488 codes in the four event
runs (bound 2,048). ``top_repair_200_l4`` printed the same event counts and
figures as its run on commit 7b47983 below.

``.ci/run`` passed in a fresh clone of commit a9b31f4 in 2,194 s on the 8
cores, with ``top_repair_200_l4`` running beside it:

=================== ======== ========== ======
Step                Wall     CPU time   Peak
=================== ======== ========== ======
lint and elab       116 s    88 s       1.1 GB
``make formal``     286 s    268 s      0.1 GB
``make test``       625 s    2,624 s    1.6 GB
``make coverage``   2,189 s  8,689 s    2.5 GB
``make mutants``    284 s    870 s      1.0 GB
=================== ======== ========== ======

The covered run gave 97.26% of lines (2,303 of 2,368) and 96.62% of
branches (771 of 798). Its builds took 7,980 s of CPU time, and its longest
job was the covered build and run of ``top_registers_added_l4`` (1,151 s).
The ci suite ran 112 tests to a pass, and ``top_phase_jump_step`` and
``top_phase_step_quarter`` failed as their known issues. Every plan cover
point of the 2 + 1 build was hit except the 4-code phase steps and the bank
swap at a marker word, and the marker reads of lanes 3 to 8 were left to the
long tests as listed under "Cover points".
Runs on the RTL of 5b7ef6a
~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit 5b7ef6a stood until the register block, the deskew
buffer and the common phase before F is valid were changed (cases T5 and
V17 of the design review). The randomized reconfiguration runs were
repeated on it, three at a time at a load average of 5 to 20:

===================== ======== ======== =============================================
Test                  Build    Run time State
===================== ======== ======== =============================================
top_repair_200        p32_l2   1,495 s  Passes: 200 events (71 repairs, 35 planned
                                        switches, 49 bank loads, 18 handoffs, 27
                                        count changes), 0 of 3.80·10^7 payload
                                        symbols wrong, worst repair 9,010 beats
top_repair_200_minus  p32_l2   1,513 s  Passes: 200 events (79, 30, 40, 20 and 31),
                                        0 of 4.03·10^7 wrong, worst repair 8,866
                                        beats
top_repair_200_plus   p32_l2   1,531 s  Passes: 200 events (73, 38, 37, 19 and 33),
                                        0 of 4.95·10^7 wrong, worst repair 8,811
                                        beats
===================== ======== ======== =============================================

The worst drift of a lane that was not tracking, against the common phase
from where it stopped, was 530 codes (bound 2,048). ``make gates`` (its
top-level half) passed on the same RTL: the one-lane top's netlist left
reset with no unknown control output in 3,536 cycles and 384 register reads,
and the bench's traffic test checked 191,968 payload symbols with no error.

The master-failure and bank-swap tests were run again after their checks
were tightened, one at a time through ``dv/run_tests.sh`` on the same RTL:

===================================== ======== ======== ========================================
Test                                  Build    Run time State
===================================== ======== ======== ========================================
top_master_fail_step                  p32_l2   32 s     Passes: master moved from the spare
                                                        (physical lane 2) to physical lane 0,
                                                        which fails during a +100 ppm step,
                                                        master handed to lane 1, lane 1 clean
                                                        to the end
top_master_fail_step_low_snr          p32_l2   42 s     Passes: the same at 19.45 dB, 56 of
                                                        401,760 payload symbols wrong (SER
                                                        1.4e-4) over 12,491 beats
top_marker_on_swap                    p32_l2   62 s     Passes: 12 swaps, the five aimed ones
                                                        each done in the first read after their
                                                        commit, 0 of 2,744,640 payload symbols
                                                        wrong
top_master_fail_step_low_snr_shipped  shipped  532 s    Passes: master lane 2 (logical 2) fails
                                                        during a +100 ppm step, master handed
                                                        to lane 0, the other seven lanes never
                                                        erased, 1,048 of 13,997,280 payload
                                                        symbols wrong (SER 7.5e-5)
===================================== ======== ======== ========================================

The first three are in the ci suite and the last in the long suite.

The four-lane data-integrity runs and two shipped-build runs were made on
commit 7b47983, with the same RTL, through ``dv/run_tests.sh long`` at a
load average of 5 to 15:

======================= ======== ======== ==========================================
Test                    Build    Run time State
======================= ======== ======== ==========================================
top_dark_spare_l4       p64_l4   2,053 s  Passes: spare dark for 330,000 beats at
                                          +200 ppm, repair in 8,243 beats, 0 of
                                          8.76·10^7 payload symbols wrong, worst
                                          drift of a lane not tracking 0 codes
top_dark_spare_minus_l4 p64_l4   2,078 s  Passes: the same at -200 ppm, repair in
                                          8,243 beats, 0 of 8.76·10^7 wrong
top_repair_200_l4       p64_l4   5,534 s  Passes: 200 events (74 repairs, 31 planned
                                          switches, 36 bank loads, 27 handoffs, 32
                                          count changes), 0 of 1.84·10^8 payload
                                          symbols wrong, worst repair 8,797 beats,
                                          worst drift of a lane not tracking 488
                                          codes
top_ser                 shipped  1,424 s  Passes: RTL SER 4.06e-5 over 2.56·10^7
                                          symbols at 19.68 dB, model SER 1e-4 at
                                          19.38 dB
top_all_lanes_skew      shipped  488 s    Passes: every lane clean 8,982 beats after
                                          bring-up, 0 of 9,613,920 payload symbols
                                          wrong
======================= ======== ======== ==========================================

The two dark-spare runs printed the same bring-up, request and repair
figures at the two offsets and seeds. Their events fall on marker
boundaries, but why every figure matched was not looked into. ``top_jitter_low_snr`` was started beside them and stopped
before its end to free the machine.

Runs on c09d374
~~~~~~~~~~~~~~~

After the fix of case V16 (commit c09d374, which also has the timing
changes of frequency sharing, the marker search and the health thresholds),
``top_ser`` and ``top_all_lanes_skew`` were run again, two at a time at a
load average of 5 to 20:

================== ======== ======== ======== ==========================================
Test               Build    SNR      Run time State
================== ======== ======== ======== ==========================================
top_ser            shipped  19.68 dB 698 s    Passes: RTL SER 4.06e-5 over 2.56·10^7
                                              symbols at 19.68 dB, model SER 1e-4 at
                                              19.38 dB, no check failure
top_all_lanes_skew shipped  26 dB    417 s    Passes: 0 of 9,613,920 payload symbols
                                              wrong over 15,452 beats
================== ======== ======== ======== ==========================================


Runs on the merged design
~~~~~~~~~~~~~~~~~~~~~~~~~

These runs were made after the designers' changes were merged, on commit
f8ca57c (the ci suite through ``.ci/run`` in a fresh clone) and on the
commits after it, which change only tests, scripts and documents:

* The ci suite: every test passed or failed as its listed known issue,
  except ``top_all_lanes_skew_short``, which ran without end (case V16) and
  was stopped. ``top_registers_added_*`` failed on the bench's old
  ``HEALTH_CFG`` reset value, which the bench has since taken from the
  interface chapter (0x14040408), and the three then passed. ``make lint``
  and ``make elab`` were clean.
* ``top_dark_spare`` and ``top_dark_spare_minus`` passed with the slower
  AGC, before the health monitor's changes were merged, and were not run
  again after them.
* The long tests ``top_planned_switch``, ``top_partner_restart``,
  ``top_repair_second_failure``, ``top_skew_64_late`` and the larger
  builds' ``top_phase_jump_l4``,
  ``top_planned_switch_l4``, ``top_partner_restart_l4``,
  ``top_repair_second_failure_l4``, ``top_dark_spare_l4`` and
  ``top_repair_l8`` passed in strict mode, and their known-issue lines were
  removed.
* ``top_repair_200`` (0 ppm, 200 events) and ``top_repair_200_minus``
  checked 4.3·10^7 and 4.6·10^7 payload symbols with none wrong, and each
  failed only on one repair, of 13,110 and 13,069 beats.
  ``top_repair_200_plus`` checked 5.7·10^7 with none wrong, and failed on
  one repair of 13,015 beats and on a master handoff at event 36 that did
  not move the master. No lane walked (case V6 on the earlier design).
* The timing-loop long tests, ``make mutants`` and the proofs, with the
  results given in their chapters.

The sections below record the runs made before the merge.


Runs on the bench of ab47dbb and 2db60e5
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL has not changed on this branch since b566458, so every run below
is of that RTL. The bench of 2db60e5 differs from ab47dbb only in the lane
count drawn by the reconfiguration events, and the later 2204602 only in
the window of the bank-swap cover point and a duplicate cover name. The ci tests of ``dv/top``
were run through ``dv/run_tests.sh ci 'top_*'`` (JOBS=2, BUILD_JOBS=2) on
2db60e5, which builds each test on its own. The other runs were made
by hand from one build of each top with the runner's simulator command and
options, each test with the ARGS of its file. The machine was shared and
loaded (load average 25 to 30 on 8 cores), so the run times are several
times those of an idle machine.

=============================== ============== ===== ============ ========================================
Test                            Build          Run   Run time     State
=============================== ============== ===== ============ ========================================
top_commit_reject               p32_l2         ci    202 s        Passes
top_duplicate_id                p32_l2         ci    448 s        Passes
top_lane_count                  p32_l2         ci    220 s        Passes
top_loss_of_signal              p32_l2         ci    179 s        Passes
top_marker_on_swap              p32_l2         ci    285 s        Passes
top_master_fail_step            p32_l2         ci    245 s        Passes
top_model                       p32_l1         ci    95 s         Passes
top_one_lane,                   p32_l1         ci    176 s, 149 s Pass
top_one_lane_seed2
top_one_lane_left               p32_l2         ci    234 s        Passes
top_phase_jump_step             p32_l2         ci                 Known issue, case V4
top_registers_l1,               all four       ci    102 to 182 s Pass
_l2,
_l4,
_l8
top_registers_added_l1,         p32_l1,        ci                 Known issue, case V14
_l2,                            p32_l2, p64_l4
_l4
top_repair,                     p32_l2         ci    242 s, 249 s Pass
top_repair_stale
top_repair_refused              p32_l2         ci    203 s        Passes
top_repair_reserved_commit      p32_l2         ci    249 s        Passes
top_repair_timeout              p32_l2         ci    183 s        Passes
top_reset_traffic               p32_l2         ci    321 s        Passes
top_skew_64                     p32_l2         ci    210 s        Passes
top_traffic_l4,                 p64_l4, p32_l8 ci    440 s, 365 s Pass
top_traffic_l8
top_window_edges,               p32_l2         ci    138 s, 122 s Pass (DESKEW 88 and 16, 88 and 255)
top_window_edges_depth
top_dead_lane,                  p32_l2         ci                 Known issue, case V9
top_dead_lane_no_lock
top_soft_reset_failed           p32_l2         ci                 Passes since the fix of case V10
top_repair_en_clear             p32_l2         ci                 Known issue, case V11
top_repair_holdoff              p32_l2         ci                 Known issue, case V12
top_damaged_marker              p32_l2         ci                 Known issue, case V13
top_idle_hold,                  p32_l2         hand  506 s, 860 s Pass, worst drift of the idle spare 1
top_idle_hold_minus                                               code
top_repair_second_failure       p32_l2         hand               Known issue, case V7
top_repair_second_failure_l4    p64_l4         hand  4,077 s      Known issue, cases V7 and V15
top_phase_jump_l4               p64_l4         hand  454 s        Known issue, case V4 (2,910 failed
                                                                  beats)
top_skew_64_late_l4             p64_l4         hand  296 s        Passes
top_planned_switch_l4           p64_l4         hand  319 s        Known issue, case V5 (3,011 beats
                                                                  erased)
top_partner_restart_l4          p64_l4         hand  925 s        Known issue, case V4 (marker beat 11,291
                                                                  left as payload)
top_dark_spare_l4               p64_l4         hand               Known issue, case V8, stopped by hand before the repair (137,316 beats reached)
top_dark_spare_minus_l4         p64_l4         hand               Not run to the end: stopped by hand in the dark period, no failure seen
top_repair_200                  p32_l2         hand  5,465 s      Known issue, case V8: 200 events (71 repairs, 35 planned switches, 49 bank loads, 18 handoffs, 27 count changes), 3 unflagged wrong beats, worst repair 8,971 beats
top_repair_200_plus             p32_l2         hand  3,726 s      Known issue, case V6: stopped at event
                                                                  63 of 200 (63 events, 24 repairs, worst
                                                                  8,680 beats)
top_repair_200_minus            p32_l2         hand  5,523 s      Known issue, case V8: 200 events (79, 30, 40, 20 and 31), 5 unflagged wrong beats, worst repair 8,985 beats
top_repair_200_l4               p64_l4         hand               Not run to the end: stopped after 3
                                                                  events with no failure, to free the
                                                                  machine for the ci run
top_repair_l8                   p32_l8         hand  359 s        Known issue, case V8 (worst repair 7,365 beats)
=============================== ============== ===== ============ ========================================

The run times of the ci tests include their build. The tests marked "hand" ran
from the builds described above. The 2 + 1
long tests that are not in this table (``top_planned_switch``,
``top_phase_jump``, ``top_skew_64_late``, ``top_partner_restart``,
``top_dark_spare``, ``top_dark_spare_minus``) were not run again, and their
state is the one below. ``top_registers``, ``top_ser``, ``top_jitter``,
``top_lock_time`` and ``top_all_lanes_skew`` of the shipped build were not
run.

Earlier runs (RTL fe7ea02)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below were run by hand on the RTL of commit fe7ea02. The later
commit c835797 adds only assertions to the RTL, and the four runner runs
named below included it. Each small build was made once with Verilator
(``--cc --exe --build -O2 --assert``, unique X values, random initial
state) from the sources of the test files, and each test was run with the
ARGS of its file. A bench fix only rebuilds the harness, so the tests were
re-run on the rebuilt harness after each fix. ``top_lane_count`` (PASS, 18 s), ``top_repair``
(PASS, 24 s), ``top_planned_switch`` (KNOWN, case V5) and
``top_phase_jump_step`` (KNOWN, case V4) were also run through
``dv/run_tests.sh long``, which builds each test on its own from the
working tree. Its new assertions in the deskew lane and the crossbar did
not fire in these four runs. The test files mark every failing test as
a known issue with its case, so that the suites stay green while the
designers work on them.

=========================== ======= ======== =========================================
Test                        Build   Run time State
=========================== ======= ======== =========================================
top_model                   p32_l1  ci       Passes
top_registers_l1, _l2       p32_*   ci       Pass (ci)
top_one_lane                p32_l1  2 s      Passes
top_one_lane_seed2          p32_l1  2 s      Passes
top_reset_traffic           p32_l2  6 s      Passes
top_commit_reject           p32_l2  3 s      Passes
top_planned_switch          p32_l2  4 s      Known issue, case V5
top_loss_of_signal          p32_l2  2 s      Passes
top_phase_jump              p32_l2  4 s      Known issue, case V4
top_phase_jump_step         p32_l2  5 s      Passes since the marker fix (case V4)
top_one_lane_left           p32_l2  4 s      Passes
top_master_fail_step        p32_l2  4 s      Passes
top_marker_on_swap          p32_l2  4 s      Passes
top_skew_64                 p32_l2  4 s      Passes
top_skew_64_late            p32_l2  4 s      Known issue, cases V6 and V4
top_repair                  p32_l2  6 s      Passes
top_repair_stale            p32_l2  5 s      Passes
top_repair_refused          p32_l2  4 s      Passes
top_repair_timeout          p32_l2  3 s      Passes
top_repair_reserved_commit  p32_l2  5 s      Passes
top_repair_second_failure   p32_l2  14 s     Known issue, case V7
top_lane_count              p32_l2  4 s      Passes (after a bench fix, see below)
top_duplicate_id            p32_l2  5 s      Passes
top_partner_restart         p32_l2  4 s      Known issue, case V4
top_repair_200              p32_l2  569 s    Known issue, case V8 (worst repair 8,786
                                             beats)
top_dark_spare              p32_l2  92 s     Known issue, case V8
top_dark_spare_minus        p32_l2  75 s     Known issue, cases V6 and V8
top_registers               shipped 139 s    Passes
top_lock_time               shipped 1,634 s  Passes
top_all_lanes_skew          shipped 2,453 s  Passes
top_all_lanes_skew_short    shipped          Passes by hand (2,000 s, 206 s of CPU).
                                             Timed out at 1,200 s in a CI run at
                                             that load, so its time-out is 3,600 s
top_ser                     shipped 4,934 s  Passes
top_jitter                  shipped 2,172 s  Passes (a first run, stopped after 69
                                             minutes at a load average near 50, had
                                             printed no figure)
=========================== ======= ======== =========================================

Run times are those of the simulation alone, up to four at a time on a
shared machine. Our own Verilator build of the two-lane top took 10
minutes with two compile jobs, while the flow's simulator command builds
it in about 20 s: a test whose build folder was removed first took 27 s
for build and run together. Every test above that passes (all but the
known issues and the shipped-build tests) is therefore in the ci suite,
where the twenty top-level tests take under two minutes on 8 cores.

The shipped build is built by the same simulator command in about 45 s and
1.2 GB, where a flat Verilator build takes most of an hour. Its tests were
run through ``dv/run_tests.sh long`` on the RTL of commit b566458, four at a
time on a machine whose load average was between 30 and 60. Their times
in the table are the runner's, build included, and are several times those
of an idle machine, where ``top_registers`` took 139 s (94 s of
simulation). The model runs about 34 beats a second there, so a test that
waits for every lane to be clean (about 9,500 beats from reset with
random skew) and then runs 1,000 beats takes about five minutes.
``top_all_lanes_skew_short`` is that test, in the ci suite.

The run fixed these bench errors, each found against the interface
chapter:

* ``top_lane_count`` counted the joining lane as active only four cycles
  after the COMMIT write, but the commit may take effect earlier ("within
  four cycles"), and the lane, still aligned, then leaves unflagged at once.
  The bench now counts it from the write, and the test measures and prints
  the cycles from the write to the first beat with the leaving lane erased.
* ``top_dark_spare`` and ``top_dark_spare_minus`` timed the repair before
  lane 0 had failed, so they printed a negative time. The wait now starts
  once lane 0 stops delivering clean beats, and a remap request is required.
* After a "TVALID high where the partner sent its marker beat" error the
  scoreboard compared that output beat with the next payload beat and
  stayed one beat behind for the rest of the run. It now consumes the beat.
* ``top_repair_second_failure`` leaves no healthy mapped lane in the 2 + 1
  build, so the group may go down, which the interface chapter allows. The
  test now accepts that (case V7 covers what follows).
* After a failure every test reads the lane and group registers and prints
  them, as the bring-up failure report did before.

Case V1: no CDR lock at 26 dB in the P = 32 builds (cleared on fe7ea02)
  Stimulus: ``top_one_lane`` (seed 4, 0 ppm, 26 dB) on e81b598 and f4ade2f,
  and every two-lane test on 606fb38. Seen then: the training state stayed
  at 2 and CDR lock stayed low for 60,000 beats. On fe7ea02 both small
  builds form the group within 8,500 beats in every test above, and
  ``top_lock_time`` run by hand on p32_l2 locks cold in 537 beats at
  +200 ppm.

Case V2: no marker lock once the CDR locks (cleared on f4ade2f)
  Stimulus: ``top_one_lane`` with ``+snr=40`` on e81b598. Seen: CDR lock
  but no marker lock over 60,000 beats. Kept only as a record.

Case V3: an unflagged wrong symbol at 40 dB with LMS running
  Stimulus: ``top_one_lane`` with ``+snr=40 +beats=20000`` (seed 4) on
  f4ade2f. Seen: payload beat 8,462 left with TUSER clear and 1 of its 32
  symbols wrong. Not re-run on fe7ea02, and it has no test file.

Case V4: a lane whose symbols moved stays aligned at the group's marker read
  Stimulus: ``top_phase_jump`` (seed 10, a one-UI jump of lane 0 ramped over
  8 beats), ``top_phase_jump_step`` (seed 11, the same as a step) and
  ``top_partner_restart`` (seed 31, the partner restarts its markers a third
  of a period later with sequence 0x55). Expected: at the group's next
  marker read the lane reads no marker tag with the expected count, so it is
  dropped from alignment, counted in ``CNT_ALIGN_ERR`` and erased from then
  on ("Deskew and the bonding group"). For the ramped jump the fast quality
  detector should erase it even earlier. Seen: lane 0 leaves every beat
  after the jump unflagged and shifted (12,289 failed beats in
  ``top_phase_jump``, every beat after the marker read in the step variant)
  through three marker reads. At the end lane 0 reads ``LANE_STATUS``
  0x086F (aligned, good), ``CNT_BAD_MARKER`` 3, ``CNT_LOCK_LOSS`` 0, and
  ``IRQ_STATUS`` has no alignment drop. After the partner restart the
  output keeps TVALID low at the old marker phase, where the partner sent
  payload, and high on the partner's new marker beats, every lane stays
  aligned with 3 bad markers, and the group never goes down. Suspect: the
  group's marker read in the deskew path, or the marker unit writing a
  marker tag at its locked position when the marker there is bad.
  State after the fix: the marker unit now tags only good markers, so a lane
  whose marker is bad leaves alignment at the group's next marker read and
  is erased from then on. ``top_phase_jump_step`` passes. The ramped jump
  still leaves the lane shifted and unflagged until that marker read (2,910
  beats with seed 10), because the fast quality detector counts only slicer
  errors above half a level spacing, which a decision-directed slicer
  rarely shows, so it does not fire during the ramp. After a partner
  restart the group's cadence follows its old phase, with every lane
  erased, until the group is taken down (the bench now allows that), but
  the first marker beat at the new phase leaves once per lane as unflagged
  payload, because a locked lane does not look for markers away from its
  locked position.

Case V5: a planned switch loses the spare's marker lock
  Stimulus: ``top_planned_switch`` (seed 8). The partner also sends logical
  lane 1 on the spare, the spare aligns with ID 1, and software commits
  map[1] = 2. Expected: hitless, no beat of lane 1 erased ("Active map and
  lane count"). Seen: the commit is accepted (RESULT 0, ``MAP_ACTIVE``
  0xFFFFFF20), and then lane 1 is erased for all 3,011 beats of the rest of
  the run. Physical lane 2 reads ``LANE_STATUS`` 0x1823 (CDR lock, ID 1, no
  marker lock, not aligned), ``CNT_LOCK_LOSS`` 1 and ``CNT_BAD_MARKER`` 1,
  and ``HUNT`` 0. Suspect: the commit path dropping or restarting the marker
  lock of a newly mapped lane (lane manager or marker unit).
  On b566458 ``top_planned_switch_l4`` fails the same way (3,011 beats of
  lane 3 erased). In ``top_repair_200`` and ``top_repair_200_minus``,
  however, 65 planned switches erased no beat. Those wait for one marker
  period after the partner's change before they wait for the spare to be
  aligned with the lane's ID, and the cause of the difference is not yet
  narrowed.

Case V6: a lane's phase walks away at a steady frequency
  Stimulus: ``top_skew_64_late`` (seed 17, 0 ppm, lane 1 64 beats and
  P - 1 symbols late) and ``top_dark_spare_minus`` (seed 33, -200 ppm).
  Expected: no slip at 26 dB, and every lane within 2,048 codes of the
  common phase once F is valid. Seen: in ``top_skew_64_late`` lane 1 leaves
  beats with 1 or 2 wrong symbols from payload beat 11,491 and whole wrong
  beats from 12,699 on, all unflagged (case V4). At the end it sits at
  -688 codes against -47 for lanes 0 and 2, in training state 3, with
  ``DESKEW`` 24 against 88. In ``top_dark_spare_minus`` lane 1 is 2,050
  codes from the common phase at cycle 309,309 and then leaves 13,110
  shifted beats unflagged. Suspect: the clock recovery of a tracking lane
  (``ajr_cdr``) or its interplay with the tap adaptation. Seen on one seed
  each.
  On b566458 ``top_repair_200_plus`` (seed 34, +200 ppm) shows it again.
  After the repair of event 62 moved logical lane 0 onto physical lane 2,
  lane 2 is 2,049 codes from the common phase at cycle 428,671 and 37,000
  codes (580 UI) from lanes 0 and 1 at the end, with 9 bad markers. Lane 2
  is then declared failed, the repair onto lane 1 does not complete
  (``LANE_STATUS`` 0x0907, locked with ID 0 but not aligned) and the output
  is not restored within 40,000 beats, which ends the test at event 63.
  ``top_skew_64_late_l4`` (seed 17) does not show it on the four-lane
  build.

Case V7: with every mapped lane failed, a repair cannot complete
  Stimulus: ``top_repair_second_failure`` (seed 27, 2 + 1 build). Lane 0
  fails, request (0, 0, 2) goes out, the link manager accepts after 3,000
  beats, and lane 1 fails 100 beats after the request. The four-lane
  variant ``top_repair_second_failure_l4`` fails lanes 1 to 3 instead.
  Expected: the group forms from whatever mapped lanes are aligned, and a
  repair never needs another healthy lane to align, so the spare aligns
  with ID 0, the repair completes and logical lane 0 is clean again while
  the other lanes are down. Seen on fe7ea02: the group goes down at cycle
  20,714 (``IRQ_STATUS`` bit 12), the spare locks with ID 0 but is never
  aligned (``LANE_STATUS`` 0x0927), the repair times out (bit 4,
  ``REPAIR_STATUS`` 0x2000), lanes 0 and 2 are held and no second request
  goes out. On b566458 the 2 + 1 test fails the same way: logical lane 0
  has not delivered 200 clean beats by cycle 31,058. On the four-lane build
  with lanes 1 to 3 failed the spare (physical lane 4) locks with ID 0 and
  is never aligned (``LANE_STATUS`` 0x0927), the repair times out and
  lanes 0 and 4 stay held, so no second request follows. The group forms
  again once lanes 1 to 3 return (cycle 82,154), and logical lane 0 stays
  erased on the held lane until the end (cycle 131,481). The unflagged
  symbol seen in that run is case V15.

Case V8: sparse unflagged symbol errors at 26 dB
  Stimulus: ``top_repair_200`` (seed 20, 0 ppm), ``top_dark_spare``
  (seed 32, +200 ppm) and ``top_jitter`` run by hand on p32_l2 (seed 22,
  +200 ppm and 0.2 UIpp). Expected: no unflagged wrong symbol at 26 dB,
  where the floating-point link is error-free (``top_model``). Seen: short
  bursts of beats with 1 to 8 of 32 symbols wrong and TUSER clear: 75 beats
  (230 symbols in 8.8·10^7) in ``top_repair_200``, on the lane that is not
  being repaired (for example lane 1 at payload beats 25,596 to 25,623 and
  250,228 to 250,245), 2 beats in ``top_dark_spare`` (beats 154,131 and
  154,140, lane 0) and 3 in the hand jitter run. Not yet narrowed. Suspect:
  timing recovery on a healthy lane while another lane fails or recovers
  (the master handoff or the common step), since the bursts follow repair
  events.
  On b566458 the randomized event tests show the same. ``top_repair_200``
  (seed 20) left payload beats 25,600 and 25,604 of lane 1 with 1 and 2
  of 32 symbols wrong during the repair of event 3, and beat 394,107 of
  lane 0 with 3 wrong after event 50. ``top_repair_200_minus`` (seed 35)
  left five such beats with 1 to 3 wrong symbols, the first (beat 248,678,
  lane 1) 9,000 beats after a master handoff, three during repairs and the
  last at beat 926,320. ``top_dark_spare_l4`` (seed 32) left beat 137,183
  of lane 3 with 1 of 64 symbols wrong while the spare was dark at
  +200 ppm. ``top_repair_l8`` (seed 18, eight-lane build) left beats 14,977 and 14,981 of lane 6 with 1 and 3 of 32 symbols
  wrong during the repair of lane 0.
  On the merged design the three randomized runs left no wrong symbol, but
  one repair in each took about 13,000 beats (13,110, 13,069 and 13,015).
  A trace of the repair of event 4 at 0 ppm (9,592 beats from the spare's
  lock) showed where the beats went. The spare's clock locked at cycle
  31,803, its failure cleared at 32,262, the request and the accept
  followed at 32,264 and 32,305, and the hunt found the first marker with
  the new ID at 32,911 and confirmed it at 37,006. The lane was good only
  from 37,007, because its held phase and quality alarms ended one cycle
  after the lock rose. The confirming marker was therefore written with the
  good state low, the deskew unit did not join the lane there, and it
  joined at the next marker (41,103). Every repair onto a lane that had
  been taken down lost that marker period. Since the alarms end in the
  cycle the lock rises (design review, case M1), the same repair takes
  5,496 beats. Cut to 40 events, the run at +200 ppm gave a worst repair of
  8,680 beats against 12,776 before, and the run at 0 ppm 8,796 beats,
  where the first 25 events before the fix had already reached 10,990.

Case V9: a mapped lane dead from reset is never declared failed
  Stimulus: ``top_dead_lane`` (seed 41), where physical lane 1 of the 2 + 1
  build has no signal from reset, and ``top_dead_lane_no_lock`` (seed 42),
  where it has signal detect high over noise at 15 times the channel's
  noise, about a signal's level. The bench writes ``ACQ_TIMEOUT`` 5,000
  and sets ``REPAIR_EN``. Expected: lane 1 is declared failed (within
  ``ACQ_TIMEOUT`` of reset in the second test, with ``LANE_STATUS`` bit
  18), request (1, 1, 2) goes out and the lane is repaired. Seen: the write
  to ``ACQ_TIMEOUT`` returns PSLVERR, lane 1 is not failed on ``lm_status``
  10,129 beats after reset (``LANE_STATUS`` 0x0200, training state 1, and
  0x0401, training state 2 without CDR lock), no request goes out and
  logical lane 1 stays erased. In the second test lane 1, hunting on
  noise, is 2,049 codes from the common phase at cycle 7,886 and 2,598 at
  the end, beyond the PHY's 32 UI.

Case V10: a soft reset clears a failed lane under repair
  Stimulus: ``top_soft_reset_failed`` (seed 43). Lane 0 loses its signal,
  request (0, 0, 2) goes out at cycle 9,551 and the accept is due 3,000
  beats later. 300 beats after the request software sets lane 0's
  ``SOFT_RESET`` for 100 beats, and its signal returns. Expected: lane 0
  reads failed on ``lm_status`` in every cycle until the repair ends
  (rule 6 of the repair protocol). Seen: the failed bit falls at cycle
  9,856, in the soft reset. The repair still completes (``MAP_ACTIVE``
  0xFFFFFF12) and no wrong word leaves. Fixed: the interface specification
  now says that ``lm_status.failed`` stays high for a failed lane while the
  lane manager holds it, through the soft reset, and the lane manager
  keeps the bit. The test passes in strict mode.

Case V11: clearing REPAIR_EN leaves the outstanding repair running
  Stimulus: ``top_repair_en_clear`` (seed 44). Request (0, 0, 2) at cycle
  9,554 with the accept due 3,000 beats later, and ``CTRL`` written to
  0x5 500 beats after the request. Expected: no repair outstanding 100
  beats later. Seen: ``REPAIR_STATUS`` 0x2001 at cycle 10,161. The late
  accept is taken and the repair completes with ``REPAIR_EN`` clear
  (``MAP_ACTIVE`` 0xFFFFFF12). No second request and no wrong word.

Case V12: a refused request is raised again at once
  Stimulus: ``top_repair_holdoff`` (seed 45), a link manager that refuses
  after 30 beats and ``REPAIR_HOLDOFF`` written to 2,000. Expected: each
  new request at least 2,000 beats after the refusal was taken. Seen: the
  write returns PSLVERR, and the requests rise at cycles 9,554, 9,586,
  9,618 and 9,650, each 2 beats after the refusal before it.

Case V13: one damaged marker takes a locked lane out of alignment
  Stimulus: ``top_damaged_marker`` (seed 40). The marker of partner beat
  12,388 on physical lane 1 has header symbols 5, 18 and 27 flipped.
  Expected: lane 1 stays aligned and no wrong word leaves. Seen: no wrong
  word, but lane 1 leaves alignment at the group's marker read (cycle
  12,522), ``CNT_BAD_MARKER`` and ``CNT_ALIGN_ERR`` read 1, ``IRQ_STATUS``
  bit 8 is set, and 4,095 beats of logical lane 1 are erased until its next
  good marker.

Case V14: the register block lacks the new registers and field
  Stimulus: ``top_registers_added_l1``, ``_l2`` and ``_l4``. Expected:
  ``HEALTH_CFG`` resets to 0x08040408 with bits 31 to 24 writable, and
  ``REPAIR_HOLDOFF`` (0x0400) and ``ACQ_TIMEOUT`` (0x7530) are read-write
  at 0x05C and 0x060. Seen: ``HEALTH_CFG`` reads 0x00040408 and keeps bits
  31 to 24 at zero, and both new addresses return PSLVERR.

Case V15: an unflagged wrong symbol just after the group forms again
  Stimulus: ``top_repair_second_failure_l4`` (seed 27, four-lane build).
  With lanes 0 to 3 failed and lane 0's repair held after its timeout,
  lanes 1 to 3 get their signal back and the group forms again at cycle
  82,154. Expected: no unflagged wrong symbol. Seen: lane 3 leaves payload
  beat 82,106 at cycle 82,239 with 1 of its 64 symbols wrong and TUSER
  clear. Seen once. It resembles the sparse errors of case V8.

The floating-point receiver's loop tracks 0 and +200 ppm from a zero
integrator, but not -200 ppm, so the model is used only at 0 ppm (the SER
reference).

Case V16: three lanes of the shipped build do not lock at 0 ppm
  Stimulus: ``top_all_lanes_skew_short`` (seed 6, shipped build, 0 ppm,
  every lane skewed up to 64 beats) on the merged design. Expected: every
  lane locks within the cold-lock bound of 30,000 beats and the group
  delivers every lane. Seen: lanes 1, 3 and 6 stay in the timing state
  without clock lock, with an integrator of 0, a sampling phase about
  -0.35 UI from the eye centre and an MSE near 78, from beat 1,600 to beat
  6,600 at least, while the other lanes lock by beat 3,200. The same test
  passed on the design before the last round of changes to clock recovery
  and the timing branch, and ``top_lock_time`` at +200 ppm locks every lane
  of the merged design.

  Cause: the gain-error correction of clock recovery also ran while a lane
  was still acquiring. At a sampling phase far from the eye centre most
  decisions are wrong, so the gain term no longer measures the gain, and
  near -0.35 UI the correction cancelled the detector's pull. A lane that
  starts while F is valid holds its integrator at F, so at 0 ppm and
  without jitter nothing moved it off that point. The timing-loop
  testbench shows it with F valid at 0 ppm, 26 dB and no jitter: from
  start phases of -0.4 to -0.3 UI three of eight runs did not lock within
  120,000 beats, and from -0.25 UI a fourth took 107,684. With 0.2 UIpp of
  jitter the same starts escaped (hand runs at 19.45 dB), which is why the
  timing-loop tests passed. Why every lane of ``top_lock_time`` locks at
  +200 ppm was not examined.

  Fix: the correction is held at zero until the integrator is released,
  when the lane samples near the eye centre. ``timing_zero_ppm_seeded``
  (the runs above, which fail on the design before the fix) now locks in
  451 to 1,179 beats. ``top_all_lanes_skew_short`` passes, with the group
  up at cycle 8,429 and no wrong symbol in 2,560,000, and a hand run of the
  same build with ``+trace=800`` showed all nine lanes clock-locked at its
  first status read (cycle 1,339). Near
  -0.35 UI the detector alone still pulls weakly. ``timing_zero_ppm_cold``
  (cold start at 0 ppm without jitter from -0.45 to -0.3 UI) locks in
  783 to 7,743 beats, because a lane whose first trial ends before it has
  pulled in waits for that trial to come round again. That is within the
  bound and is listed as a known weakness. Hand runs of the same test with
  seeds 7 and 8 also passed with every lane clock-locked at the first
  status read. With seed 8 lane 5 took a false phase alarm about
  170 beats before F became valid, while the common phase still followed
  lane 0 as it pulled in, and every lane ran clean only 13,054 beats after
  bring-up. The same seed on the design before the fix left lanes 0, 2
  and 4 unlocked near -0.35 UI and failed at the watchdog. On 7b47983,
  where the held alarms end as the lock rises, seed 8 still gave lane 5
  that alarm but ran clean 8,958 beats after bring-up. With the common
  phase following an armed lane before F is valid, lane 5 took no alarm
  and locked on its second marker, and every lane ran clean 9,004 beats
  after bring-up (hand runs).

  On d4eb7c5 ``top_ser`` (seed 21, shipped build, 0 ppm, brought up at
  25.68 dB, 6 dB above its measuring point) shows the same. Lanes 4 and 5
  have no CDR lock after 60,000 beats (``LANE_STATUS`` 0x40411, training
  state 2, integrator 0, sampling 0.34 to 0.39 UI from the eye centre, MSE
  76 to 80) and read failed with ``ACQ_TIMEOUT``, and lane 6 has CDR lock
  but no marker lock and reads failed (0x46613). The bring-up fails after
  60,000 beats, and no RTL SER is measured. Its model curve gave SER 1e-4 at
  19.38 dB, as before.
  ``top_all_lanes_skew`` (seed 5, 0 ppm, 26 dB) on d4eb7c5 fails the same
  way on lane 3 (``LANE_STATUS`` 0x40411, sampling 0.34 UI from the eye
  centre, MSE 78), with no unflagged wrong symbol in 6.08·10^7.
  On commit c09d374, with the fix, both pass (section "Runs on c09d374").

Not yet checked
---------------

* Counters, the eye histogram and the MSE register against the model.
* Bank loads by APB while LMS swaps run, and the bank contents against the
  model.
* A spare held dark for more than 320,000 beats at ±200 ppm before a repair.
* The round-trip delay of the timing loop.
* Builds of 3, 5, 6 and 7 lanes, and P = 64 or 16 taps with other lane
  counts. The eight-lane build runs only the register, traffic and repair
  tests.
* A stated tolerance for lanes that are not tracking. The bench bounds
  them by the PHY's 2,048 codes until the interface chapter gives one.
* A check that no lane takes a phase alarm during bring-up in any test but
  ``top_lock_time``. That test reads ``PHASE_ALARM`` of every lane every 256
  beats, but the other tests bring the link up without reading it, and with
  seed 8 of ``top_all_lanes_skew_short`` every lane runs clean within 46
  beats of the same time with and without the rule that the common phase
  follows an armed lane, so a bound on bring-up beats does not tell them
  apart.
