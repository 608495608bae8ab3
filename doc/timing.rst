Synthesis and timing of one lane
================================

One physical lane (``ajr_lane`` at P = 160, 12 taps and the default
configuration) was synthesized as a whole at the ASAP7 slow corner for the
3.0117 ns period, with the project's constraints and no layout. The lane is
built flat, so synthesis sees every path across unit borders as it is, and
the worst slack of each unit is then read from the registers inside that
unit. The run takes about 5 minutes and 5 GB on three threads:

.. code-block:: sh

   make synth SYNTH_TOP=ajr_lane SYNTH_KEEP= SYNTH_THREADS=3 \
     SYNTH_SCRIPT=tools/synth_units.tcl

The script runs the same synthesis as ``make synth`` and adds
``units.txt`` (worst slack and end point per unit) and ``unit_paths.txt``
(the worst path of each unit) to the output folder. The tools and their
versions are listed in tools/.

Reading the figures
-------------------

Synthesis gives two figures. The layout estimate counts estimated wires,
the clock tree and the buffers that layout adds, and synthesis sizes cells
down for area until that estimate just meets the clock. The slack before
repair is the same netlist timed with ideal clocks and wires by fan-out
alone. It is the pessimistic one, and it sits about 100 to 150 ps below the
estimate on a unit whose clock is loose, because the area recovery spends
exactly that margin. A unit that is negative before repair can therefore
still meet the clock after layout, but one that is far negative will not.

The constraints put 1.0 ns of input delay on every lane input. Inside the
chip ``lane_cfg`` and the other configuration inputs come from registers of
the register block, so paths that start at them are pessimistic here.

Results
-------

The lane comes to 1,372,462 cells, 163,737 of them registers. It meets the
clock by the layout estimate with 21 ps to spare, and its latest path by the
estimate runs from the timing branch's ``pd`` register through the loop
stage of clock recovery to ``phase``. Before repair the units come out as
follows.

============== ============ ==========================================
Unit           Slack before End point
               repair (ps)
============== ============ ==========================================
ajr_frontend   -184         ``fe_data``
ajr_ffe        +715         ``products``
ajr_slicer     -453         ``pd``
ajr_adapt      -194         ``tap_acc``
ajr_mlse       +571         ``branch_q`` of a trellis block
ajr_cdr        -234         ``base`` (F + Ip)
ajr_marker     +123         ``hit_seq`` of the marker search
ajr_health     +739         ``window_count``
============== ============ ==========================================

The figures before repair move by 100 to 200 ps from one run to the next when
only a small part of the text changes, because area recovery starts from
another draw. A run one commit earlier, which differed only in the valid gate
of ``ajr_cdr``, gave -481 for the timing branch, -223 for adaptation, -123
for clock recovery and -86 for the marker search, and met the estimate with
45 ps to spare.

An earlier run that kept every unit as its own module missed the estimate by
120 ps on the same ``pd`` to ``phase`` path. A kept module is built with a
guessed share of the period at its borders, and the path from the timing
branch's register into the loop stage crosses one, so we take the flat build
as the figure for the lane.

Worst paths of the units that miss
----------------------------------

Each path is given by its start and end point. Three of the four start at a
configuration input, which carries the full 1.0 ns input delay here.

============== ========================================= ==========================
Unit           Start point                               End point
============== ========================================= ==========================
ajr_slicer     ``u_slicer.thresholds`` register          ``u_slicer.pd`` register
ajr_cdr        ``lane_cfg.cdr_ki_shift`` (input)         ``u_cdr.base`` register
ajr_adapt      ``lane_cfg.train_en`` (input)             ``u_adapt.tap_acc``
                                                         register
ajr_frontend   ``lane_cfg.fe_offset`` (input)            ``u_frontend.fe_data``
                                                         register
============== ========================================= ==========================

The timing branch misses by far the most, and its path runs between two of
its own registers, so no input delay explains it. In clock recovery the
worst path is the integrator's, from the integral gain setting to F + Ip,
and not the loop stage. The
loop stage is still the latest path of the lane by the estimate.

The detector at one add-compare-select step per stage (the default) has
+571 ps of slack before repair in this run, so one step per stage fits
with room to spare. Two steps per stage were not run in the lane.

Clock recovery alone
--------------------

The loop stage of ``ajr_cdr`` sums the detector over the K positions, adds
the proportional term to F + Ip, clamps the step and accumulates the phase,
all within one beat, which is what keeps the round trip of the timing loop
at 5 beats. Synthesized alone (``make synth SYNTH_TOP=ajr_cdr SYNTH_KEEP=``),
every input has the 1.0 ns input delay, so the stage must fit in about
2 ns. The shortest period that a build for speed reaches is measured with
``make synth SYNTH_TOP=ajr_cdr SYNTH_KEEP= SYNTH_SCRIPT=tools/synth_period.tcl``,
which keeps the input delay at its share of the period.

The detector tree used to form each term as a level multiple of the error
(±err or ±3·err), negate it and multiply the sum by three. Each multiple and
each negation was a carry chain of its own in front of the tree. The tree
now forms 3·v·err directly as ±(err + err·2^j), with j = 3 for the outer
levels and j = 1 for the inner ones, and writes a negative term as the
complement of both parts plus their ones. For example, a decision on level
+3 with an error of 5 gives the parts 5 and 40, which sum to 45. On level -1
the parts are ~5 = -6, then ~5 shifted by one with the first part's one in
its empty low bit (-11), and the shifted part's own one (2), which sum to
-15. All 96 parts go into one flat sum, which synthesis
builds as one carry-save tree with a single carry chain. The valid bit acts
on the shifted sum instead of on every part, so it does not fan out into the
tree. The results are bit-exact, and the clock-recovery and timing-loop
tests (``dv/run_tests.sh ci 'cdr*'`` and ``'timing*'``) pass unchanged.

============================= ======== ============ ============ ==========
Version                       Cells    Slack by     Slack before Shortest
                                       layout       repair (ps)  period
                                       estimate                  (ps)
                                       (ps)
============================= ======== ============ ============ ==========
Level multiples and negations 5,461    +15          -129         2,901
One flat sum of parts         5,665    +26          -44          2,628
============================= ======== ============ ============ ==========

The shortest period varies by a few percent with the order in which
synthesis meets the gates, so differences of some tens of picoseconds
between runs are noise. The gain of about 270 ps is not.

Known limits
------------

* Every figure is from synthesis alone. No layout of the lane has been run.
* Only the slow corner was timed, for setup. Hold is not checked before the
  clock tree is built.
* The lane was synthesized once, at the default configuration. Small builds
  and the shared units outside the lane (``ajr_top``, deskew, crossbar,
  register block) are not part of these figures.
* The figures before repair of the timing branch, adaptation, the front end
  and clock recovery are negative, and the lane meets the clock by the
  estimate only. Whether it meets after layout is open.
