Formal proofs and mutants
=========================

Simulation is weakest where a fault needs a rare sequence to show, so we
prove the invariants that matter most for the bonded stream with SymbiYosys
at small sizes: the lane map stays one-to-one, an erased lane carries zero,
deskew keeps every lane's words in order, and no phase code moves more than
4 codes per beat. Separately, a table of deliberate one-line RTL faults
(mutants) measures whether each unit's own tests notice a broken line.

Formal proofs
-------------

Each proof has a harness module in ``formal/`` that instantiates one unit,
drives every input freely and checks the property with immediate assertions,
because Yosys reads the RTL through ``read_slang`` and the proofs take only
immediate assertions or a clocked ``assert property`` of a single expression.
The units' own concurrent assertions sit under ``ifndef SYNTHESIS`` and are
left out of the proofs, because the scripts read the RTL with ``SYNTHESIS``
defined. The harness holds ``rst_n`` low in the first cycle. After that,
reset is a free input, and a property is checked only in cycles where the
unit has been out of reset long enough for the property to make sense (for a
step property, the cycle before too).

``formal/run.sh``, the script for ``make formal``, runs every
``formal/*.sby`` and prints one line per proof, or one per task where a file
has tasks. A single task is named as ``cdr_step:shift0``. A proof passes only
when SymbiYosys reports a full proof. A failure, a time-out or an undecided
induction fails the run. ``FORMAL_JOBS`` sets the proofs that run at once and
``FORMAL_TIMEOUT`` the seconds each may take (1,800 by default).

.. list-table::
   :header-rows: 1
   :widths: 16 16 38 16 14

   * - Proof
     - Unit and size
     - Property
     - Result
     - Run time
   * - ``xbar_map``
     - ``ajr_xbar``, 8 lanes and the spare, P = 16
     - An erased lane's TDATA field is zero. A beat with TVALID low is blank.
       An unflagged lane carries the beat of the physical lane that its map
       entry named in the cycle before, that lane showed the logical lane's
       ID, and the lane is within the active count. No two unflagged lanes
       come from one physical lane, for any map.
     - Proved, k-induction (depth 6)
     - 12 s
   * - ``lane_mgr_map``
     - ``ajr_lane_mgr`` with its commit checker and repair engine, 8 lanes
       and the spare
     - Under any sequence of commits, lane status, repairs, releases,
       link-manager ready and responses (matching or stale), every used map
       entry names a real physical lane, no two entries name the same one,
       and the active lane count stays between 1 and 8.
     - Proved, ABC PDR
     - 20 s
   * - ``deskew_order``
     - ``ajr_deskew``, one logical lane and the spare, P = 16, markers every
       32 beats, a 16-beat buffer, ``DMIN`` = 4, ``SKEW_BEATS`` = 2,
       ``SKEW_MARGIN`` = 1
     - While a lane is aligned it reads out exactly the beat that was written
       ``delay`` + 2 beats earlier, with that beat's own good and marker
       flags, taken from the RAM only in the cycle after its read. The
       joining distance, counted down a beat ahead, equals the read phase
       less the write count while the group is up (also proved, since the
       induction needs it).
     - Proved, k-induction (depth 18)
     - 116 s
   * - ``cdr_step``
     - ``ajr_cdr``, P = 16 (K = 4)
     - Between two beats out of reset, ``pi_code`` moves by at most 4 codes
       (modulo 64), for any detector input, frequency, common step, transfer
       and control. One task per proportional shift (below).
     - Proved, all eight tasks, k-induction (depth 3)
     - 6 s, 16 s, 31 s, 203 s, 179 s, 275 s, 48 s and 107 s for
       ``kp_shift`` 0 to 7, 865 s in all
   * - ``freq_share_step``
     - ``ajr_freq_share``, 8 lanes and the spare
     - Between two beats out of reset, ``ref_pi_code`` moves by at most 4
       codes, for any lane health, tracking, integrators and steps.
     - Proved, k-induction (depth 6)
     - 1 s

Run times are from one run of ``make formal`` with two proofs at a time
(``FORMAL_JOBS=2``), which took 523 s, with other jobs on the machine. On
commit 6be8ecb the same target took 305 s of CPU time and 1,014 s of wall
time at a load average near 30, with every proof passing.

Phase step
~~~~~~~~~~

The clamp of the clock recovery is not a saturation of the computed step. It
compares the unshifted detector sum with the room that F + Ip leaves, scaled
down by the proportional shift, and the phase itself comes from a second
adder tree in which every detector term is shifted before it is added. The
phase step therefore stays within 4 codes only because the second tree equals
the first one shifted, for whatever shift ``kp_shift`` selected. With the
shift free, no solver closed that equality: yices had not finished after 13
minutes at K = 4 in an earlier attempt, and bitwuzla was stopped after 8
minutes even at K = 1.

The harness therefore splits the proof by the shift. It registers the shift
that the unit used for each step from ``kp_shift`` two beats earlier (values
from 7 up act as 7, and so does reset), and task ``shiftN`` checks only the
steps made with shift N. The split is taken from the inputs alone, so the
eight tasks together check every step whatever the unit does with
``kp_shift``. If the unit took the shift at another time, the tasks would
still cover every step but would lose their speed. The harness binds only to
the unit's ports, so internal changes to the clock recovery need no change
here.

With the shift fixed, every task closes. The tasks for ``kp_shift`` 3, 4
and 5 (a proportional shift of 11, 10 and 9 at K = 4) take the longest,
3 to 5 minutes each. On a loaded machine they were stopped unfinished
several times, after up to 16 minutes, before a quieter run closed them. A
time-out still fails the run, but it points at a busy machine before it
points at the design. The depth of 3 is
enough because the check of a step needs only the two beats before it, in
which the registered room and shift settle to the values that F + Ip and
``kp_shift`` give them. CI runs all eight tasks.
The same property runs as ``a_code_move`` in every simulation of the unit.

Deskew ordering
~~~~~~~~~~~~~~~

The deskew harness writes a tag into every beat, the number of the cycle in
which the beat was written, together with the good and marker flags that the
lane stores with it. It then checks the read side against the tag and flags.
Because an aligned lane's delay is fixed, consecutive aligned beats carry
consecutive tags, so its unflagged words leave in write order and none is
lost or duplicated. The flags travel with their own word, so a beat written
as bad is never read out as good.

The check skips beats that were written before the last reset, because reset
clears neither the RAM nor the old contents' place in it. A second assertion
proves that this never matters for traffic: an aligned lane only reads beats
written since the last reset, and only once its two-beat read pipeline has
filled with the new delay. Three more assertions state invariants of the
group and lane state that k-induction needs (a lane that is not idle belongs
to an up group with a delay of at least ``DMIN``, a pending lane is still
before its first group check, and the group checks markers two beats after
its read phase). They are proved along with the rest.

What the proof does not cover: a lane that drops out and rejoins with another
delay is flagged in between, and we rely on the next group check coming a
full marker period later to rule out a replayed word. That argument is not
part of the proof.

Sizes
~~~~~

The proofs run at small sizes. The crossbar and the lane manager run with the
full lane count, but the beat is 16 symbols instead of 160. Deskew runs with
two physical lanes, a 16-beat buffer and a 32-beat marker period instead of
256 and 4,096 beats, which keeps the ratios that the unit's build checks ask
for. With ``DMIN`` below 4 the read pipeline would not have filled by the
first group check, so the proof does not cover smaller minimum delays.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property also runs as a concurrent assertion in the unit, so
that the simulator checks it in every test that instantiates the unit.

========================== ==================================================
Proof                      Concurrent assertion in the unit
========================== ==================================================
``xbar_map``               ``erased_lane_is_zero``, ``idle_beat_is_blank``,
                           ``unflagged_from_mapped_lane`` (data and ID of the
                           mapped lane), ``unflagged_lane_counted`` and
                           ``unflagged_sources_distinct`` in ``ajr_xbar``
``lane_mgr_map``           ``a_map_one_to_one`` and ``a_lanes_in_range`` in
                           ``ajr_lane_mgr``
``deskew_order``           ``aligned_read_in_order`` and
                           ``aligned_reads_fresh`` in ``ajr_deskew_lane``,
                           ``distance_ahead`` in ``ajr_deskew``
``cdr_step``               ``a_code_move`` in ``ajr_cdr``
``freq_share_step``        ``a_ref_code_step`` in ``ajr_freq_share``
========================== ==================================================

Both kinds of simulator build evaluate these assertions. The test runner
adds ``--assert`` to every C++-harness build (the top-level tests and
the coverage builds), and the simulator's one-step compile and run of the
SystemVerilog testbenches checks concurrent assertions without an option. We
showed this once on a copy of the repository in ``build/``, in which
``unflagged_lane_counted`` was broken so that it fails on every unflagged
beat (the counted flag of each lane was tied low). In that copy
``top_commit_reject`` stopped at the first failure of the assertion, in
beat 8,426 right after the group came up, and failed with a non-zero exit
code, and ``bond_map_changes``
reported failures of the assertion from its first unflagged beat on, ran to
its end and failed with exit code 1, although its testbench had printed
``TEST PASSED``. The same two tests pass
on the design. The simulator's make include needed no change.

Mutants
-------

A mutant is a deliberate test bug: one RTL line changed by one operator. It
is applied to a copy of the repository, never to the working tree, and the
unit's own tests are run against that copy. A mutant is killed when one of
those tests fails through an assertion, ``$error``, ``$fatal`` or the
testbench's cycle watchdog. A build error or a wall-clock time-out is not a
kill.

Drawing
~~~~~~~

``mutants/draw.py`` lists the statement lines of every unit in ``rtl/``
from a committed revision. The package, declarations, assertion blocks,
every line of a reset branch and every assignment of a bare constant are
left out, because a reset value or a default that the next lines overwrite
gives a fault that no test can see. Rows drawn before this rule stay in the
table. The remaining lines are sorted into control lines (conditions, state
machines, counters, enables, handshakes) and data lines.
Each list is shuffled with ``shuf`` using a byte stream from a fixed seed as
its random source, and the first 15 lines of each that can take a fault are
kept. A line's fault is the first operator in this fixed list, starting from
the row's own place in the list, that applies to the line:

== ======================= ==================================================
#  Operator                Change
== ======================= ==================================================
1  ``eq_to_ne``            ``==`` becomes ``!=``
2  ``ne_to_eq``            ``!=`` becomes ``==``
3  ``lt_to_le``            ``<`` becomes ``<=``
4  ``gt_to_ge``            ``>`` becomes ``>=``
5  ``ge_to_gt``            ``>=`` becomes ``>``
6  ``add_to_sub``          binary ``+`` becomes ``-``
7  ``sub_to_add``          binary ``-`` becomes ``+``
8  ``and_to_or``           ``&&`` becomes ``||``
9  ``or_to_and``           ``||`` becomes ``&&``
10 ``negate_condition``    ``if (c)`` becomes ``if (!(c))``
11 ``flip_constant_bit``   the lowest bit of a constant is flipped
12 ``index_off_by_one``    ``[i]`` becomes ``[i + 1]``
13 ``bitand_to_bitor``     binary ``&`` becomes ``|``
14 ``drop_not``            a ``!`` is removed
== ======================= ==================================================

Only the first match on the line is changed. The table
``mutants/table.csv`` keeps the id, class, unit, file, line, operator, old
text, new text, the unit's tests (name patterns for
``dv/run_tests.sh ci``, cheapest first), the outcome and a note. The table is committed
before any run. A row leaves it only if it does not build or its line is
gone, and a later draw only adds rows, up to 15 of each class.

Running
~~~~~~~

``mutants/run.sh``, the script for ``make mutants``, takes the rows of the units
listed in ``mutants/units.txt`` (or the units given on its command line).
A unit is listed once its own ci tests pass. The runner runs the mutants
in parallel, as many as ``nproc`` gives (or ``JOBS``), each on its own copy,
and writes the outcome column. A mutant's tests run one at a time in the
order of the row's patterns and stop at the first test that fails a check,
because one such test decides the outcome. The patterns name each unit's
tests from the cheapest to the dearest in the simulator (``mlse_p32_a2``
before ``mlse_p160_a2``, for example) and end with the unit's whole
pattern, so every test of the unit still runs on a survivor. After the
mutants, each test that killed one runs on an unmutated copy, and a kill
by a test that fails there too is an error and fails the run. A mutant is
applied at its recorded line when that line still has the row's text. Otherwise the runner looks for
the text elsewhere in the file and takes it only if exactly one line has it,
so a line that has moved still counts. A text that now stands on several
lines, none of them the recorded one, is reported as ambiguous, and the
row's line must be updated by hand. The runner fails on any survivor that is
neither waived nor listed as a known survivor, any mutant that does not
build, any time-out, any line that is gone and any ambiguous line.

The runner used to take the nearest of several identical lines. As the
files grew, that sent two rows to another line than the one drawn. ``m09``
was drawn as the lock filter's clear of ``dwell`` on a beat that is not
below the threshold and ran as the reset value of ``dwell``, and ``m35`` was
drawn in the hold branch of the health monitor and ran in its reset branch.
We found this by reading each row's line at the revision it was drawn from.
Both rows, and ``m34``, whose text now stands on two lines, carry their
lines in the present files.

Results
~~~~~~~

The first draw gave 30 rows, 15 of each class. Five rows have left the
table since, as the rules allow: ``m21``, ``m24`` and ``m26`` do not build
(each indexes one past the end of an array, which the simulator had
accepted until the runner began to compile every mutant on its own first),
and the lines of ``m28`` and ``m30`` are gone after the register block began
to register its request. One row left earlier because its line was rewritten.
Later draws added ``m31`` to ``m36`` in their place. The lines of ``m01``,
``m17`` (register block) and ``m16`` (deskew buffer) went when the register
block came to decode its request in the setup phase and the deskew buffer
to form the joining delay once for all lanes, and a draw from that commit
added ``m37`` to ``m39``. The lines of ``m15`` and ``m18`` (clock recovery)
went when a lock loss came to hold the frequency and the transfer came to
enter the integrator's low bits only, and a draw from that commit added
``m40`` (frequency sharing) and ``m41`` (lane). The line of ``m27`` (timing
branch) went when the branch came to start from the ADC word, and a draw
from that commit added ``m42``, which fell in the MLSE. The lines of
``m38`` and ``m40`` (frequency sharing) went when the unit came to register
the transfer it hands to the lanes, and a draw from the merged commit added
``m43`` (deskew lane) and ``m44`` (marker unit). The default seed's second
line and the next one drawn with ``--seed "aljanah-rx mutants 2"`` (in the
timing branch and the front end) gave mutants that do not compile, so they
left the table and ``m44`` came from ``--seed "aljanah-rx mutants 3"``.
``m43`` survives the deskew and bonding tests and is waived as the table's
second waiver: it changes a select between two held flags that are equal
in every cycle in which the select is used, as long as the common write
counter advances every cycle, which holds in the deskew buffer but not for
the lane alone, so no proof was run. ``mutants/units.txt``
lists every unit, since the ci tests of each now pass on the committed design.

A full run of ``make mutants`` with two mutants at a time (``JOBS=2``) took
16 minutes on the final design with other jobs beside it. Of the 30 rows,
24 were killed, 3 proved equivalent (below), 2 waived and 1 (``m19``) left
as a known survivor. The proof of ``m19`` came later and ran with the MLSE
rows alone (``mutants/run.sh mlse``, one mutant at a time, 2 minutes), which
gave ``m19`` as equivalent and ``m32`` and ``m33`` as killed. So 24 rows are
killed, 4 are proved equivalent and 2 are waived. After ``m27`` left, the
MLSE rows were run again alone (``mutants/run.sh mlse``, one at a time), and
``mlse_p160_a2`` kills ``m42`` (drawn as ``m40`` on its branch). The full
run of the merged table is the one in CI, whose count the README gives.

With the cheapest tests first and the unmutated copy running only the
killing tests, ``make mutants`` took 952 s of CPU time on commit 6be8ecb
(one mutant at a time), against 1,217 s on d5a3afa (three at a time), for
the same 24 killed, 4 proved equivalent and 2 waived. The four equivalence
proofs take about 370 s of either figure.

The test ``dv/csr/mutant_csr_lanes.test`` was added for
two earlier survivors that routed one lane's CSR field to the next lane, the
top-level register test loads a bank through the shadow and reads it back
from the active bank, which kills ``m20``, and the clock-recovery unit test
now models the lock filter beat by beat and compares ``cdr_lock`` with the
model, which kills ``m09``. That mutant leaves the lock filter's count at
all ones after a beat above the threshold, so the count wraps to zero on
the next beat and lock comes one beat late, which the old test's window of
430 to 520 beats did not notice.

======= =========================== ==================================================
Row     Change                      Why no test kills it
======= =========================== ==================================================
``m05`` ``duplicate_seen`` resets   The lane status resets too, so ``duplicate`` is
        to all ones                 zero in the first cycle and ``duplicate_seen`` is
                                    rewritten before the interrupt reads it.
``m07`` ``in_reset`` resets to      The lane status resets too, so ``healthy`` and
        zero                        ``relocked_own`` are low in the first cycle
                                    whatever ``in_reset`` holds.
``m19`` The MLSE's starting path    Every state starts from the same metric whatever
        metric is all ones          the constant, and the wrapping compares see only
                                    differences.
``m31`` ``need_phys`` defaults to   ``need_phys`` is read only when ``need`` is set,
        all ones                    and the search loop has then overwritten it.
``m36`` ``lowest`` defaults to all  ``lowest`` is read only when ``lowest_valid`` is
        ones in ``ajr_freq_share``  set, and the search loop has then overwritten it.
======= =========================== ==================================================

All five look equivalent to the design by the reasoning in the table, so no
test can kill them. Three of them are proved equivalent by eqy, and ``m19``
by SymbiYosys.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A survivor whose row has a file ``mutants/proofs/<id>.eqy`` is proved
against an unmutated copy of the design by ``mutants/run.sh`` right after
its tests pass, and its outcome is then ``equivalent``. Each proof reads the
unit at its shipped size on both sides, leaves the mutated register or
signal unmatched, keeps every other register, wire and output matched, and
puts the whole unit into one partition, which eqy's ``sat`` strategy proves
by temporal induction of depth 4. One partition matters: split per output,
the partition that holds the interrupt of ``m05`` sees the lane status only
as a free input and loses the fact that it is reset, so it cannot be
proved. As a check that a proof can fail, the same flow does not prove the
killed mutant ``m10``.

eqy matches signals of the two copies as equal, and ``m19`` keeps no
metric equal to the design's, so its proof is a SymbiYosys file,
``mutants/proofs/m19.sby``, with the same ``@GOLD@`` and ``@GATE@``
placeholders. The runner runs every task of such a file, and the row is
``equivalent`` only if every task passes.

======= ============================================= ================
Row     Proof                                         Result
======= ============================================= ================
``m05`` ``ajr_lane_mgr``, ``duplicate_seen``          proved
        unmatched
``m07`` ``ajr_lane_mgr``, ``in_reset`` unmatched      proved
``m36`` ``ajr_freq_share``, ``lowest`` unmatched      proved
``m19`` ``ajr_mlse_block``, miter of the two copies,   proved
        metrics related by the start offset (below)
======= ============================================= ================

Before the runner's line-finding rule changed, ``m09`` ran as the reset
value of ``dwell`` and survived. That fault cannot be seen either, because
``tracking`` resets low and the lock filter's not-tracking branch rewrites
``dwell`` at the first edge out of reset. Two Yosys ``sat`` checks on two
copies of the clock recovery showed part of it: the outputs agree in any
cycle with reset asserted, and a copy with the not-tracking clear broken is
caught by the second check, which compares every register after the first
edge out of reset. On the fault itself that second check (1.5 million
variables over three steps) was stopped after 15 minutes. The fault is no
longer a row, so nothing in the project depends on it.

The sign-off rules allow two waived survivors. ``m31`` is waived in the
table, because it is the same circuit by inspection (a default that no path
reads). ``m27``, a cast whose extra bits were cut off again, was waived in
the same way until its line went.
Any other survivor fails the run, unless the table marks it as a known
survivor. No row is marked so now. Four of the five survivors change a reset
value or a default that is overwritten before use, so later draws leave such
lines out (see "Drawing").

MLSE start metric
^^^^^^^^^^^^^^^^^

``m19`` starts the four states of a block at all ones instead of zero. The
block has no feedback, and each compare in ``ajr_mlse_min4`` takes the sign
of the wrapped difference of two candidates, so moving the four metrics of
a step by one common amount changes no winner. The winning candidate moves
by the same amount, so the next stage again holds the design's metrics plus
that amount, with the same survivors. This needs exactly one winner per
state, because the minimum is an OR of the winning candidates, and that in
turn needs the four metrics of every step to lie within one branch range
(4,095 at the shipped 6-bit error magnitude) of each other.

The proof is split into three contracts about single steps and a miter of
two whole blocks that assumes them. Each contract is written once, as a
module with a ``PROVE`` parameter in ``formal/``, which asserts it in its
own task and assumes it in the miter, so the text that is used is the text
that is proved. All tasks are proved by k-induction of depth 1 (the three
contract tasks are combinational).

.. list-table::
   :header-rows: 1
   :widths: 12 58 14 16

   * - Task
     - Property
     - Engine
     - Run time
   * - ``window``
     - An add-compare-select step whose four metrics lie between 0 and
       4,095 gives every state one winner, and its outputs lie between the
       lowest input and 4,095 above it.
     - bitwuzla
     - 6 s
   * - ``shift``
     - Two steps with the same branch metrics whose metrics differ by one
       common offset pick the same winners and survivors, and a state with
       one winner moves its output by the offset. Two final minimums whose
       candidates differ by one offset pick the same winner.
     - yices
     - 3 s
   * - ``step``
     - The window contract seen from any base B. If the four metrics lie
       within 4,095 above B, every state has one winner and the outputs lie
       within 4,095 above B plus the lowest of the four distances. Proved
       from ``window`` and ``shift``, which it assumes.
     - bitwuzla
     - 7 s
   * - ``block``, ``block_pair``
     - Miter of the design's ``ajr_mlse_block`` and the mutated copy's, fed
       the same samples, tags, expected levels, valid and reset. At every
       stage loaded since the start, the copy's four metrics are the
       design's plus the common start offset, the survivors are equal, and
       the design's metrics lie within 4,095 above a base that the harness
       carries along (each step adds the lowest distance). The decisions
       are equal from the cycle after the last stage has been loaded. The
       start offset is read from the two copies' stage 0, and all four
       states must share it. Assumes ``step`` on every step of the design,
       and ``shift`` between each pair of steps and between the two final
       minimums.
     - yices
     - 31 s, 22 s

The miter takes only ``rtl/ajr_mlse_block.sv`` from the mutated copy,
through a library and a configuration (``formal/mlse_offset_cfg.sv``), and
every other file from the design, since ``m19`` changes only that file. The
block has no reset on its sample lines and branch-metric registers, so the
miter assumes that both copies power up with the same contents there, and
the script merges these identical registers of the two copies into one. The
metric, survivor and decision registers power up free. Along the way the
miter shows that the design's metrics stay within the window at every
loaded stage, so every step has one winner per state, which is what
``a_winner_onehot`` checks in simulation. The runner starts the five tasks
side by side. The run times in the table are from the run of the MLSE rows
given under "Results", in which the five took 32 s together.

The contract tasks run at the shipped widths (12-bit branch metrics, 14-bit
path metrics). The block tasks run with 4 decided steps and 2 overlap steps
on each side, with one step per stage (``block``) and two (``block_pair``),
where the shipped block has 16, 8 and one step per stage. This covers the
shipped block because the relation at stage s + 1 follows from the relation
at stage s and the contracts alone, for any branch metrics, and the only
part of a stage that depends on its place in the block is the survivor
column that it writes, which is the same in both copies. A longer block
repeats the same stage.

The file also holds four tasks, ``shipped1`` to ``shipped4``, that run the
miter at the shipped size and that the runner leaves out for their run
time. Each checks a range of stages (0 to 8, 9 to 16, 17 to 24, and 25 to
32 with the decisions) and assumes the relation at the stage before its
range, which the task before proves. Run by hand in the copy that the runner
leaves for ``m19``, two at a time (``sby -j 2 -f --prefix shipped proof.sby
shipped1 shipped2 shipped3 shipped4``) after the run of the MLSE rows, the
four passed in 270 s. As a single
task over all 33 stages, the miter was stopped after 9 minutes in its
induction step. In earlier runs at 4, 8 and 16 steps, the induction step had
taken 3, 9 and 60 s.

As a check that the proof can fail, a copy of the block in which a decided
step writes level + 1 instead of level into its survivor column is not
proved (the induction fails, and a bounded run of 12 cycles shows the
survivors differing), and the ``window`` task fails at once when its window
is made twice as wide.

Several direct forms did not close. One step with its base free, proved
without the split into ``window`` and ``shift``, was stopped after 4
minutes with yices and with bitwuzla at the shipped widths. With the four
metrics related pairwise instead of by a base, bitwuzla needed 72 s at 3-bit
errors and yices was stopped after 2 minutes. The engines differ by task:
yices was stopped after 5 minutes on ``step`` and bitwuzla after 6 minutes
on ``shift``. In the miter, a check that the two copies' sample lines agree
once filled, without the merge, was stopped after 2 to 3 minutes even at 4
steps, because the solver must show for every step that two equal inputs
give two equal squares. Earlier attempts, one step with an offset lemma and
a four-step block at 3-bit errors, had run past 10 and 15 minutes.
