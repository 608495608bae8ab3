MLSE detector
=============

``ajr_mlse`` decides the PAM4 symbols of one lane from the FFE output with a
four-state Viterbi detector on the 1+αD target. The state is the level index
of the previous symbol, so the sample of symbol n is expected at
E[4a + b] = L[a] + α·L[b], where a is the level of symbol n and b that of
symbol n - 1. The sixteen expected levels come from the coefficient bank that
the symbol's beat was equalized with, and the detector never reads α or the
levels themselves.

One Viterbi over the whole stream would need one add-compare-select step per
symbol per cycle in a loop, which cannot run at 160 symbols per beat. We cut
the stream into blocks instead and decide every block on its own, all of them
side by side.

Blocks and the output window
----------------------------

Each block decides MLSE_BLOCK = 16 symbols. It runs MLSE_OVERLAP symbols of
pre-overlap before them and MLSE_OVERLAP of post-overlap after them, 32
trellis steps at the default overlap of 8. The pre-overlap starts with all
four state metrics equal, and the decisions of both overlaps are thrown
away. A beat holds P/16 blocks.

The last block of a beat needs MLSE_OVERLAP samples after its last decided
symbol. Rather than wait for the next beat, the output window is moved back
by MLSE_OVERLAP symbols: output symbol k of beat b is the decision on
equalized symbol b·P + k - MLSE_OVERLAP. The first block then reaches back
2·MLSE_OVERLAP symbols into the previous beat, so the detector keeps those
samples with their bank tags. The marker aligner absorbs the fixed shift.

For P = 32 and an overlap of 8 the window of beat b is 48 samples, of which
16 come from beat b - 1::

  stream symbol   32b-16  32b-8   32b     32b+8   32b+16  32b+24
                  |-------|-------|-------|-------|-------|-------|
  block 0         [ pre   | decided       | post  ]
  block 1                         [ pre   | decided       | post  ]
  output symbols          0 ........................... 31

Each segment is 8 symbols, so output symbols 0 to 31 are stream symbols
32b - 8 to 32b + 23.

With in_valid low the history is kept, so the valid beats form one continuous
stream. After ``rst_n`` or ``soft_reset`` the history is zero samples with
tag 0, which decides the first MLSE_OVERLAP outputs of the first beat.

Ports
-----

=============== ===== ================================= ===================================
Port            Dir   Width                             Description
=============== ===== ================================= ===================================
clk             in    1                                 Clock
rst_n           in    1                                 Asynchronous reset, active low
soft_reset      in    1                                 Synchronous hold, clears valid and
                                                        history
in_valid        in    1                                 Beat valid
in_data         in    P x EQ_W                          Equalized samples, signed
in_tag          in    1                                 Bank tag of the beat
banks           in    2 x ajr_bank_t                    Datapath banks, indexed by tag
out_valid       out   1                                 Output beat valid
out_data        out   P x SYM_W                         Gray-coded decisions, zero when
                                                        out_valid is low
=============== ===== ================================= ===================================

out_valid follows in_valid exactly ``ajr_mlse_latency(CFG)`` cycles later,
that is (16 + 2·MLSE_OVERLAP)/ACS_PER_STAGE + 4: 20 cycles by default and 36
with one step per stage. A soft reset drops every beat in flight.

Branch and path metrics
-----------------------

The branch metric is the square of the error between the sample and the
expected level, with the error magnitude saturated at 63 LSB (about four
level units at 16 LSB per unit). It is 12 bits wide. An error that large
means a hypothesis has already lost, so the saturation only keeps the
metrics narrow.

Path metrics are 14-bit and wrap. Because every state can follow every state,
the spread of the four state metrics after a step is at most one largest
branch metric (3,969), and two candidates in a compare differ by at most two
of them (7,938), which is below half of 2^14. The compare is therefore the
sign bit of the wrapped difference, and no normalization is needed. The
testbench's reference uses 64-bit metrics, so any wrap error would show up
as a mismatch.

The results must match the reference bit for bit, so the tie rules are part
of the specification:

* When two or more predecessors give the same new metric, the lowest level
  index wins.
* At the end of the block the state with the lowest metric is chosen, and
  among equal metrics the lowest index.

The four-way compare is done as six pairwise compares in parallel, and the
winner is the candidate below every lower index and not above any higher
one. Decoding the winner is one AND-OR level, so a step is one add, one
subtract and a select.

Pipeline
--------

================== =========================================================
Stage              Work
================== =========================================================
1                  Window register: the beat and the kept history
2                  Branch metrics of the first ACS_PER_STAGE steps
3 to S + 2         ACS_PER_STAGE add-compare-select steps each, and the
                   branch metrics of the next stage's steps
S + 3              Best state and its 16 decisions
S + 4              Gray coding and the output register
================== =========================================================

Here S = (16 + 2·MLSE_OVERLAP)/ACS_PER_STAGE. Each sample travels down its
own delay line and gets its branch metrics in the stage before its step, so
we carry 9 bits per sample rather than 16 metrics. Survivors go by register
exchange: from step MLSE_OVERLAP on, every state's path takes the path of
its chosen predecessor and appends its own level. Paths only hold the 16
decided symbols, and the positions not yet written are constant zero, which
synthesis removes.

Gray coding maps level index 0, 1, 2, 3 to bits 00, 01, 11, 10.

Bank tags
---------

Every sample carries the tag of its own beat, so a block that straddles a
bank swap uses the old bank for the symbols of the old beat and the new bank
for the rest. The expected levels are read from ``banks`` in the stage where
each metric is formed. This is safe because swaps are at least
``ajr_swap_guard(CFG)`` beats apart, so a bank is never rewritten while a
beat that uses it is still in the detector.

Assertions
----------

* The tags of the current beat in the window equal the beat's ``in_tag``,
  and the kept history carries the tags it entered with.
* Each sample's tag reaches its branch metric unchanged.
* Every compare selects exactly one winner.
* out_valid follows in_valid after exactly the latency unless a soft reset
  comes between, and never rises without an input beat.
* out_data is zero while out_valid is low.

Verification
------------

The testbench in ``dv/mlse`` drives a thin top, ``ajr_mlse_tb``, whose
parameters set P, ACS_PER_STAGE and MLSE_OVERLAP. A C++ harness compares
every output beat with a reference detector written from this chapter: it
keeps the whole stream, runs each block with 64-bit metrics and traceback,
and applies the tie rules above. The latency is taken from the formula, not
from the design. Each run goes through these phases:

1. Random samples over the full input range with random expected tables,
   swapped at the guard spacing, which exercises saturation and ties.
2. A 1+αD channel with noise (σ = 6 LSB) at α of 0, 0.25, 0.5, 0.6, 0.9 and
   255/256, with the levels moved by up to 3 LSB.
3. Bank swaps at exactly the guard spacing with a new α and new levels every
   time, so that many blocks straddle a swap.
4. in_valid low in about 30% of the beats.
5. Soft resets of one to three cycles and ``rst_n`` pulses in mid-traffic.
6. A soft reset and then a clean channel (σ = 1.5 LSB, α = 0.6), where the
   RTL decisions must equal a full-length Viterbi over the same input (the
   zero history included) and the sent symbols. The first MLSE_OVERLAP
   symbols after the reset are left out of the comparison with the sent
   symbols. Symbol 0 shares its sample with a symbol sent before the reset,
   which the detector holds as zero, and both detectors can err there and
   on the next symbol (seed 7 at P = 160 with one step per stage decided
   symbol 1 wrong, and so did the full-length Viterbi).

A run fails if any beat differs, if out_valid is high or low in the wrong
cycle, or if it checked fewer beats, swaps or straddling blocks than planned.

=================== ===== ============== ======== ==========================
Test                Suite P              ACS per  Overlap
                                         stage
=================== ===== ============== ======== ==========================
mlse_p32_a2         ci    32             2        8
mlse_p32_a1         ci    32             1        8
mlse_p64_a2         long  64             2        8
mlse_p64_a1         ci    64             1        8
mlse_p64_a2_o12     ci    64             2        12
mlse_p160_a2        ci    160            2        8
mlse_p160_a1        long  160            1        8
mlse_ser            long  160            2        8
=================== ===== ============== ======== ==========================

Three deliberate test bugs were applied by hand to a copy of the RTL and run
at P = 32 with two steps per stage and seed 1, to show that the testbench
sees them. They are not part of the design or of any build.

=================================================== ================================
Deliberate test bug                                 Result
=================================================== ================================
Every sample of a block takes the tag of the        Decision mismatch at cycle 47
current beat
The soft reset leaves the history in place          Decision mismatch at cycle 2,578
Error magnitude saturated at 62 instead of 63       Decision mismatch at cycle 29
=================================================== ================================

Symbol error rate
-----------------

``mlse_p160_a2`` (``make test``) ends with a symbol-error-rate run. It sends
random symbols through an exact 1+0.6D channel with Gaussian noise,
quantizes them to EQ_W at 16 LSB per level unit and runs them through the
RTL with α = 154/256 and the default levels. The same noisy samples,
unquantized, go through a double-precision detector with the same blocks and
overlaps. SNR is the symbol power over the noise power, 10·log10(5/σ²) with
σ in level units.

The theory curve is the union bound of the 1+αD trellis over its closest
error events. With level spacing 2, an event that moves n consecutive
symbols by one level with alternating signs has
d²/4 = 1 + α² + (n - 1)(1 - α)², and it is possible at a share 2·(3/4)^n of
the positions. Every other event is farther away. So

  SER ≈ Σ n · 2·(3/4)^n · Q(√(1 + α² + (n - 1)(1 - α)²) / σ), n = 1, 2, ...

Note that at α = 0.6 each extra symbol adds only 0.16 to d²/4, so the long
events matter. The one-symbol term alone, 1.5·Q(√(1 + α²)/σ), is about
0.36 dB too optimistic at SER 1e-4.

The test fits a line to log10(SER) against SNR over three noise levels and
reads off the SNR at SER 1e-4. It fails if the RTL needs more than 0.3 dB
above the double-precision detector, or if the double-precision detector is
more than 0.3 dB from the bound. Seed 6, the seed of the test file, gave:

====== ======= ========= ========= ========= =========
σ      SNR     Symbols   RTL SER   Double    Bound
(unit) (dB)                        SER
====== ======= ========= ========= ========= =========
0.3294 16.635  959,984   5.85e-4   5.50e-4   6.94e-4
0.3053 17.295  1,919,984 1.68e-4   1.68e-4   2.06e-4
0.2838 17.929  3,839,984 5.03e-5   4.82e-5   5.51e-5
====== ======= ========= ========= ========= =========

=============================== ===========
Figure at SER 1e-4              SNR (dB)
=============================== ===========
RTL                             17.567
Double-precision detector       17.551
Union bound                     17.653
RTL above double precision      0.016
=============================== ===========

The double-precision detector comes out slightly better than the bound,
which is expected of a union bound at this error rate.

Synthesis
---------

One MLSE lane at the shipped configuration (P = 160, overlap 8) was
synthesized on its own at the ASAP7 slow corner through the project's
synthesis script, with ``ajr_mlse`` as the top, the top-level constraints
and the 3.0117 ns period. No make target runs this, because ``make synth``
takes the whole block. Slack is by ideal clocks, with wires estimated by
fan-out, before any repair.

============== ========= ========= ========== ===========================
ACS_PER_STAGE  Cells     Registers Worst      Worst path
                                   slack (ps)
============== ========= ========= ========== ===========================
2              926,997   92,740    -221       two add-compare-select
                                              steps and the survivor
                                              select
1              987,274   127,092   +152       banks input (1.0 ns input
                                              delay) to a branch metric
============== ========= ========= ========== ===========================

With one step per stage no add-compare-select path is among the 200 worst
endpoints. The worst paths start at ``banks`` with the full input delay of
the top-level ports, while inside the lane the banks come from registers.

At two steps per stage the path runs through two 14-bit additions, two
compares and two selects whose winner fans out to the metric and survivor
multiplexers, and synthesis builds the adders as ripple chains of about
0.9 ns each. A variant that merged each add into its compare as one
four-term sum came out 301 ps short with 14% more cells, so it was dropped.
Two steps do not fit, so ACS_PER_STAGE should be 1 in the shipped build, as
the design review allows. That raises the latency to 36 beats and the swap
guard to 40 beats.

Most of the area is in the 320 branch-metric units per lane (16 squarers of
6 bits each) and the 6 compares of every state and step. The branch metrics
of a sample are formed twice, once in each block that holds it, because the
two blocks need them in different stages.
