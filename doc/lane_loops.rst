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
For example, with s = 8 and K = 16 a tap moves at most 1/16 of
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
   swaps are always ``ajr_swap_guard(CFG)`` beats apart or more (40 beats in
   every build with the default detector, which covers the FFE's 2 beats
   and the MLSE's 36 with two beats spare),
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

``COMMIT`` and ``SW_OWN`` reach the sequencer without a register, so a
commit whose transfer completes at edge e swaps at e when the guard has
passed and the levels are fresh. The swap edge is also the edge at which the
front end takes in the ADC word that becomes the first one equalized with
the new bank: the FFE's product stage multiplies that word one cycle later,
with the bank that ``active_sel`` then selects. The FFE's beat reaches
NUM_PRE symbols back into the word before, so the last NUM_PRE symbols of
that word (three in the default build) are equalized with the new bank
too. The interface
specification gives the conditions under which this edge is fixed
("Coefficient banks").

For example, with P = 32 and a marker that starts at symbol 0 of ADC word
m, a commit completing at the edge that takes in word m swaps the banks for
the marker's whole header, and one completing an edge later leaves symbols
0 to 28 of the header on the old bank and symbols 29 to 31 on the new one.
Both are correct, since each symbol is detected with the bank of its own
equalizer beat. The lane counts these cases in
three cover points. A marker beat of a locked lane (``beat_marker``) leaves
the marker unit 42 beats after the ADC word that holds the marker's first
symbol (front end 1, FFE 2, MLSE 36, marker unit 3), or 43 when the marker
starts within the first NUM_PRE + MLSE_OVERLAP symbols of the word, so the
cover logic looks that far back in a history of swap edges:

=========================== ================================================
Cover point                 First ADC word of the new bank
=========================== ================================================
c_swap_word_before_marker   the word before the one that holds the marker's
                            first symbol
c_swap_on_marker_word       the word that holds the marker's first symbol
c_swap_word_after_marker    the word after it
=========================== ================================================

In ``top_marker_on_swap`` (seed 15, 2 + 1 build), the five swaps that the
test aims at -2 to +2 words from the marker's first word took effect on
exactly those words, and the three middle ones met the three points in that
order. This was read from a copy of the lane with the points' conditions
printed, because the covered build of the runner counts lines and branches
only. Every marker of that run started at symbol 11, so the 43-beat case
was not exercised.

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
ADAPT    AGC two shifts slower, clock recovery, tap LMS, TIMING on lock loss,
         level LMS                                       TRACK after 8,192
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
lane samples early, and a higher code samples later. The decisions come from
whichever of the timing branch's three pulse models fits the signal best
(the target, or the target as it is seen a quarter UI early or late), and
the errors are always taken against the target's levels (chapter "Lane front
end, equalizer, timing branch and eye histogram", section "Timing branch").

With the 1+αD target this detector also responds to the signal amplitude. A
signal g times the slicer levels L gives it a mean of (g - 1)·α·L·E[a²] per
position whatever the phase, so every movement of the AGC gain pulls the
phase. The gain term G = Σ v(d_k)·err_k has the mean (g - 1)·L·E[a²] and
almost no dependence on the phase, so we subtract

  C(n) = clamp((154·G(n - 1)) >> 8, ±4·K)

from the detector, where 154/256 is the default α. The correction runs one
beat behind the detector, because the gain error moves over tens of beats,
and it never enters the loop stage: the proportional path takes it through
F + Ip and the integral path through the registered detector. For example, a
gain 8% low at P = 32 gives PD a mean of about -30 per beat, which without the
correction moved the phase by 0.1 UI and, with the decision errors that
followed, slipped a lane (case V6 of the verification chapter).

The limit is 64 per 16 positions, about twice the correction of the default
channel at the lock point (-24 to -30). Far early of the eye centre the
early model keeps the decisions right, and G then measures the fall of the
main cursor (from about 0.95 to 0.78 of a level at -0.25 UI), several times
the limit. Without the limit C added that to the pull of a quarter-UI
excursion, and the integrator took up so much frequency that the lane
overshot the step back and slipped. In hand runs of
``timing_step_quarter_p32`` at 19.45 dB, 4 of 8 steps lost lock and 3
slipped without the limit, and a limit of 128 per 16 positions still let one
step slip. A gain error of the AGC that needs more than the limit is
corrected only in part. The 8% low gain of the example above adds about -60
per 16 positions to the lock point's -30, so about 26 are left, which moves
the lock point by about one code.

The correction is held at zero until the integrator is released (see
Acquisition below), so C and Cp are zero while the lane searches. Far from
the eye centre most decisions are wrong and G no longer measures the gain.
Near -0.35 UI the correction then cancels the detector, and a lane that
started there with F exact and no jitter to move it stayed there with a
large MSE (case V16 of the verification chapter). Once the loop is released
the lane samples near the eye centre and the decisions are right.

The gains count per 16 positions, so the loop gain is the same for every K
(a power of two up to 512, folded into the shifts). The total step of a tracking lane
in beat n, in units of 2^-16 code, is

  step(n) = clamp(F(n-1) + Ip(n-1) - Cp(n) + (16/K)·PD(n)·2^(12-KP), ±4 codes)

where Cp is the correction scaled like the proportional term and held within
8 codes (zero before release). KP above 7 acts as 7. Every other lane takes the common step plus its steering term
(below), through the same clamp. F + Ip - Cp is registered a beat ahead from
registers only, so the one stage from the slicer's register to the code sums
the detector, adds, clamps and accumulates. The round trip from a code
leaving the block to the first code that responds to it is therefore 5
beats: the PHY's beat, three slicer stages (the first beside the front end's
input stage) and this stage.

The integrator runs one beat behind the detector, off the critical path:

  Ip(n+1) = sat24(Ip(n) + (16/K)·clamp(PD(n-1) - C(n-1), ±16·K)·2^(14-KI) - transfer(n))

The limit is 256 per 16 positions. Near the lock point the mean detector
stays well inside it, but single beats can reach it, most often at K = 8,
where the detector sums the fewest positions. Far
from the eye centre the pulse models keep the detector pulling at up to 400
per 16 positions, and without the limit a quarter-UI step gave the
integrator enough frequency to carry the lane about a quarter UI past the
centre, where the large-error average took its lock down (5 of 8 steps in
``timing_step_quarter_p160``). The lock detector averages the corrected
detector without the limit. The detector term counts only once the
integrator is released (below), and ``transfer`` is subtracted in every beat
the lane tracks. F and Ip are both
registers that the transfer moves at the same edge, so their sum, and the
lane's total frequency, does not change.

The phase accumulator holds the 6-bit code and 16 fractional bits and wraps
modulo 64 codes. ``pi_code`` is its integer part and ``step`` this beat's
total step. Only ``rst_n`` resets it. It moves in every beat. The lane
tracks from the beat after ``cdr_run`` and signal detect are both high,
``soft_reset`` is low and the lane is not recentring. ``KP``, ``KI`` and
``LOCK`` are registered at the unit's inputs, so a write takes effect one
beat later.

Distance from the common phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane keeps its distance D from the common phase, the lane's phase
minus the reference phase of the frequency unit. Both start at zero at
``rst_n``, and in every beat D adds the lane's step and subtracts the common
step of the same edge, so it is exact and one beat late. It saturates at
±2^17 codes.

While F is valid, a lane that does not track (signal detect low, soft
reset, clock recovery disabled) moves by the common step plus a steering
term of -D/8, at most one code per beat and registered, so it returns to the
common phase at up to one code per beat and then sits on it (D between 0 and
7 units of 2^-16 code), moving by exactly the common step. A lane that stops
tracking 2,000 codes away is back within a code of the common phase after
about 2,050 beats.

A tracking lane whose D passes ±1,536 codes (24 UI) while F is valid stops
tracking and recentres: it is steered as above until D is within ±32 codes,
and then starts again as a seeded start. Its lock drops, so the health
monitor fails it and the lane manager repairs it. Every lane therefore stays
within 1,536 codes plus the few codes of the steps in flight of the common
phase once F is valid.

Before F is valid the common phase follows a lane that may still be
acquiring (a tracking lane, see the frequency sharing rules), so neither
steering nor recentring applies, and a lane that does not track moves by
exactly the common step.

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
4. A loss of CDR lock goes back to step 1 in the beat the lock drops. With
   F valid the integrator is held at F alone. Without F it is held at its
   value in the last beat in which the lane was locked and the averaged
   detector was below the lock threshold, for one trial of 1,024 beats, and
   the trials of step 3 follow if that trial is not released.

Trials one code apart captured in every cold-lock run of the testbench. A
lane that starts while F is valid only acquires phase, which is the seeded
start. F + Ip follows a trial change one beat later.

The lock-loss rule came in when the detector's stable range ended 0.22 UI
early of the lock point (see the S-curve below, which now reaches -0.34 UI
or further). A lane pushed past the range sees a mean
detector of the wrong sign, and an integrator that kept running on it until
the end of its trial walked the lane by up to 24 UI, where the recentring
guard stopped it (case V18 of the review). With the frequency held, the
proportional path alone moves the lane to the nearest stable point, which is
less than one UI away. Only the drift of the integrator between the step and
the lock loss (about 20 beats) is lost, and with F valid not even that.

At 0 ppm only the first trial is right, and near -0.35 UI, the early edge
of the S-curve, the detector pulls weakly. A seeded lane that starts there
took up to 1,981 beats to lock in hand runs at 26 to 35 dB without jitter
(1,918 in ``timing_zero_ppm_seeded``), and a cold lane whose first trial
ends before it has pulled in waits 7,168 beats for that trial to come round
again. Before the pulse models that happened in ``timing_zero_ppm_cold``
(7,743 beats), and with them its four runs locked within 802 beats.

Lock detector
~~~~~~~~~~~~~

The corrected detector sum is averaged over about 64 beats. The lane locks
after 256 beats in a row with the released loop quiet and the average below
2·``LOCK`` per 16 positions, and it loses lock after 16 beats in a row with
the average above 4·``LOCK`` per 16 positions or a large-error rate of twice
the quiet limit. Lock is cleared whenever the lane stops tracking. A seeded
lane therefore locks at the earliest about 55 + 128 + 256 beats, about 440,
after it starts (the first term is the large-error average decaying from its
reset value, with its decay rounded up so that it falls back to zero). A
cold lane adds one 1,024-beat trial for every trial that does not capture.

Settings
--------

================ ====== ============================================================
Field            Reset  Meaning
================ ====== ============================================================
CDR_CFG.KP       4      Proportional term (16/K)·PD·2^(12-KP) step LSB (2^-16 code),
                        KP above 7 acting as 7
CDR_CFG.KI       10     Integral term (16/K)·PD·2^(14-KI) step LSB per beat
CDR_CFG.LOCK     16     Lock below 2·LOCK, loss above 4·LOCK, of the averaged PD
                        per 16 positions
ADAPT_CFG.SHIFT  11     LMS step 2^-SHIFT of a tap or level LSB per unit gradient
ADAPT_CFG.SWAP   256    Beats of adaptation between LMS swaps
================ ====== ============================================================

Loop gain and margin
~~~~~~~~~~~~~~~~~~~~

The detector gain per position is about the same on the channels of both
testbenches (the timing-loop testbench at P = 160 and K = 16, and the
top-level bench at P = 32 and K = 8): the top-level lanes rang at the period
that the loop model gives for the same gain per position. With the gains per
16 positions the defaults give both the same loop, about 0.10 codes per code
of phase error in the proportional path and 1/16 of that per beat in the
integral path. The previous defaults had 1.5 times the proportional and
twice the integral gain, which left about 20 degrees of phase margin and a
gain margin under two, so the loop rang at about 70 beats and doubled the
detector noise.

The margins were measured with the timing-loop testbench
(``timing_jitter`` settings, 25 dB, ±200 ppm, 2 runs of 20,000 beats),
setting KP and KI by plusarg:

============================ ========== ================================
Gains                        KP, KI     RMS phase error, slips
============================ ========== ================================
Default                      4, 10      0.0165 to 0.0167 UI, none
Twice both                   3, 9       0.0271 to 0.0278 UI, none
Four times both              2, 8       0.26 UI with 583 slips in the
                                        first run
Twice the proportional gain  3, 10      0.0185 to 0.0187 UI, none (before
                                        the gain-error correction)
Twice the integral gain      4, 9       0.025 to 0.027 UI, none (before
                                        the correction)
Half the proportional gain   5, 10      0.026 to 0.027 UI, none (before
                                        the correction)
============================ ========== ================================

On the top-level bench (P = 32, K = 8, 26 dB, 0 ppm, the setup of
``top_skew_64_late`` with CDR_CFG written after bring-up) the default gains
give 0.014 to 0.015 UI RMS, twice both gains 0.036 to 0.039 UI with no slip,
and four times both gains slip from the start. So on both channels the
defaults are stable with every gain doubled and become unstable between
twice and four times, which the loop model (a 5-beat round trip)
puts at about three times. Half of both gains (KP 5, KI 11) did not capture
a cold start from trials one code apart under the test's jitter (measured
before the correction), so that setting is for seeded lanes only.

A channel whose detector gain differs from these sets the gains in
software. The detector gain per position is 80·(p'(-T) - p'(T)) per UI for
an equalized pulse p with the main cursor at 1 (in level units, at 16 LSB
per level unit). Software computes it from the same channel estimate that
gives the FFE taps, and for a gain r times that of the default channels it
sets KP = 4 + round(log2 r) and KI = KP + 6, which keeps the loop the same
within a factor of √2.

Timing
------

The loop stage reduces the detector's parts by hand to two carry-save rows,
two bits wider than the detector sum, and everything else in the stage reads
these rows. The phase is the accumulator plus F + Ip plus the two rows
shifted left by the proportional shift, in one carry chain, and the step is
the same sum without the accumulator. The accumulator and F + Ip are added
first, as both are registers, so the rows meet their sum in one carry-save
level. This is exact because at least
KP_LEFT - KP_MAX low bits of a shifted row are zero, so the bits that the
rows lose at the top fall off the accumulator anyway. Only three bits of the
shift are variable, which is why KP stops at 7. The clamp compares the
detector sum with the room that F + Ip leaves below each limit, scaled down
by the same shift. The room is registered a beat ahead and held to just
outside the range of the detector sum, and each compare is the sign of the
two rows plus the room, found as a compare of the low bits with no carry
chain of its own. The integral path takes the gain correction off the rows
in one sum, and the integral term is shifted by KI in that registered
stage, from the setting as it enters. It is the same term as before, when
the registered sum was shifted by the registered setting in the
integrator's own stage. F + Ip is one sum of registers.

Three inputs come from other units late in the beat: ``transfer`` and
``freq`` from the frequency unit and ``common_step``. Each passes through
one short sum. The integral term is registered as zero in every beat that
the integrator does not take it (before the release, or without a detector
beat), so the integrator adds two registers first, and
``transfer``, which the frequency unit never lets exceed 1/256 code
(256 LSB), enters only the low ten bits. The carry out of those bits and
the transfer's sign then pick the upper bits from the partial sum, the
partial sum plus one or the partial sum minus one. Saturation is decided
from the partial sum alone when it is more than the transfer limit from
either end, and otherwise from a 12-bit compare of its distance to the limit
with the transfer. ``freq`` enters F + Ip and the three rooms of the clamp
as the last operand of one sum each. An idle lane compares ``common_step``
with the limits less the registered steering term instead of with the sum
of the two. All of this gives the same results as the plain sums, which the
unit test checks beat by beat, with the integrator held at both limits
under transfers of ±256. This version of the unit has not been synthesized
yet, so its slack is not known, and the figures below are of the earlier
versions.

One tree instead of three (the detector sum, the phase and the step each
had their own, over all 6·K parts) halves the unit's cells and cuts the load
on the detector's bits, which in the lane also feed the adaptation unit and
the health monitor. Slack before repair in the shipped build is in the
chapter "Synthesis, timing and layout".

Synthesized alone at the slow corner (``make synth SYNTH_TOP=ajr_cdr
SYNTH_KEEP= SYNTH_SCRIPT=tools/synth_units.tcl``, every input with the 1.0 ns
input delay of the project's constraints):

=============================== ======= ============ ============== =====================
Version                         Cells   Slack before Slack by       Worst path
                                        repair (ps)  layout
                                                     estimate (ps)
=============================== ======= ============ ============== =====================
Shift after the detector sum,   4,344   -76          +39            ``pd`` to ``phase``
clamp on the total
Clamp against the registered    4,602   -110         +30            ``pd`` to ``phase``
room
Errors shifted before the tree, 8,674   +33          +44            ``pd`` to ``phase``
three-bit shift, two trees
=============================== ======= ============ ============== =====================

These are the versions before the carry-save rows, and in the last of them
the trees cost about 4,100 cells.
A run of the same structure one change earlier (only a reset value differed)
gave +23 ps, with the integrator's path from ``transfer`` worst. That input
is a combinational output of the frequency unit and gets the full input
delay here. The lane-level figures in the chapter "Synthesis and timing of
one lane" predate this structure.

Timing-loop testbench
---------------------

The testbench in dv/timing runs one lane's front end, adaptation sequencer,
slicer and clock recovery against a C++ model of the partner, channel and
PHY. It is built at P = 160 (K = 32) unless a test builds it at P = 64
(K = 16) or P = 32 (K = 8) and passes the same P to the harness, which
checks it against the build. The model follows the PHY contract of the
interface specification:
sample k of the word delivered in beat b + 1 is taken at
(P·(b + 1) + k + Φ(b)/64)·Tref, the partner's symbols arrive every
Tref/(1 + δ) with a sinusoidal jitter added to their timing, and Φ is the
running sum of the code steps read in -32 to +31. The channel is the
reference channel of the verification plan (the 1+0.6D target with three
pre-cursors and eight post-cursors of residual ISI), each cursor shaped as a
raised cosine with a roll-off of 0.5. Gaussian noise is added before a 7-bit
ADC at 8 LSB per level unit, and the SNR is E[a²]/σ² with E[a²] = 5, as in
the verification plan. The harness loads a least-squares FFE for this
channel through the shadow and a commit, and sets the AGC target to the mean
absolute sample. Unless a test turns LMS on, the sequencer holds that bank.
``+channel=short`` selects the shorter channel of earlier runs (-0.04 before
the main cursor, 0.07, -0.03 and 0.02 after the second), and ``+noise``
sets the noise in level units directly.

The phase error is the partner's symbol position of the mid-beat sample
minus its locked mean, and a cycle slip is a change of the nearest symbol
index.

Operating point
~~~~~~~~~~~~~~~

The link runs at the SNR where the detector's symbol error rate is 1e-4 on
the reference channel, so that is where the jitter target is measured. The
model's floating-point receiver (12 taps, the MLSE of the design) reaches
SER 1e-4 at 19.45 dB: its curve, printed by ``top_ser`` (seed 21, run on the
2-lane build), gives 2.6e-4 at 19.0 dB and 9.1e-5 at 19.5 dB. The union
bound for an ideally equalized 1+0.6D signal reaches 1e-4 at 17.65 dB
(``top_model``). The 1.8 dB between the two is what the FFE's noise
enhancement, the residual ISI and the receiver's own timing and adaptation
cost. Every loop figure below is at 19.45 dB unless
it says 25 dB.

The loop runs at the register reset values, KP = 4 and KI = 10, which
clock recovery scales per 16 positions, so they give the same loop at
K = 32 as at K = 16.

Figures
~~~~~~~

================================ =================================== ============ ==================
Measurement                      Condition                           Target       Measured
================================ =================================== ============ ==================
RMS phase error and slips        ±200 ppm, 0.2 UIpp at 2 MHz,        < 0.02 UI,   0.0181 to 0.0184
(make test-long,                 19.45 dB, 4 runs of 10^7 symbols    no slip      UI, no slip
timing_jitter_low_snr)
RMS phase error and slips        as above at 25 dB                   < 0.02 UI,   0.0158 to 0.0165
(make test-long,                                                     no slip      UI, no slip
timing_jitter_long)
RMS phase error and slips        25 dB, 2 runs of 3.2·10^6 symbols   < 0.02 UI,   0.0159 to 0.0161
(make test, timing_jitter)                                           no slip      UI, no slip
Cold lock (make test-long,       ±200 ppm, jitter, 19.45 dB, 8 runs  30,000 beats 3,654 to 4,802
timing_cold_lock_long)                                                            beats
Cold lock (make test,            as above, 2 runs                    30,000 beats 3,651 to 4,795
timing_cold_lock)                                                                 beats
Seeded lock (make test,          F exact, start phases 0 to 7/8 UI,  3,000 beats  468 to 496 beats
timing_seeded_lock)              19.45 dB
Seeded lock at 0 ppm (make test, F exact, start phases -0.5 to -0.15  3,000 beats  451 to 1,918 beats
timing_zero_ppm_seeded)          UI, no jitter, 26 dB, 8 runs
Cold lock at 0 ppm (make test,   start phases -0.45 to -0.3 UI, no   30,000 beats 613 to 802 beats
timing_zero_ppm_cold)            jitter, 26 dB, 4 runs
Round trip (make test,           phase step of ±4 codes after lock,  5 beats      5 beats
timing_round_trip)               25 dB
================================ =================================== ============ ==================

The table gives the runs on the design with the timing branch's pulse
models and the two limits of clock recovery (the long runs of
``timing_jitter_low_snr``, ``timing_jitter_long`` and
``timing_cold_lock_long`` and the ci runs). Against the runs before those
changes the RMS phase errors moved by at most 0.0002 UI, the 0 ppm cold
lock no longer waits for a second trial (783 to 7,743 beats before), and one
0 ppm seeded start took 1,918 beats (1,179 at most before), still within
the 3,000-beat target.

The same gain settings at K = 16 (a hand build of the testbench with K set
to 16 in the package, 2 runs of 3.2·10^6 symbols at 19.45 dB with seed 21)
gave 0.0235 UI, against 0.0183 UI for the same runs at K = 32, so the doubled
detector takes about a fifth off the phase error. Hand runs at K = 32 split the 0.0183 UI of those settings into
its parts: without noise (``+snr=60``) 0.0123 UI remain, from the jitter,
the PI quantization (0.0045 UI alone) and the pattern noise of the residual
ISI, and without jitter (``+sj_ui_pp=0``) 0.0157 UI remain. Noise on the
detector is still the largest part at the operating point.

The round trip is measured with two identical lanes driven by the same
channel, where the PHY of one adds 4 codes to the code that leaves in beat
b0. The first beat in which their ``step`` outputs differ is b0 + 5. The
integer codes follow in that beat or up to two beats later, as the
difference accumulates in the fraction.

The cold-lock runs also check that a soft reset in mid-traffic moves the code
by exactly the common step (F is not valid there, so no steering applies), and that the lane locks again after the soft
reset and after ``rst_n`` in mid-traffic, with no code step above 4 codes
outside reset. The lock times count from the release of ``rst_n`` for a cold
start (AGC settling included) and from the first tracking beat for a seeded
one.

Detector S-curve
~~~~~~~~~~~~~~~~

``timing_scurve_p32``, ``_p64`` and ``_p160`` (make test) measure the mean
pull of the detector against a static phase offset. The lane locks with F
exact at 0 ppm and without jitter, and the PHY phase averaged over 2,000
beats is the lock point. The harness then opens the loop. The PHY holds the
lock point plus an offset, for each of the 64 offsets of one UI in turn, and
the detector sum that the testbench forms from the K positions is averaged
over 400 beats at each offset, after 16 beats for the pipeline. A positive
offset samples later. The mean is given per 16 positions, as the gains
count, and it is restoring where it is positive on the early side and
negative on the late side. The test fails when the lane does not lock or
the mean is not restoring two codes either side of the lock point.

======== ======== ============= ============ ============ ============ ==============
P (K)    SNR (dB) Lock point    Detector     Early edge   Late side    Peak mean,
                  (UI from the  zero (codes  (UI)                      early and late
                  main cursor)  from lock)
======== ======== ============= ============ ============ ============ ==============
160 (32) 19.45    +0.002        -0.90        -0.343       no reversal  +307, -370
160 (32) 26       +0.001        -0.91        -0.343       no reversal  +344, -394
64 (16)  19.45    +0.000        -0.88        -0.373       no reversal  +304, -359
64 (16)  26       +0.001        -0.93        -0.479       no reversal  +345, -384
32 (8)   19.45    -0.001        -0.79        -0.344       no reversal  +285, -341
32 (8)   26       +0.001        -0.87        -0.370       no reversal  +328, -373
======== ======== ============= ============ ============ ============ ==============

The lane samples within 0.002 UI of the main cursor's peak. The detector
itself crosses zero about one code early of the lock point, because the loop
balances it against the gain-error correction, whose mean is -24 to -28 per
16 positions here. The early edge is the interpolated first reversal below
the lock point, and on the late side the mean stays negative up to the end
of the half UI measured (+0.48 UI). The pull is at least 100 per 16
positions (about 0.4 codes per beat at the default KP) from 6 to 19 codes
early at every P and SNR, and at least 94 from 6 codes late to the end of the
late side. So the stable range runs from -0.34 to -0.48 UI to past +0.48 UI
around the lock point. A lane early of the early edge is pushed out through
the half UI and then pulled in on the next symbol, one UI away.

Why the earlier curve reversed
''''''''''''''''''''''''''''''

With the target's levels alone the curve reversed 0.21 to 0.22 UI early of
the lock point at every K and SNR (case V18 of the design review), and past
+0.25 UI late it kept only a weak negative mean of -15 to -65 per 16
positions. Traces of two quarter-UI steps that lost lock, in a copy of the
testbench at P = 32, showed that the weak pull was the whole problem. The
lane sat 0.2 to 0.37 UI off for about 55 beats with a detector mean near
zero, until the large-error average passed its limit and the lock
dropped.

The cause is the tentative decisions. The equalized pulse of the reference
channel at -0.25 UI is about 0.78 on the main cursor and 0.79 on the first
post-cursor. A floating-point model of the timing branch, outside the
repository, made about 31% of the decisions wrong there with the target's
levels, against 1.2% at the lock point, and a full Viterbi search on the
target's trellis still made 28% wrong. With the partner's own symbols in
place of the decisions the same detector and errors gave a pull that rose
steadily to beyond -0.45 UI. No decision rule that assumes the target can
therefore be right there, and the errors of the wrong decisions correlate
with the previous symbol in just the way that cancels the post-cursor half.
A change of the detector's form or positions alone would not have helped,
since every K gave the same curve and the run with the partner's symbols
used the same form.

So the timing branch now decides with three pulse models, the target and the
target as it is seen a quarter UI early and late, and takes each beat's
decisions from the model that fitted the recent beats best. The errors stay
against the target's levels, so the detector, the LMS and the health monitor
see the same quantities as before. Only the decisions differ, and the early
edge moved from -0.22 UI to -0.34 to -0.48 UI, with the late side now
pulling at 94 per 16 positions or more all the way to +0.48 UI. A copy of
the testbench that printed the choice at P = 32 and 19.45 dB showed only the
target chosen from 5 codes early to 2 codes late, mostly the early model
from 8 to 19 codes early, mostly the late model from 6 to 20 codes late, and
the late model in about half the beats beyond that.

Quarter-UI phase step
~~~~~~~~~~~~~~~~~~~~~

``timing_step_quarter_p32``, ``_p64`` and ``_p160``, each at 19.45 dB and
with the suffix ``_26db`` at 26 dB (make test), lock a lane with F exact at
±200 ppm and 0.2 UIpp of 2 MHz jitter. They step the partner's phase by
+0.25 UI, so that the lane samples 16 codes late, and 6,000 beats later
back by -0.25 UI. CDR lock must never drop, no symbol may slip, and the lane
must return to within 0.05 UI of its position before the steps. Each test
makes four runs of two steps, and all six pass:

================================== ========== ========== ============= ==========
Test                               Lock drops Slips      Largest error Back within
                                   (8 steps)  (8 steps)  after a step  0.03 UI
                                                         (UI)          (beats)
================================== ========== ========== ============= ==========
``timing_step_quarter_p32``        0          0          0.233 to      64 to 69
                                                         0.313
``timing_step_quarter_p32_26db``   0          0          0.237 to      64 to 75
                                                         0.292
``timing_step_quarter_p64``        0          0          0.243 to      64 to 69
                                                         0.290
``timing_step_quarter_p64_26db``   0          0          0.245 to      64 to 71
                                                         0.288
``timing_step_quarter_p160``       0          0          0.227 to      64 to 77
                                                         0.318
``timing_step_quarter_p160_26db``  0          0          0.230 to      64 to 73
                                                         0.288
================================== ========== ========== ============= ==========

The last column is the first beat at which the error averaged over 64 beats
is below 0.03 UI, so 64 is the earliest it can read. The largest code move
in a beat was 4 codes. The jitter adds up to 0.07 UI to the step, so the
lane goes out to about 0.32 UI, inside the stable range on either side.

Before the pulse models and the two limits of clock recovery, 3 to 6 of the
8 steps lost lock in every test, and 1 to 4 of them slipped one UI. The
lock-loss rule kept every slip to one UI, and before that rule the first
run at P = 32 walked 24 UI. With the pulse models alone, the correction's
pull and then the integrator carried the lane past the eye centre (the
limits above). With the models and the limit on the correction but not
yet the one on the integrator, ``timing_step_quarter_p160`` lost lock at 1
of 8 steps, with no slip, and the other five tests passed.

Loop-gain sweep
~~~~~~~~~~~~~~~

``timing_gain_sweep`` (make test-long) runs the jitter measurement (2 runs
of 3.2·10^6 symbols at ±200 ppm, 19.45 dB) at each gain setting. A setting
is unstable when the lane does not lock within 60,000 beats, slips, drops
lock or steps the code by more than 4 codes. The registers set the gains in
factors of two, so that is the resolution of the sweep.

======= ======= ============ ============ ==================== =================
KP      KI      Proportional Integral     Stable               Worst RMS phase
                gain         gain                              error (UI)
======= ======= ============ ============ ==================== =================
4       10      1 (reset)    1 (reset)    yes                  0.0184
3       10      2            1            yes                  0.0220
2       10      4            1            no lock
4       9       1            2            no                   0.1961
3       9       2            2            yes                  0.0245
5       10      0.5          1            yes                  0.0378
4       11      1            0.5          yes                  0.0251
======= ======= ============ ============ ==================== =================

The reset values stay stable with both gains doubled, which is the factor of
two of margin the test requires, and with either gain halved. Doubling the
integral gain alone is unstable, because it takes away the damping that the
proportional path gives, so software must keep KI at least KP + 6 (the rule
of ``CDR_CFG`` in the interface specification). The figures are from one run
of ``timing_gain_sweep`` on the design with the pulse models and the two
limits of clock recovery. Against the run before them, every stable setting
moved by 0.0004 UI or less except half the proportional gain (0.0346 UI
before), and the unstable setting 4, 9 gave 0.2598 UI before.

Adaptation and phase together
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the main tap the only fixed tap, a sampling shift can be absorbed by
the taps next to it, so phase and taps could wander together. Holding the
first pre-cursor tap as well removes that freedom. Over 10^7 symbols from
the first beat of the TRACK state, with tap and level LMS at the register
step (``ADAPT_CFG.SHIFT`` 11, two shifts slower in TRACK), ±200 ppm and the
jitter above, at 19.45 dB, the lane must keep these bounds:

* the sampling phase, averaged over blocks of 1,000 beats, within ±0.05 UI
  of its first block average, with no slip and no lock loss,
* the first pre-cursor tap at its loaded value and the main tap at 64 in
  every beat,
* every other tap within ±8 LSB of its value at the start of TRACK.

``timing_lms_long`` (make test-long, 2 runs) measured block averages
between -0.0257 and 0 UI of the first one, no slip, no lock loss, the held
tap unmoved and at most 3 LSB of movement of any other tap. The first
post-cursor tap has moved from the loaded -5 to -10 by the start of TRACK, where sign-sign LMS settles away from the
least-squares taps. The RMS phase error over these runs is 0.0198 and
0.0199 UI, against 0.0181 to 0.0184 UI with the bank held, so it meets the
jitter target with little to spare. The block averages of the phase vary
by 0.0054 to 0.0058 UI RMS, which gives about half of the added variance.
These are the runs on the design with the pulse models and the two limits
of clock recovery, and the runs before them gave 0.0197 and 0.0199 UI. Where the rest comes from (a different detector gain or noise
with the adapted taps, for example) has not been analysed. Because the gradients are summed over
the K positions, K = 32 doubles the LMS step per beat. A hand run of the
same test at ``+lms_shift=12``, which restores the step per beat of K = 16,
gave 0.0203 and 0.0205 UI on an earlier loop, so a slower LMS does not help.
``timing_jitter_lms_long`` repeats the runs and also requires the jitter
target, which they meet.

Unit tests
----------

dv/cdr checks ``ajr_cdr`` beat by beat against a model of the equations
above, for K = 8, 16, 32 and 64 (``cdr_p32``, ``cdr_p160``, ``cdr_k32`` and
``cdr_k64``): the clamp on random inputs (common steps far outside the
limit included), the accumulator through soft resets and a ``rst_n`` in
mid-traffic, the common step of lanes that do not track, the transfer
subtraction, the gain-error correction and its hold before release, the
registered settings, the cleared integrator of a seeded start, the hold at F
during the quiet wait, the trial sequence of a cold start that never captures, and the lock
and loss times. With F valid it checks that an idle lane returns to the
common phase at one code per beat and then moves by exactly the common step,
and that a tracking lane pushed away stops at the 1,536-code guard (at most
12 codes past it), is steered back and starts again. It holds the
integrator at both of its limits under transfers of up to ±256 in every
beat against the model. After a lock on a quiet detector it reverses the
detector with large errors. With F valid the integrator must then hold F
alone from the lock loss on, and without F the value it had before the
reversal (within 16 beats of the integral term) for exactly one trial,
after which the next trial (+1 code per beat) must follow. In both cases it
must not move while the detector stays reversed, and the lane must lock
again once the detector is quiet. On the RTL before the lock-loss rule the integrator ran on
by more than 2.6·10^6 LSB, and with F valid the lane did not lock again
within 2,000 beats.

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
