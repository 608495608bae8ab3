Lane front end, equalizer, timing branch and eye histogram
==========================================================

These four units sit at the head of every physical lane. The front end
(``ajr_frontend``) corrects offset and gain in the input stage and runs the
digital AGC. Its output feeds the FFE (``ajr_ffe``), which equalizes all P
symbols of a beat for the MLSE. The timing branch (``ajr_slicer``) takes the
ADC word beside the front end, with the front end's gain and offset, equalizes
only the K phase-detector positions and makes tentative decisions for clock
recovery, LMS and the health monitor. The shared eye histogram (``ajr_eye_hist``) counts the timing
branch's equalized values of one selected lane.

=============== ============ ===============================================
Unit            Latency      Output
=============== ============ ===============================================
ajr_frontend    1 beat       ``fe_data``, P x 8 bits, saturated
ajr_ffe         2 beats      ``out_data``, P x 8 bits, with the bank tag
ajr_slicer      3 beats      ``pd[K]``, with the bank tag, from the ADC word
ajr_eye_hist    n/a          64 bins of 16 bits
=============== ============ ===============================================

Every unit holds its valid bits and tags in reset under ``rst_n``. The lane
units also take ``soft_reset``: while it is high no valid beat leaves them,
their sample history is cleared, and the AGC gain returns to 1.0. Data
registers have no reset, because nothing reads them without a valid bit.

Front end
---------

Each ADC sample x (7 bits, signed) is corrected in the input stage as

  fe = sat8(floor(((x - fe_offset) · G + 64) / 128))

where G is the beat's gain factor, 10 bits with 7 fractional bits. G is formed
once per beat in its own register, off the data path, from the static trim
and the AGC gain:

  G = min(1023, floor((fe_gain_trim · agc_gain + 64) / 128))

The offset is folded into a bias, which is registered in the next beat:

  fe = sat8(floor((x · G + bias) / 128)),   bias = 64 - fe_offset · G

which gives exactly the same result. G is also recoded once per beat into
six radix-4 digits d (each -2 to +2, so that G = sum of d · 4^i), and the
ones that complete the inversions of the negative digits go into the bias.
Each sample then only selects x or 2x per digit, inverts it where the digit
is negative, and adds the six parts and the bias in one sum before the
saturation. For example, G = 128 is recoded as -2 · 4^3 + 1 · 4^4.
The ADC samples arrive with 1.0 ns of the 3.01 ns beat gone, and the
multiplier's own recoding of x no longer sits on their path. The settings
(``fe_offset``, ``fe_gain_trim``, ``agc_target`` and ``agc_shift``) are
registered where they enter the lane. A change of ``agc_gain`` in beat b
therefore first scales the samples taken in beat b + 2, a change of
``fe_offset`` those of beat b + 2 and a change of ``fe_gain_trim`` those of
beat b + 3. ``fe_valid`` is ``adc_valid`` of the previous beat, forced low
while ``soft_reset`` is high. The front end also gives the timing branch G and
``fe_offset`` one cycle ahead of the samples they scale (``scale_factor`` and
``scale_offset``, the registers that the input stage's digits and bias are
formed from).

AGC loop
~~~~~~~~

The AGC measures the sum of the absolute output values of every valid beat
and compares it with ``agc_target`` · P, so the target is the mean absolute
output in output LSB. The error is integrated into an 18-bit accumulator with
8 fractional bits below the gain:

  acc = clamp(acc + ((agc_target · P - sum) · 2^(10 - ceil(log2 P))) >>> agc_shift, 0, 2^18 - 1)

and ``agc_gain`` is the integer part, acc >> 8. The power-of-two scale keeps
the loop gain nearly independent of P (exact for P = 32 and 64, 0.625 of that
for P = 160). The sum is formed in a pipelined tree (16-sample groups, then
the groups), so the timing of one beat through the loop is:

============ ================================================================
Beat         Step
============ ================================================================
t            beat at the front-end output (``fe_valid`` high)
t + 1        group sums registered, ``agc_target`` of the beat before is taken
t + 2        beat sum registered, ``agc_shift`` of the beat before is taken
t + 3        accumulator updated if ``agc_run`` is high in this beat
t + 4        new ``agc_gain`` visible
t + 5        new gain factor register
t + 6        new scale and bias registers
t + 7        first output beat scaled with it
============ ================================================================

A ``soft_reset`` in any of beats t to t + 3 drops the beat from the loop.
With ``agc_run`` low the accumulator holds, and ``rst_n`` or ``soft_reset``
set it to 1.0 (gain 128). Near the operating point one gain LSB moves the
mean output by about 0.27 LSB, so the loop gain per beat is roughly
1.1 · 2^-agc_shift at P = 32 and 64. With the seven-beat loop delay, shift 4
(the register default) flags the AGC settled after 92 to 180 beats in the
front-end tests. Smaller shifts were not run since the loop gained its
seventh beat. At P = 32 the per-beat measurement is noisy, and the gain
wanders by about 6% around its mean at shift 4. A gain that wanders that far
moves the data eye against the fixed slicer levels, so the lane runs the AGC
two shifts slower (``agc_shift`` + 2, at most 15) while its training
sequence is in ADAPT or TRACK. The unit itself takes the shift it is given.

``agc_settled`` looks at blocks of 8 valid beats. A block is good when the
summed error of its 8 beats is within 4 · 8 · P, a mean of 4 LSB. The flag
rises at the end of the eighth good block in a row (64 valid beats). Once
set, it falls only at a block whose error exceeds 8 · 8 · P, so normal
measurement noise does not make it flicker. It is measured whether or not
``agc_run`` is high.

Default target
~~~~~~~~~~~~~~

The equalized signal should sit at the default levels ±16 and ±48, so that
L[a] + 0.6 · L[b] reaches ±76.8. The FFE's main tap is fixed at 1.0, so the
front end must deliver this 1+0.6D signal at that scale. Averaged over the 16
equally likely symbol pairs, the mean absolute value of L[a] + 0.6 · L[b] is
35.2, so the target for the default levels is 35. Note that the interface
specification gives ``AGC_CFG`` a reset target of 0x1E (30), which leaves the
levels about 15% low (±13.6 and ±40.9). Software must write 35 until that
reset value is changed. The front-end tests converge on 1+0.6D signals of
three amplitudes with target 35 and find a mean of 35 ± 0.3 and an average
of the two top levels of 67.2 ± 0.8 (``make test``, ``frontend_*``).

FFE
---

Tap j multiplies the front-end sample x[n + NUM_PRE - j]. Output k of a beat
is the equalized symbol k - NUM_PRE of that beat, which needs the samples
from k - (NUM_TAPS - 1) to k. The FFE therefore keeps the last NUM_TAPS - 1
samples of the previous valid beat, and never waits for the next beat. The
history only moves on valid beats and is cleared by ``rst_n`` and
``soft_reset``, so the first beat after a gap uses the last valid beat's
samples, and the first beat after a reset uses zeros.

  y = sat8(floor((sum of tap[j] · x + 32) / 64))

The first stage registers all P x NUM_TAPS products (8 x 8 bits, 16-bit
results). The main tap, tap NUM_PRE, is always 1.0 whatever the bank holds,
so its product is a shift. The second stage adds the products with the
rounding constant and saturates.

The taps are taken from ``banks[active_sel]`` in the cycle the beat enters,
and ``active_sel`` of that cycle leaves with the beat as ``out_tag`` two
beats later. The FFE reads the bank only in that cycle, so it never mixes
banks within a beat. Assertions check that ``out_tag`` is the tag that the
beat entered with, that every output beat had a valid input two beats
before, and that a soft reset leaves no valid beat behind.

Timing branch
-------------

The timing branch works on K positions per beat, spaced S = P / K symbols
apart. Position i is FFE output ``S · (i + 1) - 1`` of the same beat, which is
the last symbol of each group of S:

========== == == ======================================
P          K  S  Positions (FFE output index)
========== == == ======================================
32         8  4  3, 7, 11, ..., 31
64         16 4  3, 7, 11, ..., 63
160        32 5  4, 9, 14, ..., 159
========== == == ======================================

K is a power of two and the positions are at least four symbols apart, so
no symbol belongs to two chains (below). At P = 160 that gives K = 32, which
``ajr_cfg_small`` also picks for every P of 128 or more that is a multiple
of 32.

For each position the branch computes the equalized value of the position's
symbol and of the three symbols before it. It starts from the ADC word, in the
cycle in which the front end corrects it, so that its first stage runs beside
the front end's input stage and the timing loop keeps its round trip of 5 beats
(chapter "Lane adaptation and clock recovery", section "Timing"). Within a
beat the front end is affine in x, so the gain and offset can go into the taps.
Each tap is multiplied by the gain of the beat and rounded to a 13-bit
coefficient

  C_j = floor((t_j · G + 16) / 32)

with t_j tap j of the bank (64 for the main tap) and G the beat's
``scale_factor``. Symbol n then gets

  y(n) = sat8(floor((32 · sum over j of x_j · C_j - sum over j of o_j · G_j · t_j + 2^12) / 2^13))

with x_j = x[n + NUM_PRE - j] the ADC word (signed, 7 bits) and o_j and G_j
the offset and gain of the beat that x_j came in, which also give that
sample's C_j. The offset term is exact, and the sum is rounded once, at the
end. For example, at a gain of 2.0 (G = 256) a tap of 5 gives C = 40 and
the main tap C = 512, both exact, while at G = 300 a tap of 5 gives
1500 / 32 = 46.875, rounded to C = 47.

The coefficient's step is 1/256 of an output LSB per ADC step, a quarter of
the FFE's tap step at unit gain. Against the exact sum the value moves by
x_j · (C_j - t_j · G / 32) / 256 for each tap, at most 1/512 of an LSB per
ADC step of x_j. For a signal of 20 ADC steps RMS, uniform rounding gives
about 0.08 LSB RMS over twelve taps. A step four times as coarse kept every
ci timing-loop result but not the LMS jitter run (case T22 of the design
review). Two stages run ahead of the word, in every cycle, and three stages
take it:

1. The bank stage, two cycles ahead of the word, registers the taps, the
   expected levels, the levels and the tag of the active bank.
2. The scale stage, one cycle ahead, takes the front end's ``scale_factor``
   and ``scale_offset`` and registers C_j for the new beat and for the last
   valid beat (whose samples are the history of the first positions), the
   sums C_2p + C_2p+1 of every pair of taps on the new beat, on the last
   beat, and with the first tap on the new beat and the second on the last,
   o · G of the new beat, the negated sums of the taps that fall on the
   new beat and on the last one for each split between them, and the
   expected levels of the three pulse models (below).
3. The products stage works beside the front end's input stage. The two
   products of a pair of taps (2p and 2p + 1) are written as seven rows of
   14 bits, one for each bit of the two samples. A row holds zero, C_2p,
   C_2p+1 or their sum, as the two sample bits select, so each row bit is a
   single AND-OR cell. A lone last tap pairs with zero. A tree of 3:2
   counters takes the rows of a value (42 at 12 taps) down to two
   carry-save rows of 25 bits, with no carry chain. The two offset products
   of every split are formed here from the registered sums, o · G of each
   beat times the negated sum of its taps. The stage also registers the
   thresholds E[4a + b] + E[4(a + 1) + b] of every model.
4. The values stage adds the two rows, shifted up by five bits, the two
   offset products of the value's split and one constant for the row
   encoding and the rounding, and saturates. It also registers the sign bits
   of the front end's samples under each tap of the position's own value,
   which arrive from the front end's output register in this cycle, and,
   for every position, the thresholds and expected levels of the model
   chosen for the next cycle and the target's expected levels, so that the
   decision stage starts from registers alone. Each value is loaded into a
   register copy of its own for each previous level and each model that its
   position runs, and the two newest values of a chain once more for each
   previous level for the errors against the target, because a single
   register drove about a hundred compares and subtracters.
5. The decision stage, below.

For example, at P = 160 position 0 (FFE output 4) has taps 5 to 11 on the
last beat's samples for its own value, and taps 2 to 11 for the value three
symbols back. Those products take the last beat's C_j, and the two
values' offset products take the last beat's o · G times the negated sum of
those taps.

The value is not always the FFE's output for the same symbol. The FFE sums
the front end's samples, each already rounded to an integer and saturated to
8 bits, and rounds again. Where no sample is saturated the two sums differ
by at most the sum of ``|t_j|`` / 128 before the final rounding, plus the
coefficients' rounding above, which together come to about one LSB at the
usual taps, and the final rounding can add one more. Where the front end
saturates a sample, the timing branch uses the sample as it would be
without saturation. The branch never feeds the data output. Its values and
errors go to clock recovery, the LMS and level adaptation, the health
monitor's MSE and the eye histogram.

The timing loop's figures stay within the run-to-run spread of those of the
branch before (exact sums of 18-bit t_j · G, every position running all three
models). The table gives the runs of ``make test`` and ``make test-long`` on
both, with the same seeds, on the same machine. Every run had no slip and no
lock loss, and ``timing_round_trip`` measures 5 beats on both.

=============================== ======================== ========================
Test                            Before                   Now
=============================== ======================== ========================
timing_jitter (RMS, UI)         0.0161 and 0.0159        0.0159 and 0.0159
timing_jitter_low_snr           0.0181 to 0.0184         0.0183 to 0.0184
timing_jitter_long              0.0158 to 0.0165         0.0158 to 0.0166
timing_jitter_lms_long          0.0199 and 0.0198        0.0200 and 0.0198
timing_cold_lock (worst beats)  4,795                    4,854
timing_cold_lock_long           3,654 to 4,802           3,650 to 4,802
timing_seeded_lock              496                      492
timing_zero_ppm_cold, _seeded   802 and 1,918            639 and 857
timing_step_quarter_* (largest  0.288 to 0.318 UI,       0.288 to 0.313 UI,
error, back within 0.03 UI)     69 to 77 beats           69 to 76 beats
timing_scurve_* (early edge)    -0.34 to -0.48 UI        -0.34 to -0.45 UI
=============================== ======================== ========================

The LMS run is the one close to its limit of 0.02 UI on both. It prints
0.0200 here for 0.01998 UI. Over its seeds 51 to 55, two runs each and
printed to five digits on a copy of the testbench, the mean was 0.01986 UI
before and 0.01985 UI now, and the branch before reached 0.02004 UI on
seed 53, so the test's margin lies inside its own spread. Coefficients
rounded to 11 bits (a step of 1/64 LSB) gave a mean of 0.01993 UI there and
0.0200 and 0.0200 at the test's seed, over the limit.

The decision stage decides the chain of four symbols. The rule for one symbol
is a 1+αD slicer: given the previous decision b, a symbol with value y gets
the level

  a = the number of a' in 0..2 with 2y > E[4a' + b] + E[4(a' + 1) + b]

which, for ordered levels, is the nearest expected level with a tie going to
the lower one. The oldest symbol of the chain has no known previous decision,
so the stage runs four decision-feedback passes along the chain, oldest
first, each starting from one assumed level (0 to 3) before the oldest
symbol. Each pass sums its four errors the magnitude of y - E[4a + b], each limited to 31,
and the pass with the smallest sum gives the decisions. On a tie the pass
with the lowest assumed level wins.

The slicer result is computed for all four b of every symbol at once. For
each b the differences to all four expected levels, their limited
magnitudes and their saturated values are formed beside the threshold
compares, and the decision only selects among them. Each pass is then a row
of 4:1 multiplexers and a 7-bit sum of four costs. The four sums are
compared pairwise, all six compares at once, and the winning pass selects
the decisions and errors.

The target's levels fit the signal only near the eye centre. Sampled a
quarter UI early, the equalized pulse of the timing-loop testbench's
reference channel has about 0.78 on the main cursor and 0.79 on the first
post-cursor, and a quarter UI late about 1.0 and 0.43, with 0.25 on the
first pre-cursor. With the target's levels about 30% of the tentative
decisions are then wrong at -0.25 UI, and the errors of the wrong ones turn
the timing detector's pull around (chapter "Lane adaptation and clock
recovery", section "Detector S-curve"). So the branch decides with one of
three pulse models, each with its own expected levels and thresholds, formed
in the scale stage from the bank's expected levels E and levels L:

========= ==================================== ===========================
Model     Expected level for a after b         Pulse it stands for
========= ==================================== ===========================
target    E[4a + b]                            1 + αD
early     E[4a + b] - ((3·(L[a] - L[b]) + 8)   3/16 of the main cursor
          >>> 4)                               moved onto the post-cursor
late      E[4a + b] - ((3·L[b] + 8) >>> 4)     3/16 taken off the
                                               post-cursor
========= ==================================== ===========================

The shift is arithmetic (the floor of a division by 16), and each shifted
level saturates to 9 bits like E. A model's passes take their thresholds and
costs from that model's own saturated levels. Every position decides with
the chosen model, and FIT_K = min(K, 8) positions, every (K / FIT_K)-th from
position 0, run the four passes once for each of the three models, so that
the choice can be made. The fit F of a model in a beat is the sum over those
FIT_K positions of its winning pass's sum. The fits are registered in the
cycle after the decisions, and in the next cycle each of the two other models
updates the average A of its excess over the target's fit, A ← A +
((4·(F - F_target) - A) >>> 2), so A is four times the mean excess. With a
bias B per beat, a model decides from then on when A < 4·B, F - F_target < B
in the beat just summed, and its A is the lower of the two (the early one on a
tie). Otherwise the target decides. B is zero for the early model and one LSB
per symbol (4·FIT_K) for the late one, because past a quarter UI late the first
pre-cursor, which no decision-feedback pass can take out, leaves every model
fitting about equally badly, and the late model's decisions still pull the
lane back.

The average keeps a model from being chosen on the noise of one beat, and the
condition on the last beat returns the choice to the target as soon as the
lane is back at the eye centre. Without that condition a model kept on by its
average after the lane had crossed the centre pulled the lane on past it, by
up to 0.23 UI at P = 160. A beat that enters in cycle t is decided with the
choice left by the beats that entered in cycle t - 3 or before. The sampling
phase moves by at most four codes per beat, so the delay costs little. The
choice is registered one cycle before the decisions that use it, so the values
stage loads the chosen model's thresholds and levels with it at every position
that runs one model. In the branch that took the FFE's values (case T21 of
the design review), four fitted positions let ``timing_jitter_lms_long``
rise to 0.0199 and 0.0201 UI, over its limit, where eight gave 0.0198 in
both runs.
``rst_n`` and ``soft_reset`` return the choice to the target and clear the
averages, and a beat whose ADC word arrives while ``soft_reset`` is high, or
one or two cycles before, leaves no valid output. The soft reset also drops
the fits of beats that have not reached the averages yet, so the first
average after it comes from a beat that entered after it. Only valid beats
move the averages, and A stays within ±4 · 124 · FIT_K, so it never wraps.
After ``rst_n`` or ``soft_reset`` the history samples count as zero, in x
and in o · G alike, until the first valid beat. Near the eye centre the target fits best, and in
``timing_scurve_p32`` at 19.45 dB no other model was chosen from 5 codes early
to 2 codes late of the lock point. The errors are always taken against the
target's levels, so the fields below mean the same whichever model decided.

============ =============================================================
Field        Content
============ =============================================================
level        decision of the position's symbol
level_prev   decision of the symbol before it
err          sat8(value - E[4 · level + level_prev])
err_prev     sat8(value of the symbol before - E[4 · level_prev + b]),
             with b the decision two symbols back
value        the position's equalized value y
x_sign[j]    sign bit of the front end's sample under tap j, fe[n +
             NUM_PRE - j], for j below NUM_TAPS, and zero above
============ =============================================================

``pd_tag`` is ``active_sel`` of the bank stage, two cycles before the beat's
ADC word. The taps, thresholds and expected levels all come from that bank in
that cycle and travel with the beat, so a bank is never read again for it.
That is three cycles before the FFE reads the bank for the same beat, so after
a swap a few more of the branch's beats carry the old tag, which the
adaptation sequencer discards.

On a noiseless 1+0.6D signal every decision is right and every error is
zero. The testbench sends that signal at half the default levels through a
gain of 2.0, because the ADC word has too few bits for the default levels at a
gain of 1.0, with the expected levels doubled to match. With noise, a single pass started from a guessed
level does badly, because a one-level error in b moves the expected level by
0.6 · 32 = 19.2, more than half the 32-LSB level spacing, so a wrong start
tends to travel along the chain. The four passes avoid that, because the
wrong ones pile up large errors. The table gives the share of wrong
tentative decisions on a 1+0.6D signal at the default levels, with Gaussian
noise of the given RMS added at the front-end output. It was measured with
the timing-branch testbench at P = 160, K = 16 and 12 taps over 20,000 beats
(``+noise=30``, ``42`` and ``60`` with ``+seed=5``), when the branch still took
the front end's output. At 4.2 LSB a PAM4 slicer with exact feedback would
have a symbol error rate of about 1e-4. The ``slicer_noise_p160_t12`` test of
``make test`` repeats the 4.2 LSB case over 10,000 beats at K = 32, now with
noise of 2.1 ADC steps added to the ADC word, and gave 2.0e-3 (125 of
63,936, and 125 of 63,904 with the pulse models below) on the branch with
exact sums, and 2.1e-3 (134 of 63,904) with 13-bit coefficients and eight
fitted positions. A single pass started from the nearest of the sixteen expected levels
gave 3.9e-2 at 3.0 LSB.

============ ============================ =================================
Noise (LSB)  Half level spacing / noise   Wrong tentative decisions
============ ============================ =================================
3.0          5.3                          9.4e-5 (6 of 63,984)
4.2          3.8                          2.4e-3 (154 of 63,984)
6.0          2.7                          2.3e-2 (1,489 of 63,984)
============ ============================ =================================

Eye histogram
-------------

A ``start`` pulse clears the 64 bins, takes ``lane`` and ``window``, and
raises ``busy``. The next ``window`` beats are counted: in each of them, if
``pd_valid`` of the lane is high, each of its K values v adds one to bin
(v >>> 2) + 32. Counts saturate at 65,535. The bins move through two stages
(lane select, then hit count per bin), so ``busy`` falls and ``done`` rises
three beats after the last beat of the window, or one beat after the start
for a window of zero. A lane number at or above NUM_PHYS counts nothing. A new
start in any state clears the bins and restarts, and ``done`` stays high
until the next start. The counts leave on the port ``eye_bins``, because
``bins`` is a SystemVerilog keyword.

Tests
-----

Every test compares the unit with a reference model in its testbench, written
from the rules above, on random data with fixed seeds, from a random initial
state, with a soft reset at random beats and an asynchronous reset in
mid-traffic. ``make test`` runs them all.

=================== ========================================================
Test                Checks
=================== ========================================================
frontend_p32, p64,  Every output sample, ``fe_valid``, ``agc_gain`` and
p160                ``agc_settled`` in every cycle against a cycle model;
                    saturation both ways; convergence from three input
                    amplitudes, offsets and trims to the target; the settle
                    detector exactly at its tolerance and drop limits
ffe_p32_t8, t16,    Every output against the convolution of the input
p64_t8, t12,        stream, with single-beat tag changes between two fixed
p160_t12, t16       banks and swaps every 2 to 6 beats that load the
                    inactive bank, main tap garbage in the bank, and
                    saturation
slicer_p32_t8,      Every field of every position against the model, with
p64_t16, p80_t8,    the same bank changes as the FFE and disordered levels,
p160_t12            gains of 0 to 1,023 and offsets of -128 to 127 that
                    change between beats, so the history products take
                    another gain than the new ones, the model choice of
                    every beat (each model must be chosen), and exact
                    decisions with zero error on a noiseless 1+0.6D signal
                    wherever the target decides. A run fails unless it
                    reaches a value on a threshold, two passes with the
                    same sum and other decisions, an early model kept
                    off by the late model's lower average, and a late
                    model chosen only through its bias
slicer_noise_p160   The same checks on 10,000 beats, with noise of 4.2 LSB
_t12                on the 1+0.6D part, and the share of wrong decisions
                    reported
slicer_extreme_p32  The same checks with a quarter of the swapped banks
_t8, p160_t12       drawn with expected levels and levels over their whole
                    ranges, so that the pulse models' levels saturate
slicer_p32_t9,      The same checks at odd tap counts, where the last tap
p64_t13             of a value has no partner in the paired products (the
                    second also with the banks above)
slicer_ties_p32_t8  The same checks on 60,000 beats, which must reach equal
                    early and late averages with the early model eligible
                    (24 times with seed 30)
eye_p32_l1, p64_l4, Every bin at the end of each window against a count,
p160_l8             the exact ``done`` time, zero and one-beat windows, a
                    lane out of range, restarts, saturation, and a start in
                    the first cycle after reset
=================== ========================================================

Synthesis
---------

Each unit was synthesized alone at the default build for the ASAP7 slow
corner with the project's constraints (``make synth SYNTH_TOP=<unit>
SYNTH_KEEP=``), which put the 1.0 ns input delay of the ADC port on every
input. In the lane only ``adc_data`` arrives that late, and the other inputs
come from registers, so these figures are pessimistic for the FFE, the timing
branch and the offset and trim inputs of the front end. Synthesis sizes cells
down for area while the clock is met, so its slack by the layout estimate is
always small. The slack before any repair, with ideal clocks and wires by
fan-out alone, is given as well.

============== ======== ========= ================= =====================
Unit           Cells    Registers Slack by layout   Slack before repair
                                  estimate (ps)     (ps)
============== ======== ========= ================= =====================
ajr_frontend   35,713   1,523     +7                -133
ajr_ffe        267,051  30,812    +16               -395
ajr_slicer     292,417  2,718     +30               -346
ajr_eye_hist   9,701    1,465     +1,590            +1,756
============== ======== ========= ================= =====================

The timing branch's row is for K = 32 and the decision stage, before the
branch came to start from the ADC word. Every synthesis figure of the
timing branch in this chapter predates its pulse models, which run the
decision stage's passes three times and add a 3:1 select before ``pd``. With
the models the ``ajr_slicer_p16`` wrapper (synthesized alone with
``tools/synth_groups.tcl`` and the inputs of ``make pnr-unit``, two threads)
has 105,283 cells and 4,039 registers, and the decision stage ends at
``pd`` with +23 ps before repair (+15 ps by the layout estimate), against
+204 ps without the models. The branch at P = 160 and the shipped build
were not synthesized with the models, and at K = 32 the decision stage had
only +84 ps before them. The other rows, and the timing
branch's earlier figures at K = 16 (123,561 cells, -223 ps before repair),
come from runs before that change.

Before the change, the branch alone at P = 160 (``make synth
SYNTH_TOP=ajr_slicer SYNTH_KEEP=``, three threads) had 341,704 cells and 2,734
registers, met the layout estimate with 1 ps to spare, and missed the clock
before repair by 199 ps at ``values``, on paths from ``active_sel`` through
the bank's taps into the multiply-add trees. In the shipped build the same
stage missed by 188 ps (case T8 of the design review).

The branch that starts from the ADC word was synthesized alone at P = 16 (the
``ajr_slicer_p16`` wrapper that ``make pnr`` lays out, ``make pnr-unit
PNR_UNIT=ajr_slicer_p16``, three threads). The table gives the worst slack
before repair of each stage with every input at the full 1.0 ns delay.

======================== ================== ==================================
Stage (end point)        Slack before       Worst start
                         repair (ps)
======================== ================== ==================================
Scale (``scale_new``)    +571               ``scale_factor``
Products                 +656               ``in_data``
(``carry_rows``)
Offset products          +304               ``offset_now``
(``offset_new``)
Values (``values``)      above +701         
Decision (``pd``)        +204               ``values``
======================== ================== ==================================

The unit has 70,657 cells and 2,902 registers and meets the layout estimate
with 252 ps to spare. At P = 16 the earlier branch had 39,254 cells, so the
scale stage, the carry-save rows and
the two offset products nearly double the unit at that size. Only the 200
worst end points are listed by synthesis, and the values stage is not among
them, so its figure is a bound. The run was made on a text that gave every
tap four registers, one for each of its multipliers and one for the tap sums.
Synthesis merged them into one, so the text now has one, and the run was not
repeated. Two earlier versions of the new text were
short of the clock in this run: with the bank read in the scale stage, the
path from ``active_sel`` through the bank select into the tap multipliers
(-234 ps), and with synthesis's own multipliers, which recoded each tap in a
carry chain that its three products shared (-112 ps).

The same unit was then laid out and checked (``make pnr-unit
PNR_UNIT=ajr_slicer_p16``, three threads): 79,751 cells after layout, every
net routed with no router DRC violation, setup slack +684.7 ps and hold slack
+54.2 ps at the slow corner, +1,397.2 ps and +23.3 ps at the fast corner, and
the routed netlist proved equal to the RTL. The earlier branch had +339.7 ps
of setup slack at the slow corner in the same layout.


The worst paths are the multipliers behind the late inputs: ``fe_offset`` to
``fe_data`` in the front end, and ``in_data`` through the product stage of
the FFE and the multiply-add tree of the timing branch. In the lane,
``in_data`` comes from the front end's output register.

The decision stage of the timing branch runs between its own registers, so
its slack does not depend on the input delay. It ends at ``pd`` with +84 ps
before repair at K = 32, and its latest path runs from a value register
through the differences, the limited costs, a pass sum and the metric
compares. The same run of the earlier timing branch (``ajr_slicer.sv`` of
commit b566458, with K = 32), which read the expected levels from the bank
input in its second stage and took its thresholds from one register set for
all positions, gave -288 ps at ``pd``, and the lane run of the chapter "Synthesis and timing of one lane"
found -453 ps there at K = 16. The group figures come from
``make synth SYNTH_TOP=ajr_slicer SYNTH_KEEP= SYNTH_SCRIPT=tools/synth_groups.tcl``,
which gives the worst slack of every register group.

In a flat lane at K = 32 (``make synth SYNTH_TOP=ajr_lane SYNTH_KEEP=
SYNTH_SCRIPT=tools/synth_units.tcl``, two runs, the second with the lane's
settings registered at its boundary) the timing branch's worst path before
repair is the multiply-add tree from the front end's output register into
``values``, at -84 and -164 ps. Its start is a sample that feeds every tree
of its window, so its fan-out is the larger part of the shortfall, which
repair buffers. The decision stage is not the timing branch's worst path in
either run. In the FFE most of
the registers hold the P x NUM_TAPS products, which the two-stage split
costs.

Known limits
------------

* The AGC target reset value in the interface specification (30) does not
  give the default levels, as explained above.
* The tentative decisions of the timing branch are wrong about 2.4e-3 of the
  time at a noise of 4.2 LSB, where a slicer with exact feedback would be
  wrong about 1e-4 of the time. Clock recovery, LMS and the health monitor
  must tolerate that.
* The timing branch's value can differ from the FFE's output for the same
  symbol by about one LSB, and by more where the front end saturates a
  sample (section "Timing branch"). No test measures the effect of that on
  the health monitor's MSE or on the eye histogram.
* The timing branch that starts from the ADC word was synthesized and laid
  out only at P = 16. Neither the unit at P = 160 nor the shipped build has
  been synthesized with it, so its slack at the shipped size is not known.
* The slicer tests check the decision rule against a model of the same rule.
  Only the noiseless case checks the decisions against the transmitted
  symbols.
* Timing was only estimated by synthesis of each unit alone. No unit has
  been through layout, and the negative slacks before repair leave the
  front end and the FFE products with little margin.
