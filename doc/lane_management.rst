Lane management, health and frequency sharing
=============================================

Three shared or per-lane control units decide which physical lane carries
which logical lane, when a lane is no longer fit to carry one, and how the
lanes share one frequency estimate. The health monitor (``ajr_health``)
sits in every lane and judges it. The lane manager (``ajr_lane_mgr``) owns
the active map and repairs failed lanes through the link manager. Frequency
sharing (``ajr_freq_share``) holds the common frequency F and elects the
lane that drives it. None of them is on the data path, and none can stall
anything.

Health monitor
--------------

The monitor takes the timing branch's K positions per beat and the lane's
status bits, and produces the MSE, the ``failed`` state, the fast
``quality_ok`` flag with ``quality_restart`` and ``quality_hold``, which
tell the lane what a drop does to it, and three flags for software,
``quality_alarm``, ``acq_failed`` and ``quality_timeout``. Beside it in every lane, the phase watch
(``ajr_phase_watch``, below) compares the lane's phase with the common
phase.

MSE
~~~

Every beat the squares of the K slicer errors are summed, and the sums are
accumulated over a window of 2^``mse_window_log2`` beats. At the window end
the total is shifted right by log2(K) + ``mse_window_log2``, which is the
mean square per position, and published on ``mse``. There is no divide,
because K is a power of two in every build.

The squares take one stage and the sum another, so the window runs two
beats behind the input. Counting the first cycle after a reset as cycle 0,
the window that ends in cycle n (where n + 1 is a multiple of the window
length) covers the beats presented in cycles n - 1 - 2^w to n - 2, and its
MSE is on the output from cycle n + 1. Beats without ``pd_valid`` add zero
but still count towards the window. A change of ``mse_window_log2`` restarts
the window as the soft reset does. In the first cycle with the new value
the running window is dropped without a compare, and the cycle after it
counts as cycle 0 of the first new window, which is never counted towards
recovery, as after a reset. The MSE output keeps the last published value
until that window ends. The window restarts in the same way in the cycle in
which an acquiring lane comes up through its good state (below). Before this, the running window went on with the
new length, so a window shortened under traffic ended at once with the sum
of the long one and failed the lane on its MSE.

Failure and recovery
~~~~~~~~~~~~~~~~~~~~

The monitor has three states: acquiring (after ``rst_n`` or the lane's soft
reset), up and failed. The causes below fail only a lane that counts as up,
so a lane that is still acquiring never raises a failure just because its
loops have not settled yet. A lane counts as up from the first cycle in
which its good state (``good``) is high, because the crossbar passes its
data as good from that beat on. The monitor is up from the next cycle. A
lane that is not good can also come up, from acquiring or failed, at the end
of a window in which every beat was healthy and whose MSE is not above
``mse_thresh``. A beat is healthy when ``pd_valid``, signal detect and CDR
lock are high, the lane is marker-locked and it is not in quality hold. An
unmapped lane needs no marker lock, because the partner may send nothing on
it, and it could otherwise never become a spare again. A lane that is
acquiring and has never been good can only be failed by the acquisition
timeout and the quality limit described after the table.

A lane that counts as up is declared failed, with a one-cycle
``failed_event``, in the cycle after any of these is seen:

============================= ===============================================
Cause                         Condition
============================= ===============================================
MSE                           The MSE published at a window end is above
                              ``mse_thresh``
CDR lock                      ``cdr_lock`` is low
Signal detect                 ``signal_detect`` is low
Bad markers                   The bad marker that makes the run of bad
                              markers reach ``bad_marker_thresh`` (a good
                              marker ends the run, and 0 turns this off)
============================= ===============================================

Only the MSE of a window that began while the lane was up is compared. When
an acquiring lane comes up through its good state, which is first high in
cycle g, the running window is dropped without a compare in cycle g, and the first window starts in
cycle g + 1, so its MSE is compared in cycle g + 1 + 2^w. The other causes
apply from cycle g itself. For example, if the lane is first good in cycle g
and signal detect is low from cycle c > g on, the lane is failed from cycle
c + 1, as a lane that came up through a healthy window would be, and the
lane manager can repair it at once.

The window in which a failure was declared never counts towards recovery,
so a failed lane stays failed for at least one full window of good health.
While the lane manager asserts ``hold_failed`` for the lane, a failed lane
does not recover at all (see the repair section for why).

Acquisition timeout
~~~~~~~~~~~~~~~~~~~

A lane that is dead from reset (no signal, or a clock recovery that never
locks) is never good and never comes up, so none of the causes above can
fail it, and the lane manager would never repair it. The monitor therefore counts, while it is
acquiring, the beats in a row without CDR lock: the count starts at zero in
the first cycle after ``rst_n`` or the soft reset, restarts whenever
``cdr_lock`` is high, stops at 65,535 and is cleared when the lane comes up.
A mapped lane whose count has reached ``acq_timeout`` is declared failed,
with ``failed_event``, in the next cycle, and ``acq_failed`` rises with the
failure. With a timeout of N beats and no lock, a lane mapped from reset is
failed in the (N + 1)th cycle after reset. An unmapped lane keeps counting
and is declared failed in the cycle after it is mapped, if its count has
reached the timeout by then; an idle spare is therefore never failed by the
timeout, and a dark lane that software maps is failed at once. A zero
``acq_timeout`` turns the check off.

The lane then recovers as any failed lane does, at the end of a window of good
health, and ``acq_failed`` falls with the failure. ``acq_failed`` also clears
on ``rst_n`` and the soft reset. The register default, 30,000 beats, is the
cold-lock bound of the requirements: ``top_lock_time`` measures cold lock of
every lane at +200 ppm in 5,133 beats on the shipped build (the run of this
change), so a lane still unlocked after 30,000 beats is dead.

Quality limit
~~~~~~~~~~~~~

A lane in quality hold (below) keeps its marker lock and CDR lock, so none
of the causes above fails it, and a lane whose signal has degraded for good
would stay erased without a repair. The monitor counts the cycles in quality
hold with ``cdr_lock`` high, saturating at 65,535, and declares the lane
failed, with ``failed_event``, in the cycle after the hold cycle that takes
the count to or past ``quality_limit``. ``quality_timeout`` rises with that failure,
and clears on recovery, ``rst_n`` and the soft reset, as ``acq_failed``
does. The limit fails an up lane and an acquiring one (a lane held since
before it was ever good has not come up), mapped or not.

The count is cleared by ``rst_n``, the soft reset, and a good marker at the
locked position written while the lane is good, when the lane has stayed
good since the previous such marker. The monitor takes the lane's good
state as ``good`` for this, and keeps a flag that is set at a good marker of
a good lane and cleared by any beat that is not good. Leaving the hold does
not clear the count. A lane that drops into the hold again before it has
passed a whole marker period of good beats therefore goes on from its old
count, which is what a lane that falls in and out of the hold at a poor SNR
does. The default of 12,288 cycles is three marker periods: a transient that
the lane rides with its clock recovery locked ends well inside one period,
and then the hold ends at the next marker. A zero limit turns the check
off. For example, with a limit of 300 the lane test below lowers the
error-energy limit under the lane's own noise right after a marker, the
hold starts 2 cycles later, and the lane is failed exactly 300 cycles after
the first cycle of the hold.

The limit catches a lane that the hold keeps erased most of the time, not
one that falls into it now and then. In ``top_quality_limit`` a lane of
the 2 + 1 build at 16 dB is failed after about 12,282 held cycles and
repaired onto the spare. At 17.5 dB the error-energy check fires only now
and then: in a run by hand of 167,500 beats with the default limit the
lane read not good in 17% of its ``LANE_STATUS`` reads and was never
failed, and, as "Error energy" says of a lane below the operating SNR, it
left single wrong symbols unflagged in between.

Fast quality detector
~~~~~~~~~~~~~~~~~~~~~

``quality_ok`` drops for one cycle or more when any of these holds:

* in four consecutive beats, at least ``burst_thresh`` of the K positions
  per beat have a slicer error above 16 LSB in magnitude, which is half the
  level spacing of the default levels (a ``burst_thresh`` of 0 turns this
  check off),
* the eye has closed: the squared slicer errors of the last W beats reach
  ``closed_thresh``/4 times the lane's own average (below),
* the error energy of a CDR-locked lane has reached its absolute limit:
  the clipped squared errors of the last eight beats reach
  ``energy_limit`` per error (below),
* the sampling phase of a lane with CDR lock and marker lock has moved off
  the eye centre: clock recovery's detector sum over the last beats that
  hold 128 positions reaches ``excursion_limit`` per 16 positions in
  magnitude (below),
* in three consecutive beats, no position has a decision on an outer level.
  A dead input that swings between the inner levels would otherwise look
  like a locked lane with a small error.

The lane clears its good state in every cycle in which the flag is low.
What else the drop does depends on the check and on the lane (see "Quality
hold" below): a dead input, or any drop of a lane without CDR lock or
without marker lock, raises ``quality_restart`` with the drop, and the lane
restarts its marker hunt, so it stays erased until it is marker-locked
again. Any other drop puts the lane in quality hold. ``quality_alarm``
rises with a drop that takes a marker-locked lane down and holds until the
lane leaves quality hold or the marker lock rises again (or ``rst_n`` or
the soft reset), so software sees why the lane went down. On a relock it
reads clear from the cycle in which the lock rises, not the cycle after,
because the marker unit gives the lock one cycle ahead (``locked_next``).
At the end of a hold it reads clear from the cycle after the ending marker.
Drops during acquisition, before the lane has locked, do not set it. The
lane wrapper also takes a lane with ``quality_alarm`` or in quality hold
out of the healthy lanes that frequency sharing elects its master from, so
a master whose input dies stops leading the common phase within a few beats
(see "Phase watch").

Quality hold
^^^^^^^^^^^^

A quarter-UI step of the partner's phase, or a short burst of noise, closes
the eye of a lane for a few beats while its clock recovery stays locked.
The symbols of those beats can be wrong, but the lane's alignment has not
moved. Restarting the hunt erased such a lane for two marker periods or
more (4,656 to 8,238 beats per quarter-UI step on the design before the
hold), so the lane now keeps its lock and is only held erased:

* A closed-eye, error-energy, phase-excursion or burst drop of a lane that
  is marker-locked and has CDR lock, both in the cycle of the check, starts
  the hold. The phase-excursion check runs only on such a lane, so every
  drop of it starts the hold. The
  hold is up (``quality_hold``) from the cycle in which ``quality_ok`` is
  low, and the lane's good state stays low while it is up.
* The hold ends in the cycle of ``good_marker`` with ``marker_lock`` and
  ``cdr_lock`` high and ``quality_ok`` high in that cycle and the 127
  before it (``HOLD_QUIET``, a counter of the cycles since ``quality_ok``
  was last low). ``quality_hold`` is low in that cycle already, so the
  marker beat is written good and the deskew unit reads the lane from
  there.
* A drop during the hold extends it. A fall of ``cdr_lock`` does not end
  it, and the lane's confirmed-alignment rule (see "Phase watch") ends at
  the same marker. A fall of the marker lock (a stray marker, the
  bad-marker run, or a restart by the phase watch or a dead input) ends it
  in the cycle of the fall, and the lane relocks as after any restart.
  ``quality_alarm`` then holds until the lock rises again.

The 128 cycles are there because the lane's data path is long. The beats
written after the ending marker carry ADC words from 41 to about 44 cycles
before it, and a check drops ``quality_ok`` up to 7 cycles after the last
word of its window, so a marker written soon after a drop lets out, good,
beats whose words the check has just flagged. The first version of the
hold ended at any marker written with ``quality_ok`` high, and in
``top_step_marker`` (seed 54) a +0.25 UI step two ADC words after a
marker's word was followed by that marker with ``quality_ok`` already back
up, and 14 beats with up to 14 of their 32 symbols wrong left unflagged.
With the wait, beats written after the marker start at least 80 words
after the last word a check flagged. Ending the hold on a fall of the
marker lock came from ``top_step_sweep`` (seed 52): a -0.375 UI step put
the lane in the hold, its phase watch then restarted the hunt, and the
hunt's beats counted towards the quality limit, which, with the count of
the step before, failed the lane, so it joined one marker period after it
had locked again.

A slip that happens during the transient moves the lane's next marker away
from the locked position, so that marker is not a good one at the locked
position. The marker unit then counts a bad marker, and the hold goes on,
or drops the lock (stray marker), and the lane relocks, so no shifted beat
leaves good. For
example, ``top_phase_step_quarter`` (26 dB, seed 52) erased the stepped
lane for 2,565 beats on the +0.25 UI step and 2,050 beats on the step back
with the first version of the hold, with no marker lock drop, where it took
the lock down for 4,656 to 8,238 beats before.

Threshold writes
^^^^^^^^^^^^^^^^

Every threshold reaches the monitor through one register in the lane, so a
write whose ``pready`` is high in cycle c gives the new value to the monitor
from cycle c + 1. Each check compares with the threshold of its own cycle
(the phase-excursion limit included, whose product with the window is a
constant shift), except the closed-eye check, whose product ``closed_thresh``·W·A is
registered. Its enable (``closed_thresh`` not zero) is registered with the
product, so it takes the new threshold from cycle c + 2 for the enable and
the limit alike. Before this, the enable took the new value a cycle before
the product, and a write from zero compared the energy with a zero limit for
one cycle, which fired the check on any traffic.

Closed eye
^^^^^^^^^^

A decision-directed slicer picks the nearest level, so its error never
exceeds half a level spacing by much, even with the eye fully closed: the
burst check above almost never fires. What does change is the spread of the
errors. With W the number of whole beats that hold at least 32 timing
positions, and at least two (4 beats at K = 8 in the P = 32 builds, 2 beats
at K = 16, and 2 beats or 64 positions at K = 32 in the shipped build):

* the energy E is the sum of the squared errors of the last W beats,
* the lane's average A is the sum of the squared errors of one beat,
  averaged over about 256 beats (A ← A + S - A/256 on 256 times the value,
  S being the beat's sum), and never taken below 8 per position (8·K),
* the check fires when 4·E ≥ ``closed_thresh``·W·A, that is when the mean
  square per position over the window is at least ``closed_thresh``/4 times
  the lane's average.

Beats without ``pd_valid`` add zero. The squares and the beat sum are the
registers that the MSE uses, so the check sees a beat two cycles after it is
presented, and the product ``closed_thresh``·W·A is registered from the
average of the cycle before, with the check's enable beside it. After
``rst_n`` and the soft reset the average restarts from zero (the floor), and
the product holds all ones until its first cycle, so the check cannot fire
in that cycle. A ``closed_thresh`` of 0
turns the check off. The reset value, 20, asks for 5 times the average.

Comparing the lane with its own average makes the check independent of the
SNR. A fixed count, such as the number of positions with an error above a
quarter spacing, cannot separate a closing eye from noise at the detector's
operating point: over 32 positions that count reached 16 to 20 in normal
traffic at 17.5 to 18 dB, and 19 at the worst beat of a ramped one-UI jump at
26 dB. The ratio below is 4·E/(W·A) divided by four, the multiple of the
average that the check compares with ``closed_thresh``/4. The figures were
taken on the two-lane build (K = 8) of the current clock recovery, with the
check on at 6.5 times, and no check fired in the normal traffic.

============================================ ================ ==============
Condition                                    Lane-beats       Highest ratio
============================================ ================ ==============
26, 20, 19.5, 19, 18.5, 18, 17.7 and 17.5    2,160,000        3.75
dB, 30,000 beats a step, at 0 ppm and at
±200 ppm with 0.2 UIpp at 2 MHz (three runs
of a local SNR sweep)
26 dB, +200 ppm and -200 ppm with 0.2 UIpp   1,930,000        2.75
at 2 MHz (``top_jitter`` by hand, 10^7
symbols a lane)
26 dB, 0 ppm, the lanes without the jump in  about 380,000    3.0
``top_phase_jump`` (nine seeds)
One-UI jump ramped over 8 beats on lane 0,   nine seeds       7.25 to 12.75
26 dB (``top_phase_jump``, seed 10 and
seeds 101 to 108)
The same jump in the four-lane build at      one seed         10.75
P = 64 (K = 16, ``top_phase_jump_l4``)
============================================ ================ ==============

The default of 5 sits between the two: 1.33 times the highest ratio of
normal traffic and 1.45 times below the weakest jump. Both sides are
measured, not derived. A ramped jump of one UI closes the eye to at most
about ten times its average, because the slicer folds every error into half
a spacing. On the clock recovery before the fixes of cases V6 and V8, normal
tracking at 26 dB with jitter reached 5.75 to 6.75 in episodes of a partly
closed eye, the higher ones carrying wrong symbols, so the margin depends on
the clock recovery holding its lane near the eye centre. A false alarm of a
locked lane costs it a quality hold, up to one marker period of erased
beats, but never lets a wrong beat through. The shipped build (K = 32) compares two
beats, 64 positions, whose tail is lower than that of 32 positions; it has
no jump test, and its jitter run (``top_jitter``, 30,000 beats by hand) is
given under "Verification".

Error energy
^^^^^^^^^^^^

The closed-eye check loses its reach as the SNR falls, because the lane's
own average rises with the noise. At the operating SNR of 19.45 dB a lane
that follows a 0.25 UI step of the partner's phase samples up to a quarter
UI off the eye centre for a few beats, and words with 9 to 16 of their 32
symbols wrong left the 2 + 1 build unflagged, while the closed-eye ratio
stayed below 5 (``top_phase_step_quarter_low_snr`` on the design before
this check). The error-energy check compares the errors with a fixed limit
instead:

* every beat contributes both errors of each of its K positions (``err``
  and ``err_prev``, 2·K errors), each magnitude clipped at 16 LSB (half the
  level spacing) before it is squared, so at most 256 per error,
* the energy is the sum over the last eight beats, or over as many beats as
  hold 128 errors where K is below 8,
* the check fires when that sum reaches ``energy_limit`` times the number of
  errors in it (128 at K = 8, 256 at K = 16 and 512 at K = 32), and only
  while ``cdr_lock`` is high.

The clip matters in normal traffic. An outer-level symbol well past its
level (an error of 30 LSB or more showed in about 8 of 10^5 beats at 19.45 dB)
would otherwise count as much as a whole beat of closed eye. A wrong
decision is folded to at most half a spacing anyway, so the clip costs the
check nothing on a closing eye. The check waits for CDR lock so that a lane
still pulling in keeps its marker hunt. A lane that loses the lock is not
good anyway. The position's own error reuses the square that the MSE
already registers (clipped as min(e², 256)), and only ``err_prev`` gets a
new square, which keeps the extra load on the timing branch's output to one
input per position. ``energy_limit`` comes from ``HEALTH_ENERGY[7:0]``, whose
reset value of 48 is set by the figures below. A zero limit turns the check
off.

The figures are the eight-beat mean of the clipped squares per error,
measured on the timing branch's output of the design before the check.

============================================= =============== =============
Condition                                     Windows         Eight-beat
                                                              mean
============================================= =============== =============
2 + 1 build (K = 8), 19.45 dB, +200 ppm and   about 1.42·10^6 19.3 on
-200 ppm with 0.2 UIpp at 2 MHz, 10^7 symbols                 average,
a lane on each of the three lanes                             highest 39.7
(``jitter_lanes`` on that build by hand)
The same build, 19.45 dB, the lanes and beats about 507,000   highest 40.0
away from the steps in ``phase_step`` (seeds
52 to 58)
Stepped lane after the +0.25 UI step and the  14 steps        peaks 65.5 to
-0.25 UI step, same runs                                      92.8
Timing-loop testbench at P = 160 (K = 32),    about 17,000    highest 27.3
19.45 dB, +200 ppm, tracking away from its
steps (``timing_step_quarter_p160``, first
run)
The same, after its two steps                 2 steps         peaks 82.9
                                                              and 83.3
============================================= =============== =============

With the check on, ``jitter_lanes`` on the 2 + 1 build by hand at 19.45 dB
(+200 ppm with seed 22, -200 ppm with seed 24, 10^7 symbols a lane) erased
no beat on either logical lane, at SER 1.3·10^-4, and the +200 ppm run gave
the same symbol errors as the same run without the check. Each of these
runs, and the +200 ppm and -200 ppm runs without the check, left one word
with 9 of its 32 symbols wrong in normal traffic. Around the two such words
of the runs without the check, the timing branch's errors stayed normal (at
most 40 per error in a beat), so those words come from the detector, and no
check of the lane can see them.

The default of 48 sits 1.2 times above the highest mean of normal traffic
and 1.36 times below the lowest peak of a step at K = 8, and both sides
widen at K = 32, where the window holds four times as many errors. For a false-alarm
figure beyond the measured windows we took the beat sums of the jitter runs
as independent draws: the Chernoff bound for eight of them to reach 48 per
error is 2.1·10^-13 per window (4.4·10^-11 at 44 and 1.7·10^-14 at 50).
The slow swing of the noise with the 2 MHz jitter widens the spread of the
eight-beat mean by about 7% over that of independent beats, which the bound
leaves out. The limit is absolute, so these figures hold at and above
the operating SNR only. The mean square grows with the noise power, by
about 25% per dB, and a lane well below the operating SNR will be taken
down and relock over and over, which its erasure counter shows. In
``phase_step`` by hand (seed 52), the lane without a step was not erased at
18.5 dB, and at 17.5 dB it was erased for 11,454 beats, against 5,181 on the
design without the check. As with the
closed eye, a false alarm of a locked lane costs it a quality hold of up to
one marker period of erased beats, never a wrong beat. A lane that falls
into the hold over and over is failed by the quality limit.

Synthesized alone at the shipped size (``make synth SYNTH_TOP=ajr_health
SYNTH_KEEP=``), the monitor went from 4,642 cells (647 registers) to 7,276
(1,032) with the check. The check's own paths have at least +873 ps before
repair, and the unit's worst path is still the closed-eye limit from its
threshold port (-112 ps, against -158 ps in the run without the check),
which in the lane starts at a register.

Phase excursion
^^^^^^^^^^^^^^^

A frequency step of the partner moves every lane's sampling phase by P·Δf
per beat until clock recovery turns it. At P = 160 a step of 100 ppm is
about one code per beat, the loop's round trip is five beats, and the phase
moves 0.11 to 0.15 UI from its mean within about 15 beats. Past about
0.12 UI at 26 dB the detector gets symbols wrong, yet the slicer errors fold
into half a level spacing and hardly change, so neither the closed-eye nor
the error-energy check sees the words. The Mueller-Muller detector does: its
sum follows the sampling offset, at roughly 2,000 per UI per 16 positions on
the reference channel. The phase-excursion check compares that sum with a
fixed limit:

* clock recovery registers each beat's detector sum with its gain
  correction taken out (the value that its integrator and lock filter
  take), and the monitor takes it in the cycle after the beat, valid with
  that beat's ``pd_valid``,
* the sum S is taken over the last W beats, W the number of whole beats
  that hold 128 positions (4 at K = 32, 8 at K = 16, 16 at K = 8),
* the check fires when 16 times the magnitude of S reaches
  ``excursion_limit``·W·K, that is when the mean per 16 positions reaches
  the limit in either sign, and only while
  ``cdr_lock`` and ``marker_lock`` are high, so that every drop starts a
  quality hold.

``excursion_limit`` is ``HEALTH_ENERGY[15:8]``. It resets to 192 where
K = 32 and to zero, which turns the check off, in the builds with fewer
positions. The window lags the phase by about half its length, but the data
path leaves room for that. The symbols of ADC word c are written at
c + 41 or later, so a drop a few beats after the detector sees the offset
still erases the words that it spoiled.

The figures are the largest magnitude of the mean per 16 positions over the
window while the lane had CDR lock and marker lock, from a trace of the
monitor that is not committed. The harness runs (``dv/lane`` at P = 160, one
lane, 40,000 checked beats each) had the check off
(``+health_energy=0x0030``) and no jitter.

============================================= =============== =============
Condition                                     Lane-beats      Highest mean
============================================= =============== =============
K = 32, 17.5 dB, seed 11, 0, +200 and -200    about 130,000   150, 135, 143
ppm (``lane_p160_freq_step`` harness by
hand, no step)
K = 32, 17.5 dB, seeds 12 and 13, 0 and -200  about 170,000   135, 134, 138,
ppm                                                           143
K = 32, 19.45 dB, seed 11, 0, +200 and -200   about 130,000   123, 116, 137
ppm
K = 32, 26 dB, seed 11, 0, +200 and -200      about 130,000   71, 82, 83
ppm
K = 8, 26 dB, every lane of                   about 470,000   107
``top_step_swap`` and ``top_step_marker``
K = 8, 19.45 dB, the lanes without a step in  about 290,000   142
``top_step_sweep_low_snr`` (check on at 128,
held beats left out)
============================================= =============== =============

The steps below were made with the same harness, check off, at 26 dB,
2,000 beats after the first aligned marker, seeds 5 to 9 at +100, -100, +75
and -75 ppm (20 runs). "Drop" is the beat after the step in which
``quality_ok`` would be low at the limit of 192, "first wrong write" the
beat in which the first word with a wrong symbol reached the deskew buffer.

============================================= =========== ====== ======= =======
Runs                                          Phase peak  Mean   Drop    First
                                              (UI)        peak           wrong
                                                                         write
============================================= =========== ====== ======= =======
9 runs with wrong words (±100 ppm)            0.137 to    269 to 14 to   52 to
                                              0.155       339    17      59
1 run at +100 ppm without wrong symbols       0.138       299    14      none
10 runs at ±75 ppm                            0.106 to    210 to 16 to   none
                                              0.118       262    19
============================================= =========== ====== ======= =======

The limit of 192 sits 1.28 times above the highest mean of normal traffic at
K = 32 (150 at 17.5 dB) and 1.40 times below the lowest peak of a step that
left wrong words (269). At the gain above it stands for a sampling offset of
about 0.095 UI, so it fires on the ±75 ppm steps too, whose lanes are then
erased for a quality hold although their words were right.

At 19.45 dB symbols go wrong from about 0.1 UI, where the mean is near the
limit. The same 20 steps at 19.45 dB all wrote words with wrong symbols 47
to 56 beats after the step. The check dropped ``quality_ok`` 15 to 23 beats
after the step in 18 of them. In the other two (-75 ppm, seeds 5 and 7, a
phase peak of 0.116 and 0.119 UI) the mean peaked at 186 and 176, no check
fired, and 10 and 6 words with wrong symbols left good. This is a known
issue. A limit low enough to catch them would sit within 1.2 times of the
normal traffic at 17.5 dB.

The smaller builds reset the limit to zero. Their detector sum over the
same 128 positions is noisier, and it reached 142 in normal traffic at
19.45 dB at K = 8, where a
limit of 128 erased lanes without a step in ``top_step_sweep_low_snr``. A
frequency step moves their phase 0.2 codes per beat at P = 32, and the
2 + 1 build passes every handoff and step case with the other checks.
Software can set the limit there, but no default that keeps the check quiet
at 17.5 dB has been measured. For the shipped build, 17.5 dB with jitter was
not measured, and its jitter run at 19.45 dB (``top_jitter_low_snr``) has not
been run to its end with the check. A false alarm would cost the lane a
quality hold, never a wrong word.

Latency
^^^^^^^

The flag is registered. It is low in the cycle after the fourth burst beat
(or the third inner-only beat) is presented, and in the second cycle after
the beat that brings the energy to the limit. From the ADC word that
completes a pattern, the lane's good state is low after:

============================================== =========
Step                                           Beats
============================================== =========
ADC word to timing-branch output               3
Squares and beat sum (closed eye only)         2
Squares, beat sum and window (error energy)    3
Detector register and window (excursion)       2
Register of ``quality_ok``                     1
Total, burst or dead input                     4
Total, closed eye or phase excursion           6
Total, error energy                            7
============================================== =========

Counted from the first beat of the pattern, a burst takes 3 + 4 + 1 = 8
beats, a dead input 7, and an eye that is closed from its first beat at most
3 + W + 2 + 1, which is 10 beats at K = 8 and 8 at K = 16 and 32 (a deeply
closed eye fires before the window is full: two beats at K = 8 and one at
K = 32 when every error reaches 16 LSB after an average of 16 per
position). The
interface chapter ("Bonded output") sets these against DMIN. The health
tests measure the register and the closed-eye pipeline from the monitor's
input: the flag is low exactly one cycle after the fourth burst beat and
after the third inner-only beat, exactly two cycles after the closed
beat that completes the limit, and exactly three cycles after the beat that
takes the error energy to its limit. Counted from the first beat of a
pattern, the error energy from a quiet lane fires after 3 + n + 3 + 1 beats,
with n the beats needed to fill the limit: two beats of errors at the clip
fill 48 per error over the eight, so 9 beats. After a phase step the window
filled 2 to 5 beats after the step (the table above), well inside the 59
beats of the interface chapter ("Bonded output").

Phase watch
~~~~~~~~~~~

A lane can slip or walk without any slicer error worth counting: its clock
recovery moves its phase by a UI, smoothly enough that the taps and the
slicer follow, and the lane's symbols move by one position. The phase watch
(``ajr_phase_watch``, one per lane) sees this as a movement of the lane's
phase against the common phase.

The clock recovery moves the lane's phase by its own applied step (``step``)
and the reference phase by the common step one beat later (``common_step``
as registered, see "Common step and reference phase"). The watch therefore
sums, every beat, the lane's step minus the common step of the beat before,
with all 16 fractional bits, which is exactly the lane's unwrapped phase
against the reference phase. It keeps that sum from a snapshot:

* At every good marker (``good_marker``, the hunt's candidate included) of
  a tracking lane with CDR lock the sum restarts from zero and the watch is
  armed.
* While armed, the alarm rises in the cycle after the sum passes
  ``PHASE_ALARM_CODES`` (32 codes, half a UI) in either direction. Since
  ``step`` is the step already taken by the phase accumulator, the alarm is
  up in the cycle in which the first ADC word sampled at that phase
  arrives. The watch is then disarmed until the next good marker.
* A lane that stops tracking (``tracking`` low: signal detect low, the soft
  reset, ``CDR_EN`` cleared, or training not yet at the timing step) or
  loses its CDR lock is disarmed, and a good marker of a lane that is not
  tracking or has no CDR lock takes no snapshot. ``rst_n`` and the soft
  reset disarm it too.

The alarm (``alarm``, one cycle) restarts the marker hunt through the lane's
``force_unlock``, and ``alarm_held`` rises with it and holds until the
marker lock rises again, so the lane's good state is low from the alarm
cycle until the lane has locked again (two good markers, one period apart).
The watch also gives ``confirmed``, which is high while it is armed and in
the cycle of the snapshot that arms it. The lane's good state needs it, so
a lane whose CDR lock fell is erased, even while marker-locked, until its
next good marker at the locked position taken with CDR lock. The snapshot
and the marker beat's write to the deskew buffer fall in the same cycle, so
that marker is written good and the deskew unit can join the lane there.
Before this rule a lane that walked while its CDR lock was down, and took
the lock again before its next marker, was good again at once and left
shifted beats unflagged until that marker. The same rule makes a lane
whose marker lock came before its CDR lock wait one marker period more.
Both held alarms end in the cycle in which the lock rises. The lane is then
good in the beat of its confirming marker, which is the marker the deskew
unit joins it at. When the alarms ended one cycle later, that marker was
written with the good state low, and the lane joined the group one marker
period (4,096 beats) later, which is what made repairs onto a spare that
had just locked take up to 13,000 beats.
The held alarm is the lane's ``LANE_STATUS.PHASE_ALARM``. The next snapshot
is taken at the hunt's candidate marker, so a lane that is still walking
alarms again and never relocks while it walks.

What the watch measures and what it does not:

* The snapshot is retaken at every good marker, so the watch bounds the
  movement between two good markers. A walk of one UI within one marker
  period (4,096 beats) always passes the limit. A walk slower than half a UI
  per marker period (0.0078 codes per beat) is not seen by the watch; its
  first bad marker takes the lane out of alignment at the group's next
  marker read.
* While a lane locks, its phase at the snapshot is within the clock
  recovery's static offset of the eye centre (under 3 codes in the
  top-level runs), so the lane's symbols move by one position only after the
  phase has moved about half a UI, close to the limit. Because the alarm
  comes in the cycle of the ADC word and the data path to the deskew buffer
  is 41 beats long, a walk of v codes per beat leaves 41 + DMIN + 2 = 59
  beats, or 59·v codes, of slack for that offset.
* The common phase follows the elected master. A lane that is the master
  watches its own steps against themselves, delayed by two beats, so its sum
  stays within two steps and it never alarms; a walk of the master shows as
  an alarm on every other tracking lane and is caught on the master itself
  only if its eye closes. While there is no master (no healthy lane, which
  only happens before the first CDR lock or when every lane is down), the
  common step is the step of the lowest-numbered armed lane, whether F is
  valid or not ("Common step and reference phase"). That lane watches itself
  as a master does, and every other armed lane is compared with a lane that
  has found its markers too. Only while no watch is armed does the common
  phase follow a lane that may still be pulling in, and then no watch
  compares. When the common phase followed the lowest-numbered tracking lane
  instead, lane 5 of ``top_all_lanes_skew_short`` with seed 8 took a good
  marker 60 beats after it began tracking and alarmed 322 beats later, as
  lane 0 pulled in, 171 beats before F became valid. With the armed lane
  followed it kept that marker and locked on the next one (hand runs). A
  lane that was still trying a wrong frequency could arm too, on a marker
  taken as its phase swept through the eye, and the lanes compared with it
  then alarmed. In ``top_lock_time`` (+200 ppm, seed 23) lane 3 armed that
  way in the beat in which lane 7 armed on the right frequency, and lane 7
  alarmed 11 beats later. Such a lane has no CDR lock, so it no longer
  arms, and an armed lane is always a CDR-locked one. A CDR-locked lane
  that is healthy is also a master candidate, so before F is valid the
  common phase follows an armed lane only while the armed lanes are all
  unhealthy (failed or taken down by their quality alarm).
* When a master loses its signal, its fast quality detector drops within a
  few beats (dead input or closed eye), and its quality alarm takes it out
  of the election until it has relocked, so the common phase follows
  another lane from then on. Without that rule the common phase followed
  the dead master's random steps until its CDR lock dropped, and in
  ``top_loss_of_signal`` on the current clock recovery both other lanes'
  watches fired about 70 beats after the loss and erased a healthy lane.
* Jitter of 0.2 UIpp and ±200 ppm move both the lane and the master, so the
  sum moves only by the difference of their tracking errors. The largest
  sum seen in normal tracking was 7 codes in the jitter runs at 26 dB and 19
  codes in the SNR sweep down to 17.5 dB (the runs of the closed-eye table).
  The phase-watch test drives a relative jitter of 0.2 UIpp (12.8 codes
  peak to peak) between lane and common phase without an alarm.

Lane manager
------------

The lane manager keeps the active map (one 4-bit physical lane per logical
lane, 0xF for none) and the active lane count. They are written in two ways
only: by a software commit, which replaces both whole, and by the completion
of a repair, which moves exactly one entry. Every other entry keeps its value
in every cycle. The map is one-to-one in every cycle, which an assertion
checks.

The manager registers every lane's status once (signal detect, CDR lock,
marker lock and ID, aligned, failed, master, soft reset) and acts on that
copy, so it reacts to a status change one cycle after the change is
presented. The soft reset it reads is the lane's own register of the bit
(``lane_reset``), the one that holds the lane's units, so its
``lane_reset`` input is high in exactly the cycles in which the lane's units
are held. The one exception is the failed bit that starts a repair, which
is read as presented, for the reason given under "Holding a failure".
The same copy goes out on ``lm_status``, with one change: the ``aligned``
bit is registered as aligned and marker-locked. After a lock loss the
deskew unit keeps a lane aligned until the group's next marker read, while
the marker unit already shows the ID of its new hunt candidate, and the
link manager or software would otherwise see a lane aligned with an ID it
has not locked to. ``LANE_STATUS`` reads the same way. The ``failed`` bit of
``lm_status`` is also kept high for a lane that has failed while the manager
holds it (``hold_failed``), until that hold ends with the repair or a
release, although a soft reset restarts the lane's health monitor and
clears its own failure (see "Holding a failure"). ``LANE_STATUS.FAILED``
shows the health monitor's own state. A lane is healthy when
it has signal detect and CDR lock and is neither failed nor in soft reset,
and good when it is also marker-locked and aligned.

Commits
~~~~~~~

A commit request captures ``MAP_SHADOW`` and ``LANES_SHADOW`` in the next
cycle, and the captured values are checked in the cycle after that. If the
check passes, the map and count change at the end of the check cycle, so a
commit is visible two cycles after its request. Otherwise nothing changes.
Either way the result code is updated and one of ``IRQ_COMMIT_DONE`` or
``IRQ_COMMIT_ERR`` pulses. When a commit breaks several rules, the code of
the first rule in this table is reported:

==== ======================= ==================================================
Code Result                  Rule broken
==== ======================= ==================================================
2    Missing lane            An entry of a lane below NUM_LANES names a
                             physical lane at or above NUM_PHYS other than 0xF
1    Not one-to-one          Two entries name the same physical lane
3    Reserved lane           An entry is changed to the lane reserved by the
                             repair or to a held lane, or the entry of the
                             logical lane under repair is changed at all
4    Duplicate marker ID     Two physical lanes of the new map are both
                             marker-locked with the same ID
5    Bad count               The lane count is 0 or above NUM_LANES
==== ======================= ==================================================

The repair engine takes its step before the check in every cycle, and the
check sees the state that step leaves. So a reservation raised in the check
cycle already blocks the commit, and a repair that completes in the check
cycle has already moved its entry. In the second case an accepted commit then
replaces the whole map, so software that commits a stale shadow can move the
logical lane back to its failed lane. It is then erased again, and repaired
again, which is safe but slow, so software should read ``MAP_ACTIVE`` before
it stages a new map.

Repair
~~~~~~

With repair enabled, the manager looks in every cycle for the lowest
logical lane below the active count that needs a repair, which is when its
physical lane is failed or is still kept failed through a soft reset (see
"Holding a failure"), and which is not in its hold-off after a refusal. If
no repair is outstanding, no older request is still waiting on the request
port, no lane is held, and a spare is eligible, it reserves the lowest
eligible spare and raises request (l, p, s). A lane that never came up
after reset is treated like any other once its health monitor declares it
failed. Nothing here waits for a lane to have been up or locked first. A
spare is eligible when it is healthy and neither mapped nor reserved. If no spare is eligible, the repair is pending
(``REPAIR_STATUS.PENDING``) and ``IRQ_REPAIR_NO_SPARE`` pulses once. The
repair starts as soon as a spare becomes eligible, and the pending state
goes away without a request if the failed lane recovers first.

==================== =========================================================
Step                 What happens
==================== =========================================================
Request              ``lm_req_valid`` rises with (l, p, s) one cycle after the
                     decision and holds until ``lm_req_ready``.
Response             A response is taken only after the request was taken and
                     only when its (l, p, s) match. Any other response is
                     dropped, counted and reported (``IRQ_RSP_DROPPED``).
Accept               ``hunt_restart`` pulses on s, and ``hunt_id_valid`` and
                     ``hunt_id`` = l hold on s until the repair ends.
Completion           Once s has dropped its old lock and is good again with ID
                     l, and no other mapped, good lane shows ID l, map[l]
                     moves to s. The old lane p becomes unmapped and its hunt
                     restarts without an expected ID. ``IRQ_REPAIR_DONE`` and
                     s's repair count pulse.
Refusal              The reservation ends, l stays on its failed lane (so it
                     stays erased), ``IRQ_REPAIR_REFUSED`` pulses, and l's
                     hold-off starts.
Timeout              ``REPAIR_TIMEOUT`` beats after the request was first
                     presented the repair ends with ``IRQ_REPAIR_TIMEOUT``,
                     and both p and s are held. A request that was not yet
                     taken stays on the port until it is, and no new request
                     is raised before that.
Cancel               In a cycle in which ``REPAIR_EN`` is clear, an
                     outstanding repair ends exactly as at a timeout, but
                     without an interrupt. The request's fields and tag stay
                     in their registers, and a later refusal that matches
                     them is taken: it releases both lanes at once and
                     pulses ``IRQ_REPAIR_REFUSED``. A software release, a new
                     request or that refusal closes the cancelled request,
                     and any other response is dropped.
==================== =========================================================

A response that arrives in the same cycle as the timeout or the cancel wins
over it, and a completion in that cycle also wins. An accept taken that way
moves the repair to waiting for the spare's lock, and the cancel then ends
it in the next cycle if ``REPAIR_EN`` is still clear. One repair is
outstanding at a time, so a second failure waits until the first repair
ends. Only logical lanes below the active count are repaired.

After a refusal the lane is still failed. The refused logical lane is
marked for a hold-off and a 16-bit timer is loaded with
``REPAIR_HOLDOFF``. The timer counts down once per cycle, the mark blocks
the lane only while the timer is above 1, and the marks are cleared when it
gets there. So a refusal taken in cycle t allows the next request for the
same lane to be decided in cycle t + ``REPAIR_HOLDOFF`` at the earliest, and
in cycle t + 1 for a value of 0 or 1. We keep one timer for all lanes: a
refusal of another lane during the hold-off reloads it, which lengthens the
first lane's wait but never shortens it. A lane in its hold-off is neither
pending nor raised, and other lanes that need a repair go ahead. Software
that wants the retries to stop clears ``REPAIR_EN``, and it can write
``REPAIR_RELEASE`` once the link manager has confirmed that nothing naming
the held lanes is left.

A failed lane that relocks with its own ID cancels a pending repair, and one
that relocks with another ID is still repaired, as "Holding a failure"
explains.

Holding a failure
~~~~~~~~~~~~~~~~~

When the link manager accepts, the partner starts sending l on s and may
stop sending it on p. If p were mapped and good at that moment, the crossbar
would keep passing p's old lock ID for the beats until the next marker
showed the change, and logical lane l would leave unflagged with the wrong
words. So the manager drives ``hold_failed`` on p from the cycle in which it
decides to raise the request until the repair ends, and the health monitor
keeps a held lane failed. The decision reads p's failed bit as presented in
that same cycle, not the registered copy, so a recovery in the previous
cycle cannot slip in between the decision and the hold.

``hold_failed`` is also driven on the physical lane of every logical lane
that has needed a repair, until that lane is marker-locked again with ID l
(with signal detect and CDR lock, out of soft reset). A failed lane that
recovers with its own ID is released at once, its health monitor clears the
failure at its next clean window, and a pending repair goes away. A lane
that relocks with another ID stays failed, so logical lane l is still
repaired. We do not wait for alignment here, because the deskew unit only
joins a lane that is no longer failed. The hold ends as well when the map
entry changes or the lane leaves the active count.

A soft reset takes the health monitor back to acquisition, which clears the
failure without any relock. The manager therefore never counts a lane whose
soft reset is set, as presented or as registered, as relocked with its own
ID. A failed lane that is reset keeps its need and its hold through the
reset and the acquisition after it, until its restarted hunt locks with ID
l, and it is repaired meanwhile like a failed lane. The hold keeps the lane
erased at the crossbar, which erases every failed or held lane, while its
health monitor is acquiring, and keeps its ``failed`` bit high on
``lm_status``.

A timeout, or clearing ``REPAIR_EN``, leaves the same risk for longer,
because the link manager may still accept the old request at any time.
After a timeout both p and s are held (``held`` and ``hold_failed``), a commit that maps either of them to a
new entry is rejected as a reserved lane, and no request is raised while
any lane is held. Software releases them with ``repair_release`` once the
link manager has confirmed that nothing naming them is left in flight. The
release restarts both lanes' hunts without an expected ID, and each lane
keeps its held failure until the manager has seen its marker lock low. The
partner may have changed a held lane, and without this wait the lane could
turn good for a cycle or two on its old lock.

Group lanes
~~~~~~~~~~~

The deskew unit forms the bonding group from the first lane of
``group_lanes`` that writes a good marker, and keeps the group up while one
of them is aligned. ``group_lanes`` is the mapped set together with the
spare of an accepted repair, from the cycle after the accept to the cycle in
which the repair ends (the spare's ``hunt_id_valid``). At a completion the
spare's map entry takes over in the next cycle, so it never leaves the set.
With every mapped lane failed the group goes down, the spare of the accepted
repair forms it anew from its own markers, aligns, and the repair completes.
The crossbar then reads it at the new group phase, and the lanes still
failed rejoin at their next good marker once they recover.

Request tag
~~~~~~~~~~~

Every request carries a one-bit ``tag`` that flips with each new request,
and a response is taken only when it echoes the tag as well as (l, p, s).
The tag register is not touched by a timeout or a cancel, so the refusal of
a cancelled request is matched on the same four fields, and no new request
can flip it while that request's lanes are held.

Duplicate IDs
~~~~~~~~~~~~~

A lane is a duplicate when it is marker-locked with the same ID as another
lane that is mapped and good. ``IRQ_DUP_ID`` pulses when any lane becomes a
duplicate. The partner stages a planned switch this way on purpose, so the
interrupt is only a report. The hardware never maps a duplicate: a repair
completes only on a lane locked to the ID it asked for, and waits while any
other mapped, good lane shows the same ID.

Example
~~~~~~~

Physical lane 2 carries logical 2 and fails in the 8 + 1 build, with lane 8
idle and healthy. The manager raises (2, 2, 8) and the link manager takes it
and accepts 30 beats later. Lane 8's hunt restarts for ID 2, and the partner
now sends logical 2 on lane 8. About two marker periods later lane 8 locks
with ID 2 and aligns, map[2] becomes 8, and lane 2 is unmapped. Once lane 2
has been healthy for a full window it clears its failure and is the spare
for the next repair.

Frequency sharing
-----------------

The unit holds F, the common frequency in codes per beat with 16 fractional
bits, and elects one master among the candidate lanes, a lane being a
candidate when it is healthy and its clock recovery is tracking.

Election
~~~~~~~~

In every cycle the master keeps its role if it is still a candidate.
Otherwise ``pref_master`` takes the role if it names a candidate, and
failing that the lowest-numbered candidate does. With no candidate there is
no master. ``master_change`` pulses in the first cycle of every new master
(or of having none).

Transfer
~~~~~~~~

In every cycle we form Δ = clamp(Im >>> ``transfer_shift``, ±256) from the
master's integrator, where 256 is 1/256 code per beat, and apply it in the
next cycle: ``transfer`` is a register that takes Δ, F adds that register,
and every tracking lane subtracts it from its integrator in the same cycle.
The gate of the next cycle is decided with Δ: sharing is enabled, the master
elected for the next cycle is a candidate in this one, and 64 cycles will
have passed since it was elected. Otherwise the register takes zero. A
master that drops out in beat c therefore still hands over the transfer
that was gated in beat c - 1, which F and every tracking lane take at the
edge that ends beat c. No transfer lands in beats c + 1 to c + 63, and the
new master's first transfer lands at the edge that ends beat c + 64 (the
interface specification, "Frequency sharing", has an example). We let that
last transfer land rather than stop it in beat c, because stopping it would
bring the master's health of the same beat into every lane's integrator,
the path that case T6 of the design review took out. It comes from the
master's integrator of beat c - 1, while the master was still a candidate,
and F and the lanes take it together, so it moves no lane's total
frequency. F never moves by more than 256 in a beat.

F is kept within ±4 codes. A transfer towards the limit is held back while F
is within 512 of it, which leaves room for the transfer already on its way.

F becomes valid with the first transfer. When no lane has been healthy for
8,192 consecutive beats, F is cleared and invalid until the next transfer.

Common step and reference phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``common_step`` is registered and clamped to ±4 codes. It is the master's
total step while the master is a candidate. Without one it is the total step
of the lowest-numbered tracking lane whose phase watch is armed
(``watch_armed``), or of the lowest-numbered tracking lane when no tracking
lane is armed, and F when no lane tracks. That rule holds whether F is valid
or not. Once F is valid it still lags a frequency step by whatever the lanes'
integrators hold and no transfer has moved yet. When every lane lost its
health within a few beats of a +100 ppm step in the shipped build, F had
taken almost none of it, and a common phase run on F left every lane at
about a code per beat until the phase watches fired and the lanes
recentred. Before the first lock every lane that acquires follows the same
partner, so a common phase that follows one of them keeps the others within
their skew and their own acquisition slips of it. A common phase that stood
still would leave every lane 2 codes further away per beat at 200 ppm until
the first lock.

We prefer an armed lane because a lane that is still pulling in moves the
reference under every armed watch. A lane arms at a good marker taken with
CDR lock, and stays armed only while it keeps the lock and its phase holds
within half a UI of the reference, so an armed lane is a locked one ("Phase
watch"). The choice is made again in every beat, and
a change of lane adds no step of its own, because the common step is always
one lane's step and the reference phase only sums it. A lane that is
followed from its snapshot on sees the previous lane's steps for two more
beats, so its sum is its own last two steps less two steps of that lane, at
most 16 codes against the limit of 32. In the unit test, where the lane
followed before pulls in at 5 codes per beat against it, the sum stays
within 10.4 codes.

The reference phase accumulator adds ``common_step`` in every beat, and
``ref_pi_code`` is its integer part modulo 64. Only ``rst_n`` resets the
accumulator.

Synthesis
---------

Each unit was synthesized alone in the default build for the ASAP7 slow
corner with the project's constraints (``make synth SYNTH_TOP=<unit>
SYNTH_KEEP=``). Those constraints put 1.0 ns of input delay on every input
and 1.0 ns of output delay on every output, so the path that runs straight
from an input to an output (``hold_failed``) gets about one nanosecond,
which is pessimistic because both ends are registers of other units in the
chip. The layout estimate of the lane manager's
``hold_failed`` output is +3 ps under those constraints, the smallest
margin of the three units. The lane manager's row was measured again after
the hold-off, the cancel, the soft-reset rule and ``group_lanes`` were
added, and the frequency-sharing row after the common step came to follow
an armed lane, which took its ``common_step`` end point from +1,084 ps to
+956 ps, and again after ``transfer`` became a register (case T6 of the
design review). Its worst path now runs from ``healthy`` through the
expiry of F into ``freq`` with the full input delay. The row predates the
lanes' own copies of F, the transfer and the common step (case T12), which
add 603 registers and no logic of their own, and the unit was not laid out
again. The health monitor's row is older.

============== ====== ========= ============ ===========================
Unit           Cells  Registers Slack (ps)   Worst path
============== ====== ========= ============ ===========================
ajr_health     2,247  325       +1,007       MSE accumulator to ``mse``
ajr_freq_share 829    102       +357         ``healthy`` to
                                                ``freq``
ajr_lane_mgr   2,984  332       +86          lane status to the kept
                                                repair need (``keep``)
============== ====== ========= ============ ===========================

Ports beyond the unit interfaces
--------------------------------

The design chapter lists each unit's interface. These units add the ports
below.

============== ================== ==== =====================================
Unit           Port               Dir  Meaning
============== ================== ==== =====================================
ajr_health     good_marker        in   Good-marker event, which ends the
                                       run of bad markers
ajr_health     mapped             in   The lane is in the active map, so it
                                       needs marker lock to count as healthy
ajr_health     hold_failed        in   Keeps a failed lane failed
ajr_health     closed_thresh      in   Closed-eye limit in quarters of the
                                       lane's average (0 turns it off)
ajr_health     acq_timeout        in   Beats an acquiring mapped lane may
                                       go without CDR lock (0 turns it off)
ajr_health     quality_limit      in   Cycles of quality hold with CDR lock
                                       before the lane fails (0 turns it
                                       off)
ajr_health     good               in   The lane's good state, which clears
                                       the quality-hold count
ajr_health     quality_restart    out  With a drop: the drop restarts the
                                       marker hunt
ajr_health     quality_hold       out  The lane is in quality hold
ajr_health     quality_alarm      out  A fast-detector drop took the locked
                                       lane down; held until it leaves the
                                       hold or relocks
ajr_health     acq_failed         out  Failed by the acquisition timeout
ajr_health     quality_timeout    out  Failed by the quality limit
ajr_lane       closed_thresh,     in   Passed to the health monitor from
               acq_timeout,            the register block
               quality_limit
ajr_lane       watch_armed        out  The phase watch is armed
ajr_freq_share watch_armed        in   Per lane, the phase watch is armed
ajr_lane       lane_reset         out  The lane's registered soft reset, to
                                       the lane manager and deskew buffer
ajr_lane_mgr   lane_reset         in   Soft reset of each lane
ajr_lane_mgr   repair_release     in   Pulse that releases the held lanes
ajr_lane_mgr   repair_holdoff     in   Beats from a refusal to the next
                                       request for the same lane
ajr_lane_mgr   mapped             out  Lane is in the active map
ajr_lane_mgr   group_lanes        out  Lanes that may form or keep the
                                       bonding group, to the deskew unit
ajr_lane_mgr   held               out  Lane held after a repair timeout
ajr_lane_mgr   hold_failed        out  Per lane, to the health monitor
ajr_lane_mgr   repair_event       out  One-cycle pulse on s when a repair
                                       onto s completes
ajr_lane_mgr   rsp_dropped_count  out  Saturating count of dropped responses
ajr_lane_mgr   irq_event          out  The manager's interrupt causes as
                                       one-cycle pulses, by ``ajr_irq_e`` bit
============== ================== ==== =====================================

The phase watch (``ajr_phase_watch``, a unit of its own in every lane) takes
``CFG``, ``clk``, ``rst_n`` and ``soft_reset``, the clock recovery's
``tracking`` and ``step``, the ``common_step``, and the marker unit's
``good_marker`` and ``locked_next`` (as ``marker_lock``), which is the lock
one cycle ahead, and the clock recovery's ``cdr_lock``. It gives ``alarm``,
one cycle, which restarts the hunt, ``alarm_held``, from the alarm until the
cycle in which the marker lock rises again, ``armed``, which the lane passes
to frequency sharing as ``watch_armed``, and ``confirmed``, which the lane's
good state needs.

Verification
------------

Each unit (the phase watch included) has its own testbench with a cycle
model written from this chapter, run from a random initial state with asynchronous resets in
mid-traffic. Each testbench prints ``TEST PASSED`` only when no check
failed. The ci runs below are part of ``make test`` and the long one of
``make test-long``.

================ ===== =========================================================
Test             Suite What it checks
================ ===== =========================================================
health           ci    MSE against a reference sum over windows of 1 to 64
                       beats, every failure cause, recovery with and without
                       marker lock, a held failure, the bad-marker run past
                       the counter's range, fast detector latency with a burst
                       and with an inner-only input, the closed-eye check
                       (latency, noise at three times the average, an average
                       that follows a noisier lane, the floor, a zero
                       threshold, ``quality_alarm`` held until the marker
                       lock rises), the acquisition timeout (the exact beat,
                       an unmapped lane that is mapped later, CDR lock that
                       restarts the count, a zero timeout, recovery clearing
                       ``acq_failed``), quality hold (kept through quiet
                       beats, a hunt's candidate, a bad marker and a marker
                       written during a drop, ended by a good marker at the
                       locked position, and a restart instead for a dead
                       input or a drop without marker or CDR lock), the
                       quality limit (the exact cycle, a count kept without
                       a good run between markers and cleared by one, beats
                       without CDR lock not counted, an acquiring lane, a zero
                       limit, recovery clearing ``quality_timeout``), every
                       threshold written to and from zero and to another
                       value under quiet traffic without a drop or a failure,
                       and 400,000 random beats against the model, with dark
                       runs and changing thresholds, timeouts and limits, in
                       the default build (K = 32)
health_k8        ci    The same in the P = 32 builds (K = 8, a 4-beat
                       closed-eye window)
phase_watch      ci    A steady walk alarming in the exact beat, the common
                       step counted one beat late, relative jitter of 0.2
                       UIpp at two rates and ±200 ppm over whole marker
                       periods without an alarm, a walk under jitter, a
                       ramped jump, lanes that do not track and snapshots
                       they may not take, a CDR lock loss (a walk with the
                       lock down raises no alarm, a marker without the lock
                       neither arms nor confirms, and the lock rising alone
                       does not confirm), soft reset, the held alarm until
                       the marker lock rises, and 300,000 random beats with
                       walks, snapshots, tracking and lock changes and resets
                       against the model, which checks ``alarm``,
                       ``alarm_held``, ``armed`` and ``confirmed`` in every
                       beat
freq_share       ci    Election with and without a preferred master, a master
                       failure during a step of 2.048 codes per beat (the
                       last transfer lands in the first beat of the drop,
                       F holds over the next 63 and then settles within 512
                       of the new frequency), every lane losing its health
                       while F lags a step (the common step follows the
                       armed lane, and F once no lane tracks), the common
                       phase before F is valid following an armed lane while
                       a lower lane pulls in (that lane's watch sum stays
                       within 16 codes), the transfer clamp and the limit of
                       F, expiry after 8,192 dark beats, and 300,000 random
                       beats against the model
freq_share_l1    ci    The same in the 1 + 1 build, without the election case
lane_mgr         ci    Commits and every rejection reason, repairs that are
                       accepted, refused, delayed or left to time out, an
                       accept after the timeout with the lanes held and then
                       released, a second failure behind a slow link manager,
                       stale and repeated responses that differ in one field,
                       a commit onto the reserved spare, no spare and a spare
                       that becomes eligible later, a failed lane that
                       recovers first with its own ID and one that relocks
                       with another ID, duplicate-ID spares, a commit checked
                       in the cycle a repair completes and in the cycle a
                       request is raised, a response in the timeout cycle,
                       the counterexamples C1 to C7 of the repair protocol
                       chapter (C4 is the duplicate-ID case, and C5 is run
                       with the link manager's copies arriving before the
                       retry is taken), the hold-off after a refusal (its
                       exact length, and another failed lane served during
                       it), repair enable cleared while the request waits for
                       ready and while the accepted spare relocks, soft resets
                       of a failed lane (waiting for a spare, relocking with
                       another ID, and under an outstanding repair), a mapped
                       lane dead from reset, and 200,000 random beats against
                       the model with random hold-offs, soft resets and
                       repair enable toggles
lane_mgr_l2,     ci    The same in the 2 + 1 and 1 + 1 builds (cases that need
lane_mgr_l1            three lanes are left out)
lane_mgr_long    long  4,000,000 random beats
================ ===== =========================================================

The model also gives ``group_lanes`` and the ``aligned`` bit of ``lm_status``
in every cycle. Besides the model, the lane manager's bench checks in every
cycle that the map is one-to-one, that a reserved lane is never mapped, that a request
holds until it is taken, and that no logical lane is unflagged on a
physical lane that carries another lane's words. For the last check the
bench's lanes keep a stale lock for a few beats after the partner changes
what they carry, as a real marker unit does until the next marker. The
bench's lanes lock within 40 beats and align 10 beats later instead of
two marker periods, and they stand in for the health monitor, the marker
unit and the deskew unit, so the timing of a whole repair is measured only
by the top-level tests.

Two tests of the lane harness (``dv/lane``, P = 32, 25 dB) check the quality
hold in a whole lane. ``lane_p32_quality_hold`` adds three noise bursts of
12 beats at 10 dB to a locked lane, the last just after the ADC word of a
marker, so that the marker is written while a check fires. The lane must
keep its marker and CDR lock, its good state must follow the hold of the
interface specification in every beat (low from the drop, high again from
the first good marker written with no check firing), and no wrong beat may
leave good. ``lane_p32_quality_limit`` lowers the error-energy limit under
the lane's own noise right after a marker. The lane must be failed exactly
``QUALITY_LIMIT`` (300) cycles after the first cycle of the hold, with
``QUALITY_TIMEOUT``, and once the limit is restored the hold must end at
the next marker and the lane recover.

``lane_p160_freq_step`` steps the partner's frequency of a locked lane at
the shipped size (P = 160, 26 dB) by +100 ppm, phase continuous, 2,000
beats after the first aligned marker, with the register reset values. The
lane must ride it with no beat without the good tag, no detector error and
no slip, and no word with a wrong symbol may leave good. The harness gives
the largest move of the sampling phase from its mean before the step, and
``+step_trace=N`` prints the first N beats after the step. The test is a
known issue: the phase-excursion check flags the wrong words, but the lane
is erased to its next good marker. ``lane_p160_freq_step_low_snr`` makes a
-75 ppm step at 19.45 dB that the check misses (see "Phase excursion"), and
is a known issue too.

Line and branch coverage comes from the runner's coverage build
(``COVERAGE=1 dv/run_tests.sh ci``), counted as ``make coverage`` counts it
(DA lines, and BRDA branches other than blocks). The health monitor's row
is from the health and health_k8 tests, run after quality hold, the quality
limit and the registered closed-eye enable were added (the one line missed
is the state machine's ``default`` arm). The phase watch row is from the
phase_watch test, run after the closed-eye check, the acquisition timeout and
the phase watch were added. The frequency sharing row is from its own tests, run before the
latest lane-manager changes. The lane manager's rows are from the lane_mgr test
alone, run after the hold-off, the cancel on a cleared ``REPAIR_EN``, the
soft-reset rule and ``group_lanes`` were added. The lines missed are the
``default`` arms of the state machines, which no reachable state enters.
The branch missed in ``ajr_lane_mgr.sv`` fills the map entries at and above
NUM_LANES, which only the small builds take, and their tests were not part
of these runs.

====================== ============ ==============
File                   Lines        Branches
====================== ============ ==============
ajr_health.sv          224 / 225    80 / 82
ajr_phase_watch.sv     37 / 37      11 / 11
ajr_freq_share.sv      78 / 78      31 / 31
ajr_lane_mgr.sv        95 / 95      33 / 34
ajr_lane_mgr_commit.sv 58 / 58      17 / 17
ajr_lane_mgr_repair.sv 151 / 152    51 / 51
====================== ============ ==============

The earlier run gave 52 of 53, 32 of 32 and 56 of 56 branches for these
three files. The new counts are lower although code was added, and we have
not found out why, so the branch figures of the two runs should not be
compared.

The health monitor's rules are also measured at the top level. These runs
were made by hand through ``dv/run_tests.sh`` on commit eabf270 (main merged,
every register at its reset value, strict mode):

* ``top_phase_jump``, ``top_dead_lane``, ``top_dead_lane_no_lock``,
  ``top_loss_of_signal``, ``top_one_lane``, ``top_repair``,
  ``top_master_fail_step`` and ``top_skew_64`` (ci), ``top_skew_64_late``
  and ``top_phase_jump_l4`` (long) pass. The dead lanes are declared failed
  4,999 beats after reset with ``ACQ_TIMEOUT`` at 5,000 and repaired, and
  every lane is clean again 12,716 beats after reset.
* ``top_phase_jump_step`` fails as its known issue says: 2,823 shifted
  beats leave unflagged before the marker lock finds the moved marker.
* On the shipped build ``top_lock_time`` passes (cold lock of every lane in
  5,133 beats, seeded lock in 639), and ``top_jitter`` cut to 30,000 beats
  (``+beats=30000``, 4.8·10^6 symbols a lane) passes with an RMS phase
  error of 0.0165 UI and no check failure. In a traced
  copy of that run with the closed-eye limit at 6.5, the ratio stayed at or
  below 2.0 on all nine lanes (K = 32, 64 positions) and no phase alarm
  fired after the cold start.
* The closed-eye figures of the table under "Closed eye" and the eight
  further seeds of ``top_phase_jump`` (101 to 108, all passing) come from
  traced copies of the same tree with the limit at 6.5.
