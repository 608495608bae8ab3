Lane adaptation and clock recovery
==================================

Every physical lane runs two slow loops beside its datapath. ``ajr_adapt``
keeps the coefficient banks and adapts them, and ``ajr_cdr`` recovers the
lane's sampling phase. Both are fed by the timing branch (``ajr_slicer``),
which delivers K detector positions per beat, each with a tentative decision
and the decision before it, the two slicer errors, the equalized value and
the signs of the front-end samples under every tap. The slicer's error is
the equalized value minus the expected level, and a set ``x_sign`` bit marks
a negative sample. Everything below is counted in beats, and one beat is one
clock cycle.

Adaptation sequencer
--------------------

Banks and the shadow
~~~~~~~~~~~~~~~~~~~~

The lane holds a shadow register set and two datapath banks. Software and
the LMS write only the shadow. The datapath reads only the banks, through
the bank tag that travels with every beat. A swap copies the shadow into the
idle bank and flips ``active_sel`` at one clock edge, so the new bank and the
new tag appear together and no beat ever sees half a bank.

The shadow keeps every tap and level as an accumulator with 15 fractional
bits below the visible 8-bit value. The fraction starts at one half after
reset and after every software write, so the visible value is the rounded
accumulator. The main tap (tap NUM_PRE) is a constant 64 and ignores writes.
The first pre-cursor (tap NUM_PRE - 1) is written by software only. Taps at
or above NUM_TAPS read zero. After ``rst_n`` both banks and the shadow hold
the default bank: 64 on the main tap, zero elsewhere, α = 154 and the levels
-48, -16, +16 and +48. ``soft_reset`` leaves all of them alone.

Expected levels
~~~~~~~~~~~~~~~

The sixteen expected levels of the shadow are recomputed in two pipeline
stages, products first and then rounding, sums and saturation:

  E[4a + b] = sat9(L[a] + ((α·L[b] + 128) >> 8))

The shift is arithmetic, so halves round up (α = 154 and L[b] = -16 give
-9.625, which rounds to -10). The result is fresh from the second beat after
the last change of α or a visible level, and a swap waits for that. For the
default bank the levels are L[a] + {-29, -10, +10, +29} for b = 0 to 3.

Sign-sign LMS
~~~~~~~~~~~~~

In each beat the LMS forms, from the K positions k,

- for tap j: g_j = Σ sgn(err_k)·sgn(x_jk), where sgn(0) = 0,
- for level a: h_a = Σ sgn(err_k) over the positions decided on level a.

The taps move against the gradient and the levels with it, in units of
2^-s of the visible LSB:

  c_j ← sat(c_j - g_j·2^-s),   L_a ← sat(L_a + h_a·2^-s)

Saturation keeps the visible value within -128 and +127. The shift s is
``LMS_SHIFT``, plus two in the TRACK state of the training sequence.
For example, with the default s = 8 and K = 16 a tap moves at most 1/16 of
its LSB per beat.

The settings of the sequencer (``LMS_EN``, ``LEVEL_EN``, ``LMS_SHIFT``,
``SWAP_INTERVAL``, ``TRAIN_EN`` and the AGC and clock-recovery enables) are
registered where they enter the lane, so a setting written in beat b acts
from beat b + 1. The shift s is registered once more from the shift setting
and the training state, so s in beat t follows the state of beat t - 1. The
software bank port (``SW_OWN``, the shadow writes and ``COMMIT``) is not
delayed.

The gradients of beat t count when, in beat t, ``pd_valid`` is set, the
beat's tag is the active bank and the loop runs. Beats of the previous bank
that are still in the slicer after a swap are discarded. The update lands at
the end of beat t + 1 and is in the shadow from beat t + 2, except that it is
dropped when ``SW_OWN`` or ``soft_reset`` is set in beat t + 1, and a level
update is also dropped in a beat where a swap is due and waits only for the
expected levels. A software write to a register in beat t + 1 wins over the
LMS update of that register.

Swaps
~~~~~

A swap happens at the end of a beat in which all three of these hold:

1. a swap is wanted: ``BANK_CTRL.COMMIT`` in this beat, a commit still
   pending, or an LMS swap due while an adaptation loop runs and ``SW_OWN``
   is clear,
2. at least the swap guard has passed since the previous swap edge, so
   swaps are always ``ajr_swap_guard(CFG)`` beats apart or more (24 beats in
   every build, which covers the FFE and the MLSE with two beats spare),
3. the shadow's expected levels are fresh.

An LMS swap falls due after ``SWAP_INTERVAL`` beats of adaptation without
ownership since the previous swap or since adaptation started. An interval
of zero swaps as often as the guard allows. ``SWAP_PENDING`` reads 1 while a
commit is pending or an LMS swap is due. A commit and an LMS swap that are
due together make one swap. After reset the first swap may happen at once.

Software loads a bank by setting ``SW_OWN``, writing the shadow, writing
``COMMIT``, waiting for ``SWAP_PENDING`` to clear and clearing ``SW_OWN``.
From the beat ``SW_OWN`` is seen, the LMS neither writes the shadow nor
swaps, so a half-written bank can never go live. Writes made without
``SW_OWN`` while the LMS runs can be swapped in at the next LMS swap.

Training sequence
~~~~~~~~~~~~~~~~~

With ``TRAIN_EN`` set the sequencer starts each loop in turn. A loop whose
enable bit is clear is skipped without waiting.

======== =============================================== =====================
State    Loops running (each also needs its enable)      Leaves for
======== =============================================== =====================
IDLE     none                                            AGC in the next beat
AGC      AGC                                             TIMING on agc_settled
TIMING   AGC, clock recovery                             ADAPT on cdr_lock
ADAPT    AGC, clock recovery, tap LMS, level LMS         TIMING on lock loss,
                                                         TRACK after 8,192
                                                         beats
TRACK    as ADAPT, LMS two shifts slower                 TIMING on lock loss
======== =============================================== =====================

With ``TRAIN_EN`` clear the state reads IDLE and each loop follows its own
enable bit. ``soft_reset`` returns the sequence to IDLE and stops the LMS,
and the banks, the shadow and a pending commit are kept.

Clock recovery
--------------

Detector and loop filter
~~~~~~~~~~~~~~~~~~~~~~~~

The Mueller-Muller detector sums over the K positions of a beat

  PD = Σ [err_k·v(d'_k) - err'_k·v(d_k)]

where d and d' are the decision and the previous decision, err and err' their
errors, and v maps the levels to -3, -1, +1 and +3. PD is positive when the
lane samples early, and a higher code samples later.

The total step of a tracking lane in beat n, in units of 2^-16 code, is

  step(n) = clamp(F(n-1) + Ip(n) + 1.5·PD(n)·2^(12-Kp), ±4 codes)

and every other lane takes ``clamp(common_step)``. The factor 1.5 is part of
the detector tree. It puts the default proportional gain halfway between two
shifts, where the jitter target is met. F + Ip is registered a beat ahead,
so the one stage from the slicer's register to the code sums the detector,
adds, clamps and accumulates. The round trip from a code leaving the block
to the first code that responds to it is therefore 5 beats: the PHY's beat,
the front end, two slicer stages and this stage.

The integrator runs one beat behind the detector, off the critical path:

  Ip(n+1) = sat24(Ip(n) + PD(n-1)·2^(15-Ki) - transfer(n))

The detector term counts only once the integrator is released (below), and
``transfer`` is subtracted in every beat the lane tracks, so a movement of F
by the shared unit leaves the lane's total frequency unchanged.

The phase accumulator holds the 6-bit code and 16 fractional bits and wraps
modulo 64 codes. ``pi_code`` is its integer part and ``step`` this beat's
total step. Only ``rst_n`` resets it. It moves in every beat, so a lane in
soft reset, without signal or with clock recovery disabled follows the common
step. The lane tracks from the beat after ``cdr_run`` and signal detect are
both high and ``soft_reset`` is low.

Acquisition
~~~~~~~~~~~

Every start of tracking clears the integrator. With the 1+αD target the
detector's mean over a slipping phase is not zero, and an integrator that
integrates through slips is pulled away from the true frequency until it
hits the step limit. We therefore hold the integrator during acquisition and
let the proportional path pull the phase in:

1. The integrator is held at a trial frequency: F alone when ``freq_valid``
   is set, otherwise F plus 0, +1, -1, +2, -2, +3 and -3 codes per beat in
   turn (±3 codes per beat covers about ±290 ppm).
2. A beat is quiet when fewer than K/8 positions per beat (averaged over
   about 32 beats) show a slicer error above 8, a quarter of the default
   level spacing. After 128 quiet beats in a row the integrator is released.
3. Without F, a trial that has not been released after 1,024 beats is
   replaced by the next one. A released loop that is noisy and unlocked at
   the end of its own 1,024 beats goes back to the next trial.

Trials one code apart captured in every cold-lock run of the testbench. A
lane that starts while F is valid only acquires phase, which is the seeded
start.

Lock detector
~~~~~~~~~~~~~

The detector sum is averaged over about 64 beats. The lane locks after 256
beats in a row with the released loop quiet and the average below
2·``LOCK_THRESH``, and it loses lock after 16 beats in a row with the average
above 4·``LOCK_THRESH`` or a large-error rate of twice the quiet limit. Lock
is cleared whenever the lane stops tracking. A seeded lane therefore locks at
the earliest about 55 + 128 + 256 beats, about 440, after it starts (the
first term is the large-error average decaying from its reset value, with its
decay rounded up so that it falls back to zero). A cold lane
adds one 1,024-beat trial for every trial that does not capture.

Settings
--------

================ ====== ============================================================
Field            Reset  Meaning
================ ====== ============================================================
CDR_CFG.KP       4      Proportional term 1.5·PD·2^(12-KP) step LSB (2^-16 code)
CDR_CFG.KI       10     Integral term PD·2^(15-KI) step LSB per beat
CDR_CFG.LOCK     16     Lock below 2·LOCK, loss above 4·LOCK, of the averaged PD
ADAPT_CFG.SHIFT  11     LMS step 2^-SHIFT of a tap or level LSB per unit gradient
ADAPT_CFG.SWAP   256    Beats of adaptation between LMS swaps
================ ====== ============================================================

At the default channel of the timing testbench the proportional gain seen in
the round-trip measurement is 0.10 to 0.17 codes per code of phase error,
and the integral gain about a twelfth of that per beat. These defaults sit a
factor of two from instability: with KI = 9 the lane does not lock and with
KP = 5 it slips, while KP = 3 gives 0.055 UI and KI = 11 gives 0.018 UI
(timing_jitter settings, 25 dB). A channel whose detector gain differs much
from the default one needs the gains retuned.

Timing
------

The detector tree of ``ajr_cdr`` was rebuilt as one flat sum of ±3·v·err
terms after a first synthesis missed the period by 0.15 ns there. The
figures of both units inside a whole lane are in the chapter "Synthesis and
timing of one lane".

Timing-loop testbench
---------------------

The testbench in dv/timing runs one lane's front end, adaptation sequencer
(holding a fixed bank), slicer and clock recovery against a C++ model of the
partner, channel and PHY. The model follows the PHY contract of the
interface specification: sample k of the word delivered in beat b + 1 is
taken at (P·(b + 1) + k + Φ(b)/64)·Tref, the partner's symbols arrive every
Tref/(1 + δ) with a sinusoidal jitter added to their timing, and Φ is the
running sum of the code steps read in -32 to +31. The pulse is the 1+0.6D
target with small extra cursors (-0.04 before the main one, 0.07, -0.03 and
0.02 after the second), each shaped as a raised cosine with a roll-off of
0.5. Gaussian noise is added before a 7-bit ADC at 8 LSB per level unit. The
harness loads a least-squares FFE for this channel through the shadow and a
commit, and sets the AGC target to the mean absolute sample.

The phase error is the partner's symbol position of the mid-beat sample
minus its locked mean, and a cycle slip is a change of the nearest symbol
index. Noise of 0.15 level units RMS gives an SNR at the ADC of about 25 dB,
and 0.25 level units about 20 dB.

============================== =================================== ============ ==============
Measurement                    Condition                           Target       Measured
============================== =================================== ============ ==============
RMS phase error and slips      ±200 ppm, 0.2 UIpp at 2 MHz, 25 dB, < 0.02 UI,   0.0159 to
(make test, timing_jitter)     2 runs of 3.2·10^6 symbols          no slip      0.0161 UI, 0
RMS phase error and slips      as above, 4 runs of 10^7 symbols    < 0.02 UI,   0.0159 to
(make test-long,                                                   no slip      0.0164 UI, 0
timing_jitter_long)
RMS phase error and slips      as above at 20 dB, 2 runs of 10^7   < 0.02 UI,   0.0222 UI, 0
(make test-long,               symbols                             no slip      (missed)
timing_jitter_low_snr)
Cold lock (make test,          ±200 ppm, jitter, 25 dB, 2 runs     30,000 beats 3,645 to 4,680
timing_cold_lock)                                                               beats
Cold lock (make test-long,     as above, 8 runs                    30,000 beats 3,636 to 4,891
timing_cold_lock_long)                                                          beats
Seeded lock (make test,        F exact, start phases 0 to 7/8 UI   3,000 beats  459 to 586
timing_seeded_lock)                                                             beats
Round trip (make test,         phase step of ±4 codes after lock   5 beats      5 beats
timing_round_trip)
============================== =================================== ============ ==============

The 20 dB run misses the target and is listed as a known issue. Without
jitter the same noise alone gives most of that error, so the detector noise
rather than the jitter sets the figure at that SNR.

The round trip is measured with two identical lanes driven by the same
channel, where the PHY of one adds 4 codes to the code that leaves in beat
b0. The first beat in which their ``step`` outputs differ is b0 + 5. The
integer codes follow in that beat or up to two beats later, as the
difference accumulates in the fraction.

The cold-lock runs also check that a soft reset in mid-traffic moves the code
by exactly the common step, and that the lane locks again after the soft
reset and after ``rst_n`` in mid-traffic, with no code step above 4 codes
outside reset. The lock times count from the release of ``rst_n`` for a cold
start (AGC settling included) and from the first tracking beat for a seeded
one.

Unit tests
----------

dv/cdr checks ``ajr_cdr`` beat by beat against a model of the equations
above, for K = 16 and K = 8: the clamp on random inputs (common steps far
outside the limit included), the accumulator through soft resets and a
``rst_n`` in mid-traffic, the common step of lanes that do not track, the
transfer subtraction, the cleared integrator of a seeded start, the hold at F
during the quiet wait, the trial sequence of a cold start that never
captures, and the lock and loss times.

dv/adapt checks ``ajr_adapt`` against a model of the shadow and the training
sequence in the shipped build and at P = 32 with 8 taps and P = 64 with 16
taps: every shadow register in every beat under random LMS traffic, software
writes (some in the same beat as an LMS update of the same register),
ownership, commits, soft resets and a ``rst_n`` in mid-traffic. At every swap
the new bank must equal the shadow of the beat before and its expected
levels the formula above, the other bank must not change, a pending commit
must swap in the first beat that the guard and fresh levels allow, and no
swap may happen under ``SW_OWN`` but its own commit. A queue of beats in
flight checks that no bank changes while a beat tagged with it can still be
in the FFE or the MLSE. The model reads one internal signal, the swap-due
condition that drops level updates.

Both models were written by the designer of the units from this chapter, so
they are not independent of the RTL's author.
