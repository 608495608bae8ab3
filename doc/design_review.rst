Design review
=============

Before any RTL was written the plan was reviewed by working concrete cases
through it: operations that meet on the same state, full windows, errors and
resets in mid-operation, and the budgets recomputed. A second reading of the
plan against the requirements added the cases marked S1 to S5, and cases
R14 and R15 are design changes made once the timing loop had been measured
at the operating SNR and at the slow corner. The strict top-level runs, in
which no shifted beat may leave unflagged, added H1 to H5 (lane events and
the health monitor), and the timing closure of the shipped build added T1
to T24. C1 is a change of clock recovery made after its S-curve and its late
inputs had been measured, and D1 to D3 widen the detector's stable range
and let the loop ride the quarter-UI phase step of case V18. H6 comes from
the phase-step run at the operating SNR and T11 from the layout estimate of
the merged design. H7 to H10 come from the quarter-UI step runs, which erased
the stepped lane for two marker periods or more, and from register writes
that fired a check. V22 to V24 come from the shipped build's master
failure during a frequency step at the operating SNR. Each row
gives the failing case, its severity, the fix in the design, and the test or
run that covers it. "Open" in the last column means that the covering test
does not exist yet or does not pass, and the README's known-issues list says
so.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 35 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A swap lands while beats equalized with bank A are still in the
       slicer and the MLSE, which then detect them with bank B's α and
       levels. Moving α from 0.5 to 0.6 costs about a tenfold error rate,
       unflagged, for up to 18 beats per swap.
     - High
     - Every beat carries its bank tag from the FFE product stage to the
       last branch metric, units read the bank of the tag, and swaps are
       spaced by the equalizer-to-detector latency.
     - Unit tests ffe_* (swaps every few beats, each beat on its own
       bank), mlse_* (blocks straddling swaps), adapt_* (swap
       spacing). Top-level ``top_marker_on_swap`` passes
   * - R2
     - Software loads α, then the taps, then the levels, and an LMS swap in
       between makes the new α live with the old taps.
     - High
     - Software takes the shadow (``SW_OWN``), which holds off LMS writes
       and swaps until its commit.
     - ``adapt_*`` (software takes the shadow and commits while LMS
       runs, same-cycle write), ``top_registers_l1`` (a software bank
       load reaches the active bank whole). A top-level load while LMS
       swaps: open
   * - R3
     - A timing loop of 7 to 9 beats cannot reach 0.02 UI RMS under
       0.2 UIpp of 2 MHz jitter (0.027 UI at 7 beats).
     - High
     - A 5-beat round trip: front end in the input stage, a two-stage timing
       branch fed straight from the front end, and a last stage that only
       sums, clamps and accumulates.
     - ``timing_round_trip`` (5 beats), ``timing_jitter_low_snr``
       (0.0185 UI at the operating SNR, see R14)
   * - R4
     - With a free-running clock at +200 ppm each lane receives 160.032
       symbols per beat, which the plan's PHY model hid.
     - High
     - ``clk`` is the recovered word clock, frequency-locked to the partner
       through the common phase, and the PHY's retiming is bounded, as the
       interface specification states.
     - The timing testbench's channel follows the PHY contract,
       ``timing_jitter`` at ±200 ppm
   * - R5
     - A spare held dark keeps its phase while the live lanes rotate, so it
       drifts out of the deskew window after about 320,000 beats.
     - High
     - Every lane's accumulator advances in every beat and state, and a lane
       that is not tracking advances by the common step.
     - ``cdr_*`` (non-tracking lanes advance by the common step,
       accumulator kept through soft reset). ``top_dark_spare`` and ``_minus`` fail (phase walk and sparse errors): open
   * - R6
     - A spare locked to another ID takes over 16,000 beats to drop lock and
       relock with the repaired lane's ID.
     - High
     - On accept the spare's hunt restarts with the expected ID, and a
       good-CRC marker with another ID drops lock at once.
     - ``marker_*`` (ID mismatch drops lock at once, hunt with an
       expected ID), ``lane_mgr`` cases. ``top_repair`` and its refused, timeout, stale and reserved-commit variants pass
   * - R7
     - Two repairs target the same free spare and a slow link manager
       accepts both, so one logical lane's words leave as another's.
     - High
     - The spare is reserved from request to completion, refusal or
       timeout, responses echo the request and stale ones are dropped, one
       repair is outstanding at a time, and commits that map a reserved lane
       are rejected.
     - ``lane_mgr`` cases (second failure with a slow link manager,
       stale and repeated responses, commit of the reserved spare)
       and ``make model``
   * - R8
     - A cycle slip or a loss of signal is detected only after the bad beats
       have left the buffer.
     - High
     - A fast quality detector lowers the lane's good state at once and
       DMIN covers the worst detection latency, so the read-time check
       erases every beat written after the event.
     - ``health`` (fast detector latency), ``bond_lane_loss``.
       ``top_loss_of_signal`` and ``top_phase_jump`` pass (see H1 and H2).
       A one-UI step of the sampling phase is caught only at the next
       marker read (``top_phase_jump_step``, H3): open
   * - R9
     - Two add-compare-select steps per stage may not fit 3.01 ns.
     - High
     - Pairwise compares, and the steps per stage are a build field (two by
       default, one if the slow-corner synthesis needs it).
     - Synthesis of one MLSE lane: two steps per stage miss by 221
       ps, one step leaves 152 ps, so the shipped build uses one
   * - R10
     - Moving the master's integrator into F without touching the other
       lanes makes them see a frequency ramp.
     - Medium
     - The amount moved into F is subtracted in the same beat from every
       tracking lane's integrator.
     - ``freq_share`` (transfer and its clamp), ``cdr_*`` (transfer
       subtracted). ``top_master_fail_step`` passes
   * - R11
     - At exactly 64 beats of skew a lane whose marker is not at offset 0
       lands 65 beats from another and is a skew error for good.
     - Medium
     - Window half-width W = 64 + 8 beats, φR = a + W + DMIN, and a buffer
       of at least 2W + DMIN + 1 beats (256 are built).
     - ``bond_skew_64_*`` at offsets 0 and P - 1 in both directions.
       ``top_skew_64`` passes. ``top_skew_64_late`` passes since the phase
       watch (H2) takes its walking lane down, while the walk itself
       (case V6) is open
   * - R12
     - With only the main tap fixed, a sampling shift of 0.1 UI is absorbed
       by the taps next to it and phase and taps wander together.
     - Medium
     - The first pre-cursor tap is also held at a programmed value outside
       LMS.
     - ``adapt_*`` (first pre-cursor and main tap never move under
       LMS), ``timing_lms_long`` (10^7 symbols at the operating SNR,
       phase and taps within the bounds of the clock-recovery chapter).
       The RMS phase error with LMS on is 0.0202 UI: open
   * - R13
     - Asserting the global reset moves a PI code from 40 to 0 at once.
     - Low
     - No hardware fix, because nothing can slew while the block is held in
       reset. The 4-code rule holds in every beat outside ``rst_n`` and the
       PHY is reset with the block.
     - ``timing_cold_lock`` (``rst_n`` in mid-traffic with the step check from the first beat after it), ``top_reset_traffic``
   * - R14
     - At the operating SNR (19.45 dB, where the detector's SER is 1e-4 on
       the reference channel) 16 detector positions per beat give 0.0235 UI
       RMS against 0.02 UI, because noise on the detector dominates. The
       timing branch's decision stage also misses the period by 453 ps
       before repair.
     - High
     - 32 positions at P = 160, with the gain bases of clock recovery
       scaled so the gain registers keep their meaning. The thresholds and
       expected levels are registered in the entry stage, a copy per four
       positions, and the decision stage compares its four path metrics
       pairwise.
     - ``timing_jitter_low_snr`` (0.0180 to 0.0185 UI), ``slicer_*``,
       ``cdr_*``, synthesis of the timing branch alone (+84 ps before
       repair at ``pd``)
   * - R15
     - In the shipped build both stages of the timing loop's round trip
       miss the clock before repair: the timing branch's multiply-add trees
       by 153 ps, because the multipliers recode the samples and each
       sample feeds about ten products, and clock recovery by 156 ps at the
       phase. A plain pipeline stage would lengthen the round trip past 5
       beats.
     - High
     - The timing branch writes each product as rows of the sample masked
       by one tap bit, in one flat sum per value. Clock recovery reduces
       the detector to two carry-save rows, which are shifted for the phase
       and the step, give the clamp compares without a carry chain, and
       feed the integral path, whose shift moved into its registered stage.
       The clamped phases are formed from the code alone.
     - Open: ``slicer_*``, ``cdr_*``, ``timing_*`` of the ci suite,
       ``top_one_lane``, ``top_repair`` and ``top_phase_jump`` pass, but
       the last ``make synth`` gave -102 ps (decision stage) and -289 ps,
       and the clamped-phase change has been through a flat lane only
       (+13 ps and -26 ps on the loop paths, -283 ps from ``transfer``)
   * - S1
     - F settles short of the true frequency by less than one transfer step
       and the remainder stays in the master's integrator, so ``clk`` and
       every idle lane, which advance by F alone, slide against the live
       lanes without limit.
     - High
     - The common step, which moves ``ref_pi_code`` and every lane that is
       not tracking, is the total step that the master took two beats
       earlier, so the common phase follows the live lanes without drift.
     - ``freq_share`` (common step is the master's step).
       ``top_dark_spare`` and ``_minus`` fail (phase walk and sparse errors): open
   * - S2
     - After a partner restart every lane relocks at a new marker phase but
       the group, whose φR never moves, reports every lane as a skew error
       for good. F also stays valid across the restart.
     - High
     - The group is taken down when no mapped lane has been aligned for two
       marker periods and re-forms at the next marker, and F is invalidated
       after 8,192 beats without a healthy lane.
     - ``deskew_window`` and ``bond_regroup`` (group down after two
       idle periods, formed anew), ``freq_share`` (F cleared after
       8,192 dark beats), ``bond_partner_restart`` and
       ``top_partner_restart`` (restart with every lane locked, see B2)
   * - S3
     - A lane that fails while no spare is eligible is never repaired, and
       after a brief loss of light on every lane the failed lanes stay
       mapped and erased although all are good again.
     - High
     - A failed mapped lane keeps a pending repair that starts when a spare
       becomes eligible, and is cancelled when the lane itself recovers with
       its own ID.
     - ``lane_mgr`` cases (no eligible spare then one appears, failed
       lane recovers first) and ``make model``
   * - S4
     - A dead input that alternates between the inner levels gives small
       slicer errors and a zero phase detector, so the fast detector sees a
       healthy lane and garbage leaves unflagged.
     - High
     - The fast detector also fires after three beats without an
       outer-level decision at any timing position.
     - ``health`` (dead input alternating between the inner levels)
   * - S5
     - Software commits a map that places a duplicate-ID spare on another
       logical lane, which erases that lane although its own physical lane
       is healthy.
     - Medium
     - A commit is rejected when two physical lanes of the new map are
       marker-locked with the same ID.
     - ``lane_mgr`` (commit rejected with RESULT 4)
   * - B1
     - The RAM wrapper keeps the last read word in a register of its own
       (about 680 flops per deskew lane at P = 160) beside the deskew
       lane's read holding register, to cover the cycle after a write in
       which the macros give no read data.
     - Low
     - The wrapper's read data is defined only in the cycle after a read
       and it has no register of its own. The deskew lane keeps the beats
       it still needs in its read holding register and, for an odd delay,
       in its beat holding register, which the write has just emptied, and
       passes tags on only from beats that were really read.
     - ``ram_macro_*`` (no old word after a write), ``deskew_window`` and
       ``bond_*`` (odd and even delays), the deskew-order proof (aligned
       lanes use only beats that were read)
   * - B2
     - After the partner restarts its markers at a new phase, a locked
       lane checks only its locked position, so the first marker at the
       new phase leaves as an unflagged payload beat on every lane, and
       the lane keeps its lock for four periods.
     - High
     - A locked lane keeps watching the search results of every other
       position. A stray sync word erases three consecutive aligned beats
       that cover its whole block, and a stray header with a good CRC drops
       the lock at once, after which that marker starts the new hunt. The
       expected marker's own block is not watched while that marker is
       present, since a CRC of 0xF9 followed by the fill reads as a sync
       word.
     - ``marker_*`` (stray headers with good and bad CRC, a slip),
       ``bond_partner_restart``, ``top_partner_restart``
   * - B3
     - A single marker damaged by noise on a locked lane carries no marker
       tag, so the group's marker read drops the lane for a whole marker
       period although its symbols never moved.
     - Medium
     - The marker tag follows the locked position and a second tag says
       whether the marker was good. The group checks the count of good
       markers and lets one damaged marker in a row pass, so a moved lane
       is still dropped by the marker lock (B2), by its phase watch and
       closed-eye detector, or at the read after a second damaged marker.
     - ``deskew_window`` (one damaged marker kept, two in a row dropped),
       ``marker_*`` (position and good tags), ``top_phase_jump_step``
       (dropped at the first moved marker, still a known issue before
       it)
   * - B4
     - In the 2 + 1 build with both mapped lanes failed, the spare of an
       accepted repair cannot align: the group goes down and only a mapped
       lane may form it again, so the repair times out.
     - High
     - The group forms from and is kept by the group lanes, which are the
       mapped lanes plus the spare of an accepted, outstanding repair, as
       the lane manager gives them. The spare then joins the group that is
       up or forms a new one on its own.
     - ``deskew_window`` (a group formed by a lane that only the mask
       names), and with the lane manager's mask (row V7)
       ``top_repair_second_failure``
   * - V5
     - A planned switch commits map[l] = s as soon as s reads aligned with
       ID l. After the partner switches s to lane l, s drops its old lock,
       shows the new candidate ID at once, and stays aligned in the deskew
       unit until the group's next marker read, so it reads aligned with ID
       l about one marker period before it has locked. The commit passes
       and lane l is erased until s has locked and joined.
     - High
     - The lane manager reports a lane aligned (in ``lm_status`` and
       ``LANE_STATUS``) only while it is marker-locked, and the interface
       specification names the three bits a planned switch waits for.
     - ``top_planned_switch`` passes in strict mode, ``csr_header``
       (aligned read only with marker lock), ``lane_mgr`` (``lm_status``
       against the model)
   * - V7
     - With every mapped lane failed the group goes down, only a mapped
       lane can form it again, and the spare of an accepted repair can
       never align, so the repair times out.
     - High
     - The lane manager gives the deskew unit ``group_lanes``, the mapped
       lanes and the spare of an accepted, outstanding repair, which may
       form and keep the group.
     - ``top_repair_second_failure`` passes in strict mode in the 2 + 1
       build, ``lane_mgr`` (``group_lanes`` against the model), ``make
       model`` (dead scope and ``fault_group_from_mapped_only``)
   * - LM1
     - A soft reset of a failed mapped lane takes its health monitor back
       to acquisition, which clears the failure and with it the repair
       need, so a lane that relocks with another ID is never repaired.
     - Medium
     - A lane in soft reset never counts as relocked with its own ID, so
       the kept need and the hold survive the reset until the lane locks
       with its own ID again.
     - ``lane_mgr`` (soft reset waiting for a spare, with a relock under
       another ID, and under an outstanding repair). Top-level test: open
   * - LM2
     - Clearing ``REPAIR_EN`` does not end an outstanding repair, and a
       link manager that keeps refusing gets a new request in the cycle
       after each refusal.
     - Medium
     - Clearing ``REPAIR_EN`` ends the repair as a timeout does, with both
       lanes held until release or until the link manager refuses the
       request. A refused lane waits ``REPAIR_HOLDOFF`` beats before its
       next request.
     - ``lane_mgr`` (hold-off length, cancel before the request is taken
       and after the accept, and a late refusal), ``make model`` (cancel
       scope, ``fault_cancel_frees_lanes`` and
       ``fault_cancel_release_on_accept``), ``top_repair_refused``.
       Top-level tests of the cancel with an accepting or silent link
       manager: open
   * - LM3
     - A lane dead from reset is never declared failed, so it is never
       repaired, and in a build where it is the only mapped lane the group
       never forms.
     - Medium
     - The health monitor declares it failed after ``ACQ_TIMEOUT``, the
       lane manager repairs it like any failed lane, and the spare of the
       accepted repair may form the group (V7).
     - ``lane_mgr`` (mapped lane dead from reset), ``make model`` (dead
       scope). Top-level test: open
   * - V6
     - With the 1+αD target the Mueller-Muller detector also measures the
       signal amplitude: a signal g times the slicer levels gives it a mean
       of (g - 1)·α·L·E[a²] per position. At P = 32 the AGC gain wanders by
       about 6% with the data, which pulled a lane 0.1 UI off, and with the
       loop's 20 degrees of phase margin the decision errors that followed
       slipped it, so it walked 10 UI with its shifted beats unflagged.
     - High
     - Clock recovery subtracts α times the gain term Σ v(d)·err, a beat
       late and outside the loop stage, and the gains were lowered to
       about 0.10 codes per code and 1/16 of that per beat.
     - ``cdr_*`` (the correction against the model). In
       ``top_skew_64_late`` lane 1 no longer walks and its phase stays
       within 0.07 UI, but two beats still carry one wrong symbol each.
       They come from the amplitude error itself in the data path: with
       AGC shift 5 or 6 they vanish. Open with the front end
   * - V8
     - Bursts of 1 to 8 wrong symbols in 32 at 26 dB on a lane that is not
       being repaired. The steady-state runs show them at the phase
       excursions of about 0.1 UI that the gain-error bias and the ringing
       loop of case V6 cause, not at a repair, a handoff or a transfer.
     - High
     - The fix of case V6. F + Ip is also formed from the registered F and
       integrator, so a transfer leaves every lane's total frequency
       unchanged in every beat (it lagged by one transfer before).
     - ``top_dark_spare`` and ``top_dark_spare_minus`` pass with no
       symbol error, and so does ``top_repair_200`` cut to 20 events
       (seed 20). The full 200 events were not run
   * - D1
     - A lane that is not tracking held whatever distance from the common
       phase it had when it stopped, and a tracking lane that slipped
       repeatedly could walk past the PHY's ±32 UI, so a spare could be
       outside the deskew window when a repair needed it.
     - High
     - While F is valid an idle lane is steered onto the common phase
       (an eighth of its distance per beat, at most one code, through the
       one 4-code clamp), and a tracking lane more than 1,536 codes away
       stops tracking until it is back within 32 codes. Before F is valid
       the common phase follows the lowest tracking lane, so lanes that
       acquire on their own stay near it.
     - ``cdr_*`` (steering and the guard), ``freq_share`` (the common
       step without F), ``top_dark_spare``, ``top_dark_spare_minus``
   * - D2
     - The clock-recovery gains sat a factor of two from instability on
       the default channel, and the loop gain grew with K, so a slicer with
       more positions would have made the loop unstable.
     - Medium
     - The gains count per 16 positions, and the defaults are stable with
       every gain doubled and unstable between two and four times.
       Software sets the gains of another channel by the rule in the
       interface specification (``CDR_CFG``).
     - ``timing_jitter`` at the default and doubled gains (by hand),
       ``cdr_*`` at K = 8 and 16
   * - A1
     - At P = 32 the AGC measures the mean amplitude over 32 samples per
       beat, and at the default shift its gain wanders by about 6% while the
       slicer levels stay put, so single symbols leave wrong and unflagged
       at 26 dB (``top_dark_spare``, ``top_dark_spare_minus`` and
       ``top_skew_64_late``, after the front end's loop gained a beat).
     - High
     - The lane runs the AGC two shifts slower once its training reaches
       ADAPT, when the equalizer and the levels take over the fine work.
     - ``top_dark_spare``, ``top_dark_spare_minus`` and
       ``top_skew_64_late`` pass with no symbol error, ``lane_*``
   * - H1
     - A one-UI jump of a lane's phase ramped over 8 beats closes the eye
       for about five beats, but the nearest-level slicer folds every error
       into half a spacing, so the burst check (errors above half a
       spacing) never fires and about 2,900 shifted beats leave unflagged
       until the next marker read. A fixed count of errors above a quarter
       spacing does not help: over 32 positions it reaches 16 to 20 in
       normal traffic at 17.5 to 18 dB, and 19 at the worst beat of the
       jump at 26 dB.
     - High
     - A closed-eye check compares the squared errors of the last two to
       four beats (at least 32 timing positions) with the lane's own
       average of about 256 beats
       (at least 8 per position) and fires at ``CLOSED_THRESH``/4 times
       it (5 by default). Normal traffic from 17.5 to 26 dB, with and
       without ±200 ppm and 0.2 UIpp, stays at or below 3.75 times; ramped
       jumps reach 7.25 to 12.75 times on nine seeds.
     - ``health`` and ``health_k8`` (closed eye: latency, threshold, floor,
       average, zero threshold, random traffic against the model),
       ``top_phase_jump`` passes
   * - H2
     - A lane's clock recovery walks about 10 UI at a steady rate while
       the taps follow (case V6), so the slicer errors stay small and the
       lane's shifted beats leave unflagged until its first bad marker is
       read.
     - High
     - The phase watch sums the lane's step minus the common step from a
       snapshot at each good marker and fires at half a UI: the hunt
       restarts at once and the good state is low until the lane has
       locked again. The alarm is a one-cycle hunt restart rather than a
       held one, because a held restart would keep the hunt from ever
       finding its marker. A snapshot needs a tracking lane, and a lane
       that stops tracking is disarmed.
     - ``phase_watch`` (exact alarm beat, relative jitter of 0.2 UIpp
       and ±200 ppm, lanes that do not track, soft reset, random traffic
       against the model). Before the fix of V6, ``top_skew_64_late``
       passed through the watch (lane 1 alarmed at beat 11,609, before its
       first shifted beat). Since that fix no top-level test drives a walk:
       open. No false alarm in ``top_jitter``, ``top_master_fail_step``,
       ``top_loss_of_signal`` and ``top_repair``
   * - H3
     - A step of exactly one UI between two ADC words moves the partner's
       stream by one symbol with no movement of the lane's phase and no
       slicer error above 7 LSB, so no check of the lane sees it.
     - High
     - None in the health monitor. The timing branch sees K of the P
       positions, and the discontinuity is absorbed by the slicer's
       decision paths. Catching it needs a check on every symbol (the
       FFE output or the MLSE's metrics at the step) or a faster check of
       the lane's alignment than the marker read.
     - ``top_phase_jump_step`` (known issue): open
   * - H4
     - A lane that is dead from reset (no signal, or no CDR lock) never
       comes up, so no failure cause applies and a mapped dead lane is
       never repaired.
     - High
     - A mapped lane still acquiring that has gone ``ACQ_TIMEOUT`` beats
       in a row without CDR lock (30,000 by default, the cold-lock bound)
       is declared failed, with ``LANE_STATUS.ACQ_TIMEOUT``, and the lane
       manager repairs it.
     - ``health`` and ``health_k8`` (acquisition timeout: exact beat,
       unmapped then mapped, CDR lock restarting the count, zero
       timeout). A top-level test of a dead mapped lane: open
   * - H5
     - A lane whose hunt is restarted by a fast check shows only that it
       is not locked, so software cannot tell a slip from a closed eye or a
       lane that never locked.
     - Low
     - ``LANE_STATUS`` bits 16 (phase alarm), 17 (quality alarm) and 18
       (acquisition timeout), each held until the lane is locked again or
       recovers.
     - ``health`` and ``phase_watch`` (held flags against the model); the
       register bits are wired by the register block
   * - V16
     - A lane still acquiring at a sampling phase far from the eye centre
       takes mostly wrong decisions, so the gain term of the gain-error
       correction (V6) no longer measures the gain. Near -0.35 UI the
       correction cancels the detector's pull, and a lane that starts with
       F valid at 0 ppm and without jitter stays there, unlocked. Three
       lanes of the shipped build did so for the whole of
       ``top_all_lanes_skew_short``.
     - High
     - The correction is held at zero until the integrator is released,
       which needs 128 quiet beats and so a phase near the eye centre.
     - ``timing_zero_ppm_seeded`` (fails without the fix),
       ``timing_zero_ppm_cold``, ``cdr_*`` (the hold against the model),
       ``top_all_lanes_skew_short`` passes
   * - V17
     - Before F was valid the common phase followed the lowest tracking
       lane, even while that lane was still pulling in, so a lane that had
       already taken a good marker saw its phase move against the
       reference and took a false phase alarm. In
       ``top_all_lanes_skew_short`` with seed 8, lane 5 alarmed 171 beats
       before F became valid while lane 0 pulled in.
     - Low
     - Before F is valid and without a master the common phase follows the
       lowest tracking lane whose phase watch is armed, and the lowest
       tracking lane only while no watch is armed. The watch's own rules
       are unchanged, so every lane that delivers unflagged words is
       watched as before. A lane that arms on a marker swept through the
       eye can still be followed while it pulls in (README, known issues).
     - ``freq_share`` (an armed lane above a lane pulling in at 5 codes a
       beat, which fails on a copy with the old rule), ``phase_watch``,
       ``top_all_lanes_skew_short`` with seed 8 by hand (no alarm). No
       top-level test fails without the fix: open
   * - V18
     - A locked lane whose phase steps by 0.25 UI and, three marker periods
       later, back by -0.25 UI can slip on the second step: the code first
       moves the wrong way, CDR lock drops and the lane locks again 2 to 5
       UI away. It is erased throughout, so no wrong word leaves, but it
       joins one marker period late.
     - Medium
     - Partly fixed. The detector's S-curve (``timing_scurve_*``) reverses
       0.21 to 0.22 UI early of the lock point at every K and at 19.45 and
       26 dB, so the step back, 16 codes early, lands past it, and the
       integrator then ran on the reversed mean until its trial count
       ended, which walked the lane by several UI (24 UI in the timing-loop
       testbench). A lock loss now returns to acquisition in the same beat
       and holds F alone, or without F the integrator of the last locked
       and quiet beat, so the proportional path alone takes the lane to the
       nearest stable point, at most one UI away. The step itself is still
       lost at 3 to 6 of 8 steps in the timing-loop testbench with 0.2 UIpp
       of jitter. Widening the early edge to about 0.4 UI needs better
       decisions or errors in the timing branch, where the detector's
       pre-cursor half carries a mean of -32 to -40 per 16 positions at the
       lock point. Moving the lock point to the range's centre would sample
       0.28 UI late and was not tried. The reversal came from wrong
       tentative decisions, and D1 to D3 fix it: the early edge is now
       -0.34 to -0.48 UI and the late side pulls to +0.48 UI.
     - ``cdr_*`` (lock loss with and without F, fails on the old RTL),
       ``timing_scurve_*``, all six ``timing_step_quarter_*`` (no lock
       loss and no slip in 8 steps each). ``top_phase_step_quarter`` and
       ``_low_snr`` (seed 52, 2 + 1 build) pass with no CDR lock drop,
       though each step still takes the lane's marker lock down for 4,650
       to 8,235 erased beats. The ``_l4`` variants and the shipped build
       were not run on this RTL: open
   * - T1
     - The frequency-sharing unit missed the clock before repair (-112 ps
       at ``freq``). The lanes' health reaches the transfer gate late in
       the beat, and F was summed from the gated transfer through a 22-bit
       ripple adder.
     - Medium
     - F is summed from the registered share instead, carry-select: the
       share stays within the transfer limit, so the low 10 bits are added
       and the upper 12 bits only take F, F + 1 or F - 1. The gate only
       enables the register. F is the same every beat.
     - ``freq_share`` and ``freq_share_l1`` against their cycle model, an
       assertion that the sum equals F plus the share,
       ``top_master_fail_step``, ``make synth`` (+767 ps)
   * - T2
     - The marker search missed the clock before repair (-84 ps at
       ``hit_seq``). Its second stage found the earliest of all P offsets
       with a P-bit increment and then selected the ID and count.
     - Medium
     - The first stage, which had more than 1.2 ns to spare, keeps the
       earliest candidate of each group of 16 offsets and whether the
       group has one, and the second stage picks the earliest group. The
       hit and its fields come out in the same cycle as before.
     - ``marker_p32``, ``marker_p32_last_offset``,
       ``marker_p160_offset0`` and ``marker_p160_full_period``,
       ``top_damaged_marker``, ``make synth`` (+583 ps for the marker unit)
   * - T3
     - The path from the lane manager's ``hold_failed`` through the lane's
       good state into the register block's read data missed the layout
       estimate by 60 ps. It crosses the kept lane's border twice.
     - Medium
     - The good bit of ``LANE_STATUS`` is read from a register and shows
       the good state one cycle late, as the interface specification now
       states. The beats' good tags and the lane manager still see the
       good state of their own cycle.
     - ``top_registers_l1``, ``_l2`` and ``_l4``, the ``_added`` variants,
       ``make synth`` (the path ends at ``good_q``, +1,146 ps). No test
       checks the one-cycle lag of the bit: open
   * - T4
     - The health thresholds (``HEALTH_MSE``, ``HEALTH_CFG``,
       ``ACQ_TIMEOUT``) entered the lane without a register, and the
       closed-eye limit multiplied ``CLOSED_THRESH`` straight from the
       lane's port. That path was not timed in the shipped build, and the
       health monitor alone misses the clock on it by 155 ps with the full
       input delay.
     - Medium
     - The lane registers the thresholds where they enter, as it does the
       front end's and the adaptation unit's settings, with the register
       block's reset values. A write takes effect one cycle later, and the
       limit is then multiplied from two registers.
     - ``health``, ``health_k8``, ``lane_p32`` with its ±200 ppm runs, the
       top-level ci tests of the small builds (``top_registers_*``,
       ``top_repair*``, ``top_dead_lane*``, ``top_loss_of_signal`` and the
       rest), ``make synth`` (+407 ps at the limit)
   * - M1
     - The phase watch's held alarm and the quality alarm ended one cycle
       after the marker lock rose. A lane that had been taken down was
       therefore not yet good in the beat of its confirming marker, the
       deskew unit did not join it there, and it joined one marker period
       later. Repairs onto a spare that had just locked took up to 13,110
       beats.
     - High
     - The marker unit also gives its lock one cycle ahead
       (``locked_next``), and both held alarms end on it, so they read
       clear in the cycle the lock rises and the lane joins at its
       confirming marker.
     - ``top_repair_200``, ``_minus`` and ``_plus`` (worst repair 8,829,
       9,003 and 8,961 beats, no wrong symbol)
   * - M2
     - A soft reset of a failed lane under repair clears its health
       monitor's failure, so ``lm_status.failed`` fell while the lane
       was still held and erased for its repair.
     - Low
     - The lane manager keeps the ``failed`` bit of ``lm_status`` high for
       a lane that has failed while it holds the lane, until the hold
       ends.
     - ``top_soft_reset_failed``
   * - T5
     - In the shipped build the register block (-249 ps) and the deskew
       buffer (-52 ps) missed the clock before repair, while each alone had
       more than 800 ps to spare. Their worst paths ran through nets of wide
       fan-out that synthesis leaves unbuffered: the register block's
       address decode into the read multiplexer, and the group's form
       signal into every deskew lane's delay and state.
     - Medium
     - The register block decodes the address in the setup phase and keeps
       one-hot selects with the request, so the access cycle only ORs the
       selected words. The deskew buffer forms the joining distance and its
       window check once for all lanes, a beat ahead, as a count-down, and
       the form signal only reaches ``group_up`` and the lanes' gates.
     - ``csr_*`` (with a new case of a setup phase in reset), ``bond_*``,
       ``deskew_window``, the top-level ci tests, the long repair and
       dark-spare runs on the 2 + 1 and four-lane builds, ``make synth``
       (+1,100 ps and +623 ps)
   * - V19
     - A lane that is marker-locked loses its CDR lock, walks by a UI while
       the lock is down and takes the lock again before its next marker.
       Nothing else took it down (a phase watch that follows itself, or a
       walk too slow for the watch), so it was good again as soon as the
       lock rose and left shifted beats unflagged until that marker.
     - High
     - A lane is good only while its phase watch is armed or arming, and
       the watch is armed only by a good marker taken with CDR lock and
       disarmed when the lock falls. After any CDR lock loss the lane stays
       erased until a good marker at its locked position, so a lane that
       has walked never gets there and drops its lock when the moved
       marker arrives. An assertion in the lane checks the good state
       against an independent record of that marker.
     - ``phase_watch`` (lock loss case, which fails on a copy of the watch
       without the rule), the lane's assertion, which held in the 36
       top-level ci tests of the 1 + 1 and 2 + 1 builds and the ``lane_p32``
       tests, all passing but the two known issues, and ``top_relock``,
       which drives the sequence on the 2 + 1 build, fails on the design
       before the rule (1,838 shifted beats unflagged) and passes with it
   * - V20
     - Before F is valid a lane still trying a wrong frequency could arm
       its watch on a marker taken as its phase swept through the eye
       (case V17), become the lane that the common phase follows, and give
       a locked lane a false phase alarm. In ``top_lock_time`` (+200 ppm,
       seed 23) lane 7 alarmed 11 beats after lane 3 armed that way.
     - Low
     - The watch arms only with CDR lock, which a lane on a wrong trial
       frequency does not have. Every armed lane is then a locked one, and
       a locked, healthy lane is a master candidate, so the common phase
       follows the master. The rule sits in the phase watch, and the
       frequency-sharing unit is unchanged. The interface specification
       states that no lane may show ``PHASE_ALARM`` in a cold lock.
     - ``phase_watch``, and ``top_lock_time`` on the shipped build (+200
       ppm, seed 23, the run that showed the alarm), which now reads
       ``PHASE_ALARM`` on every lane every 256 beats and fails on any alarm:
       no alarm, cold lock of every lane in 5,160 beats, seeded lock in 594
   * - V21
     - No port showed the ADC word on which a committed swap takes effect,
       so no test could aim a swap at a marker's word, one of the corner
       cases of the requirements, and ``top_marker_on_swap`` could not tell
       which of its five swaps landed there.
     - Low
     - None in the RTL. The commit is not delayed inside the lane, so the
       interface specification now gives the edge (the one at which the
       commit's transfer completes) and its conditions. The lane has three
       cover points for a first new word before, on and after the word of
       the marker's first symbol.
     - ``top_marker_on_swap`` and ``top_marker_on_swap_late``, whose
       ``COVERS`` lines make the covered run fail unless each of the three
       points is hit in the test's own run
   * - C1
     - Clock recovery missed the clock before repair at ``phase`` (-265 ps
       in the shipped build), and by 283 ps in the flat lane on the path
       from the frequency unit's ``transfer``, which enters with the full
       input delay. The transfer went through a three-input sum and then
       the integrator's saturation compares, and F and the common step
       each went through a sum and then a second sum or compare.
     - Medium
     - The integrator adds the registered terms first, and the transfer
       (never above 1/256 code) enters only the low ten bits, with the upper
       bits chosen from the partial sum, one more or one less. Saturation
       is decided from the partial sum and a 12-bit compare with the
       transfer. F enters each of its sums once as the last operand, and an
       idle lane compares the common step with registered limits, and the
       accumulator and F + Ip are summed before the detector's rows arrive.
       The results are unchanged, and the round trip stays at 5 beats.
     - ``cdr_*`` against the model, with the integrator held at both
       limits under transfers of ±256 (a swapped upper-bit choice fails
       it), the timing-loop ci tests. The restructured unit has not been
       synthesized, so whether it meets the clock is open
   * - T8
     - The timing branch's entry stage formed every value from the front
       end's output register in one multiply-add tree with its carry chain,
       rounding and saturation, and missed the clock before repair (-188 ps
       at ``values`` in the shipped build). Splitting it into two stages
       the plain way would make the timing loop's round trip 6 beats, while
       the jitter budget and the loop gains were set for 5.
     - Medium
     - The branch takes the ADC word beside the front end's input stage, so
       the front end's register leaves the loop. The bank is registered two
       cycles ahead, a scale stage a cycle ahead forms the taps times the
       beat's gain (and the last beat's gain for the history), the products
       stage reduces each value to two carry-save
       rows, and the values stage adds the offset term, rounds once and
       saturates. The round trip stays at 5 beats. The value is no longer
       rounded after the front end, so it can differ from the FFE's by about
       one LSB, and more where the front end saturates. The branch does not
       feed the data output.
     - ``slicer_*`` against the model of the new rule (gains and offsets
       changing between beats), ``timing_round_trip`` (5 beats), the other
       ``timing_*`` ci tests and ``timing_jitter*`` of the long suite,
       ``lane_*``, six top-level ci tests, and the layout of
       ``ajr_slicer_p16`` (+204 ps before repair, routed and proved equal).
       The unit at P = 160 and the shipped build were not synthesized
       again: open
   * - T6
     - In the shipped build the layout estimate missed the clock by 79 ps
       on a path from a lane's ``adc_valid`` port through its health into
       frequency sharing, and a flat lane missed by 283 ps from the
       ``transfer`` port into the integrator. The transfer was gated by
       the master's health in the same beat, so the path ran from one
       lane's ADC port through the election into every lane's integrator.
     - Medium
     - The transfer leaves frequency sharing from a register, and F adds
       the same register, so every tracking lane still takes exactly what
       F gains in the same beat. The gate is decided a beat ahead from the
       next master and the health of this beat, so the transfer stops one
       beat after the master's health drops (one more transfer of at most
       1/256 code), and the settle delay and the resume beat stay as they
       were. This replaces the carry-select sum of T1. The timing loop's
       round trip does not change.
     - ``freq_share`` and ``freq_share_l1`` against their cycle model
       (which decides the gate a beat ahead), the handoff case (the last
       transfer lands, the next one stops), ``top_master_fail_step``,
       ``top_master_fail_step_low_snr``, ``top_repair``, ``make synth``
   * - T7
     - The health monitor and the lane's health took the ADC's valid
       straight from the block's port, which has the full 1.0 ns input
       delay, and the health went on into frequency sharing in the same
       beat.
     - Low
     - The lane registers the valid once for the health monitor and for
       its health. A lost signal now takes the lane's health down one beat
       later. The beat that leaves the lane then still carries samples
       from about 40 beats earlier, and the marker lock, which also drops
       on the lost valid, lowers the good state in the following beat.
     - ``health``, ``health_k8``, ``top_loss_of_signal``, ``top_repair``,
       the ci tests of the 2 + 1 build, ``make synth``
   * - H6
     - At 19.45 dB a locked lane that follows a 0.25 UI step of the
       partner's phase samples off the eye centre for up to about 30 beats
       with its CDR lock kept. Beats with 9 to 16 of their 32 symbols wrong
       left unflagged (13 words in ``top_phase_step_quarter_low_snr``),
       because the lane's own average is already high at that SNR and the
       closed-eye ratio stayed below 5.
     - High
     - A fourth check of the fast quality detector compares the clipped
       squared slicer errors of both symbols at every position over eight
       beats with an absolute limit (``HEALTH_ENERGY``, 48 per error by
       default), while the CDR is locked. It drops the good state 7 beats
       after the ADC word that completes the window, against the 59 of the
       erasure bound, so the window may end well after the first bad beat.
       The limit was set from the measured spread at the operating SNR,
       and below it the check takes a noisy lane down (interface chapter,
       "Bonded output").
     - ``health``, ``health_k8`` (limit, clip, latency, CDR-lock gating, and
       beats at 60 per error that pass every other check; both fail with
       the check removed), ``csr_header``, ``top_registers_added_l1`` and
       ``_l2``, ``top_phase_step_quarter_low_snr`` (no unflagged wrong
       word). The long runs ``_l4`` and ``_shipped`` and the shipped
       jitter runs at 19.45 dB were not run on this RTL: open
   * - T9
     - Clock recovery missed the clock before repair by 447 ps at
       ``lift_down`` in the shipped build. The lane's ``adc_valid`` port,
       with the full 1.0 ns input delay, reached clock recovery's signal
       detect directly, and the start that it decides chose a zero offset
       in front of the sum of the offset and F. Choosing between two
       finished sums in the same beat does not help, because synthesis
       builds one carry chain for both and puts the choice in front of it
       again.
     - Medium
     - Clock recovery takes the lane's registered valid, which the health
       monitor already used, so it starts and stops tracking one beat later
       (two cycles after the valid, as the interface specification states).
       The sums with the offset and with F alone are registered apart, and
       the registered start picks one of them in the loop stage, where both
       are early. The results are otherwise unchanged, and the round trip
       stays at 5 beats.
     - ``cdr_*`` against the model, ``lane_*``, the timing-loop ci tests,
       ``top_loss_of_signal``, ``top_dead_lane``, ``top_repair``, the
       lane's assertion that tracking stops two cycles after the valid
       falls, ``make synth`` on 0dbf2fb, in which the path from the valid
       is gone
   * - T10
     - The report of signals between units failed on ``pd`` (-20 ps).
       ``pd`` leaves the timing branch from its register, as the rule asks,
       so the receiving side is at fault: clock recovery's loop stage takes
       the detector's carry-save tree, the gain shift and the phase sum in
       one beat. Synthesis trades time for area on these paths until its
       layout estimate just meets the clock, and their slack before repair
       then lands near zero, on either side from one draw to the next.
     - Medium
     - The sums after the detector's tree (phase, step, the held detector
       and the clamp compares) are written as prefix adders on carry-save
       rows, and synthesis builds the loop registers ``phase``, ``step`` and
       ``ki_term`` for the clock less 350 ps and the sums of F for the
       clock less 300 ps, and reports them against the clock (chapter
       "Synthesis, timing and layout", section "Constraints"). A register in
       the loop stage would make the round trip 6 beats, so none was added.
     - ``cdr_*`` against the model, the timing-loop ci tests. With a margin
       of 150 ps on the loop registers alone, the shipped build still
       missed by 1.5 ps on ``pd`` and by 98 ps on the sums of F. The larger
       margins have not been synthesized in the shipped build: open
   * - T11
     - The layout estimate of the shipped build missed the clock by 27 ps
       from the health monitor's ``mse`` to the lane's status. That
       register also feeds the monitor's MSE threshold compare.
     - Low
     - The lane keeps its own copy of ``mse`` for the status, one cycle
       later, so the path to the lane's border starts at a register with
       no other load. The lane's ``MSE`` register shows the value one cycle
       after the monitor publishes it.
     - The ci tests of the 2 + 1 build run with it, but no test checks the
       value of ``MSE``. ``make synth-repeat`` on a0fd7c1: the path from
       ``mse`` to the lane's border is not among the estimate's worst 25.
       ``make synth`` on e0f8088 has the copy itself 19 ps late at the
       border (case T19): open
   * - D1
     - A locked lane whose partner steps by +0.25 UI and back
       (``timing_step_quarter_*``). With the target's levels about 30% of
       the tentative decisions are wrong 0.25 UI early, where the
       equalized pulse is about 0.78 on the main cursor and 0.79 on the
       post-cursor, and the detector's mean reverses 0.21 to 0.22 UI early
       and is weak past 0.25 UI late. The lane then sits off the eye centre
       until the large-error average takes its lock down, at 3 to 6 of 8
       steps.
     - Medium
     - The timing branch decides every chain with three pulse models,
       the target and the target with 3/16 of a level moved between the
       main cursor and the post-cursor either way, and takes each beat's
       decisions from the model whose averaged fit is best, with the late
       model preferred by one LSB per symbol and a model kept only while
       it also fits the last beat better than the target. The errors stay
       against the target's levels. The choice lags the decisions by three
       beats, the round trip stays at 5 beats, and the decision stage now
       holds three sets of passes. At P = 16 it still meets the clock
       before repair (+23 ps at ``pd``, +204 ps before the models).
     - ``slicer_*`` (the choice of every beat against the testbench's
       model, every model chosen), ``timing_scurve_*``,
       ``timing_step_quarter_*``, the ``timing_*`` ci tests and the long
       suite, synthesis of ``ajr_slicer_p16``. Synthesis at P = 160 and
       the shipped build: open
   * - D2
     - With the decisions right far from the eye centre, G measures the
       fall of the main cursor rather than the gain, and the gain-error
       correction added several times its normal size to the pull of a
       quarter-UI excursion. The integrator then took up so much frequency
       that the lane overshot the step back and slipped one UI (3 of 8
       steps in ``timing_step_quarter_p32``).
     - Medium
     - The correction is held within 64 per 16 positions, about twice its
       value at the lock point. An AGC gain more than about 4% low is then
       corrected only in part (one code of phase for 8%).
     - ``cdr_*`` against their model with the limit,
       ``timing_step_quarter_*``, ``timing_gain_sweep``
   * - D3
     - With D1 and D2 the detector pulls at up to 400 per 16 positions a
       quarter UI off the eye centre, and the integrator took up enough
       frequency on a +0.25 UI step at P = 160 to carry the lane about a
       quarter UI past the centre, where the large-error average took the
       lock down (5 of 8 steps in ``timing_step_quarter_p160``, no slip).
     - Medium
     - The integrator takes the corrected detector limited to 256 per 16
       positions. The proportional path and the lock detector take it
       unlimited. The limit sits in the registered stage that also shifts
       the integral term, which has not been synthesized with it.
     - ``cdr_*`` against their model with the limit (the model without it
       fails), ``timing_step_quarter_*``, ``timing_gain_sweep``, the long
       suite
   * - T12
     - Clock recovery missed the clock before repair by 98 ps at
       ``room_up_run`` in the shipped build, and the report of signals
       between units by 98 ps on ``freq``. F left frequency sharing from
       one register, so bit 0 reached the nine lanes through one inverter
       with a fan-out of 38, which the timing before repair does not
       buffer (344 ps, with a slew of 692 ps). Synthesis then built the
       27-bit sum behind it as a ripple chain.
     - Medium
     - Frequency sharing loads a copy of ``freq``, ``freq_valid``,
       ``transfer`` and ``common_step`` for every lane in the same beat as
       its own registers, and each lane reads only its own copy, so values
       and latency are unchanged and the round trip stays at 5 beats. A
       keep on the copies' block stops synthesis from joining them. With
       the keep removed, ``make synth SYNTH_TOP=ajr_freq_share`` gave 102
       registers instead of 705. The design chapter states the rule for
       every value handed to all lanes.
     - ``freq_share`` and ``freq_share_l1`` (every copy against the cycle
       model; a copy one beat late, or one that drops the transfer, fails
       both the bench and the unit's assertion, run on a copy of the RTL),
       ``cdr_*``, ``lane_*``, the timing-loop ci tests,
       ``top_master_fail_step`` and ``_low_snr``, ``top_repair``,
       ``top_relock``, ``make synth`` on 7a2330f, e9f2336 and 9be0ebd
       (``freq`` +894 ps and +917 ps, clock recovery's sums of F no longer
       among its worst paths)
   * - T13
     - With the same text, the slack before repair of a unit moves by up
       to a few hundred picoseconds from one draw of the cells to the
       next. The timing branch went from +58 ps to -37 ps at ``pd``, the
       lane manager from +253 ps to -47 ps at its repair need ``keep``,
       and clock recovery from +97 ps to -30 ps at ``drift``, each on a
       path inside its own unit.
     - Low
     - No change of the RTL. Synthesis builds ``pd`` for the clock less
       150 ps, the lane manager's ``keep``, ``map`` and ``lanes_active``
       for the clock less 200 ps (on the shipped top only,
       ``syn/synth_margins_top.txt``), and clock recovery's ``drift`` for
       the clock less 150 ps.
     - ``make synth`` on 7a2330f (``pd`` margin), e9f2336 (lane manager)
       and 9be0ebd (``drift``). On 9be0ebd every unit meets the clock before
       repair, the worst by 60 ps, and every signal between units by
       161 ps. ``make synth`` still fails on case T14
   * - T14
     - The layout estimate of the shipped build misses the clock by 27 to
       40 ps from the register block's soft-reset bit of a lane to the
       lane's ``lane_cfg`` port (bit 111). The register leaves the bit at
       about 190 ps and the estimate needs it at the lane's border by
       about 204 ps, because the lane spends the rest of the beat behind
       its fan-out. The same path missed by 42 ps in the run on 900536d.
       In a flat synthesis of the lane with a path report from that port
       added, its longest path ran through the marker unit into the
       unit's output registers (``out_marker_good``).
     - Low
     - Not fixed. The lane takes the soft reset directly, and the
       interface specification has it leave soft reset in the cycle after
       the bit is cleared, so a register in the lane would change a
       latency at the ports. Case T15 adds that register and moves the
       latency.
     - ``make synth`` on 7a2330f (-27 ps, twice), e9f2336 (-40 ps) and
       9be0ebd (-40 ps, twice). ``make synth-repeat`` on a0fd7c1, with case
       T15: the soft reset's path is no longer among the estimate's worst
       25, and the estimate now misses at ``good_q`` (case T18): closed
   * - T15
     - The soft reset of case T14 entered the lane from its port and
       drove the synchronous reset of every unit directly, so the lane's
       whole fan-out had to fit behind a bit that arrives at the border
       about 200 ps into the beat. The deskew buffer and the lane manager
       took the same bit from the register block.
     - Low
     - The lane registers the bit on entry, in one copy per unit, one
       for its own health and good state and one on its ``lane_reset``
       port for the deskew buffer and the lane manager, all loaded in the
       same beat (an assertion checks it) and kept apart in synthesis.
       Every part of the block sees the lane's soft reset in the same
       cycle, one cycle after the register bit. The interface
       specification now has the lane in soft reset from the cycle after
       the setting write's ``pready`` (before: that cycle) up to and
       including the cycle of the clearing write's ``pready`` (before:
       the cycle before it).
     - ``top_reset_traffic`` (the locks on ``lm_status`` three cycles
       after the write's ``pready``, and the first erased output beat two
       cycles after it; the RTL before the change fails it, and a copy
       with one register copy stuck at zero fails the copies' assertion),
       ``lane_*`` and the ci tests of the one-lane, 2 + 1, four-lane and
       eight-lane builds. A flat synthesis of the lane (``make synth
       SYNTH_TOP=ajr_lane SYNTH_KEEP= SYNTH_UNITS=u_frontend`` on
       0b7c98b) kept the ten copies apart and gave the marker unit
       +573 ps, with its worst path inside the unit, against -32 ps from
       the soft reset on a8833cd, and a layout estimate of +75 ps.
       ``make synth-repeat`` of the shipped build on a0fd7c1 kept the
       copies apart and gave ``soft_reset`` +927 ps and ``lane_reset``
       +482 ps, and ``lane_cfg`` +587 ps: closed
   * - T16
     - The lane's signal-detect status bit and the marker unit's forced
       unlock still took ``adc_valid`` from the port with its full 1.0 ns
       input delay, while clock recovery, the health monitor and the
       lane's health took the lane's register of it (cases T7 and T9).
       An earlier layout estimate missed by 79 ps from ``adc_valid`` to
       ``healthy``.
     - Low
     - Both take the register. ``LANE_STATUS`` bit 0 shows the register,
       and a fall of ``adc_valid`` in cycle c takes the marker lock down
       from cycle c + 2 (before: c + 1). The good state already fell in
       cycle c + 1 through the lane's health, so no beat is left unerased
       for longer.
     - ``top_reset_traffic`` (the spare's marker lock on ``lm_status``
       three cycles after ``adc_valid`` falls), ``top_loss_of_signal``,
       ``top_dead_lane``, ``lane_*``
   * - T17
     - A check of the shipped top against the rule for signals between
       units found signals that leave their unit through logic and had no
       share of the period: ``aligned`` (a decode of the deskew lane's
       state), the phase watch's ``confirmed`` into the good state, the
       lane's ``force_unlock`` and AGC shift, the top's ``is_master``,
       interrupt causes and the OR of ``hold_failed`` with ``failed``
       into the crossbar, and ``good_now`` into the crossbar. The bank
       handshake, which comes from registers, had no stated share of the
       adaptation unit.
     - Low
     - Each is listed with its shares in the design chapter and has a
       row in the synthesis report's list of signals. The bank handshake
       keeps its specified timing at the ports, so it is not registered,
       and the adaptation unit may use 80% of the beat for it.
     - ``make synth-repeat`` on a0fd7c1 found the registers of every new
       row, and every one of the 44 rows meets the clock before repair
       (``bank_handshake`` +1,779 ps, ``force_unlock`` +927 ps,
       ``locked_next`` +718 ps): closed
   * - T18
     - The timing branch synthesized alone at P = 160 missed the clock
       before repair by 190 ps between ``values`` and ``pd`` (888,681
       cells, 12,929 registers). Every ``values`` bit fed the compares and
       differences of three pulse models and four previous levels, and
       synthesis gave it one small inverter for 81 loads, so 545 ps passed
       before the first gate of the decision stage. The thresholds and
       expected levels, written as one copy for every four positions, had
       been joined back into one register set whose bits drove over a
       hundred loads.
     - Medium
     - The values stage loads twelve copies of every value, one for each
       model and previous level, and every position has its own copy of
       the thresholds and expected levels, all under a keep. Each path
       takes its two newest decisions, its error and its two newest costs
       from tables formed for every decision of the second oldest symbol,
       and the registered model choice selects the chosen model's paths
       before their best-path flags arrive. Decisions and latency are
       unchanged, and the round trip stays at 5 beats. The branch grows to
       944,712 cells and 47,906 registers, and still misses by 27 ps at
       ``pd`` (4 end points) with the layout estimate at +95 ps. Another
       draw of the same text (``SYNTH_SEED=1``) gave -98 ps. The worst
       paths now run through the selects that the candidate decisions
       drive and through the path sums and their compares. No register was
       added inside the stage.
     - ``slicer_*`` (decisions, errors and model choice against the
       testbench's model, unchanged), the RTL's assertion that every copy
       equals ``values`` (a copy of the RTL that loaded one copy with a
       flipped bit failed ``slicer_p32_t8`` on it), ``timing_round_trip``
       (5 beats), ``timing_step_quarter_p32``, ``timing_scurve_p32``,
       ``timing_jitter``. The text as merged, alone at P = 160 with the
       shipped build's 150 ps margin on ``pd``, meets the clock before
       repair by 37 ps (945,836 cells, 48,122 registers), but ``make
       synth-repeat`` of the shipped build on a0fd7c1 gives the branch
       -48 ps in both runs, and the layout estimate misses by 32 ps at the
       lane's border from ``good_q`` into ``lane_stat``: open
   * - T19
     - ``make synth-repeat`` of the shipped build on a0fd7c1: the layout
       estimate missed the clock by 32 ps from the lane's ``good_q`` into
       ``lane_stat``, by 30 ps from the health monitor's ``acq_failed``
       into the same port, by 26 ps from the timing branch's ``pd`` into
       the lane's port towards the eye histogram, and by 2.5 ps on the
       paths from the lane manager's ``hunt_restart`` into the lane.
       Synthesis builds the lane once and gives every port a time at its
       border. A register that drives a port straight into logic on the
       far side is given little more than its own delay, and the built
       lane then reached the heavily loaded ports 20 to 30 ps later. A
       copy with no other load does not help, as ``mse_status`` (case
       T11) shows below.
     - Low
     - The good, failure and failure-cause bits of ``LANE_STATUS`` (bits
       6, 4, 18 and 19) are loaded by registers in the top, from the
       lane's ``good_now`` and status, and the eye histogram takes every
       lane's decisions through a register stage in the top, one beat
       late. The lane's ``good_q`` goes. Bits 4, 18 and 19 now show the
       health monitor one cycle late, as bit 6 already did, so a failure
       and its cause are still set in the same cycle. ``hunt_restart`` is
       not changed.
     - ``make synth`` on e0f8088: none of the first three paths is among
       the estimate's four latest of its kind, the last of which is at
       -19 ps, so their slack is not known. The estimate misses by 69 ps
       from clock recovery's ``tracking`` to the lane's port, by 19 ps
       from ``mse_status``, both paths unchanged, by 4.0 ps from
       ``hold_failed`` through the lane to ``good_now``, whose port now
       also feeds the good flag's register, and by 4.6 ps at
       ``hunt_restart``. ``top_registers_l1``, ``_l2`` and ``_l4``,
       ``top_reset_traffic``, ``top_pulse_glitch`` and
       ``top_pulse_glitch_pair`` (failed set within 59 cycles of a
       shot), ``top_dead_lane_no_lock`` (acquisition timeout) and the
       other ci tests of the small tops pass. No test compares the eye
       histogram's bins with the model: open
   * - T20
     - The ``signal_detect`` field of ``lm_status`` came from the lane
       manager's register of the block's ``adc_valid`` port, so it had a
       register of its own beside the lane's signal detect, and the port's
       1.0 ns input delay ran into the lane manager.
     - Low
     - The field takes the lane's register of ``adc_valid`` (``signal_q``)
       through the lane's status. A fall of ``adc_valid`` in cycle c now
       shows on ``lm_status`` from cycle c + 2 (before: c + 1), one cycle
       after ``LANE_STATUS`` bit 0, as every other field of ``lm_status``
       follows its source. The lane manager's health and relock checks see
       it one cycle later too, still before the lane's locks fall.
     - The top's assertion that ``lm_status`` shows the lane's signal
       detect of the cycle before (a copy of the RTL with the old wiring
       fails it in ``top_reset_traffic`` at cycle 13).
       ``top_reset_traffic``, ``top_loss_of_signal``, ``top_dead_lane``,
       ``top_dead_lane_no_lock`` and the other ci tests of the small tops
       pass with it. No bench check reads the field's cycle: closed
   * - H7
     - A lane that rides a quarter-UI step of the partner's phase keeps its
       CDR lock, but the step fires its error-energy or closed-eye check,
       which restarted the marker hunt. The lane was erased for 4,656 to
       8,238 beats per step (``top_phase_step_quarter``, 26 and 19.45 dB),
       although its alignment had not moved.
     - Medium
     - A closed-eye, error-energy or burst drop of a marker-locked lane
       with CDR lock puts it in quality hold instead. The lane keeps its
       marker lock and alignment and stays erased until the first good
       marker at its locked position written with CDR lock, 128 cycles or
       more after ``quality_ok`` was last low, whose beat is written good.
       The wait covers the 41 to 44 cycles from an ADC word to the deskew
       write: the first version ended the hold at any marker written with
       ``quality_ok`` high, and in ``top_step_marker`` a marker two ADC
       words after a +0.25 UI step let 14 beats with up to 14 wrong symbols
       out unflagged. A fall of the marker lock ends the hold, so that a
       restarted hunt does not count towards the quality limit
       (``top_step_sweep`` failed a lane that way). A dead input, any drop
       without CDR lock and any drop of a lane that is not marker-locked
       still restart the hunt. A lane in the hold is not a master
       candidate, and its beats do not count towards recovery.
     - ``health``, ``health_k8`` (hold kept, ended at the 128th quiet cycle
       and not before, ended by a lock fall, and restarted, against the
       model in every cycle), ``lane_p32_quality_hold`` (marker lock kept
       through five noise bursts, one marker written during a drop and one
       117 cycles after it, good state as the text gives it in every beat,
       no wrong beat left good), ``top_step_marker``, ``top_step_sweep``,
       ``top_quarter_step_aimed`` (16 shots aimed around a marker word,
       spans of 4,138 to 4,223 payload beats), ``top_phase_step_quarter``
       and ``_low_snr`` with the rest of the ci suite, ``_l4`` and
       ``_low_snr_l4`` (spans 2,566 and 2,050, 561 and 4,140), and on the
       shipped build ``_shipped`` and ``_low_snr_shipped`` (2,566 and 2,049,
       561 and 4,139), every step with no marker lock drop
   * - H8
     - With quality hold, a lane whose signal has degraded for good (at
       17.5 dB, for example) keeps its CDR lock and marker lock and is held
       erased for ever, with no failure, so no repair starts.
     - Medium
     - The monitor counts the cycles in quality hold with CDR lock and
       fails the lane in the cycle after the one that takes the count to
       or past ``QUALITY_LIMIT`` (0x068, 12,288 by default, zero turns it off),
       with ``LANE_STATUS.QUALITY_TIMEOUT`` beside ``FAILED``. The count
       clears only after the lane has been good from one good marker at
       its locked position to the next, so a lane that falls back into the
       hold keeps its count.
     - ``health``, ``health_k8`` (the exact cycle, a kept count, a cleared
       count, beats without CDR lock, an acquiring lane, a zero limit,
       recovery), ``lane_p32_quality_limit`` (failed exactly 300 cycles after
       the hold began, recovery after the hold), ``csr_header`` (register,
       reset value, field and status bit), ``top_quality_limit`` (16 dB,
       failed after about 12,282 held cycles and repaired onto the spare),
       ``_17db``, ``_master`` and ``_spare``
   * - H9
     - Writing ``CLOSED_THRESH`` from zero fired the closed-eye check for
       one beat on any traffic: the check's enable took the new value a
       cycle before its limit register, which still held the zero product.
     - Low
     - The enable is registered with the limit, so the check uses the old
       threshold up to cycle c + 1 and the new one from c + 2 after a
       write with ``pready`` in cycle c. Every other check compares with
       the threshold of its own cycle, new from c + 1, and the burst check
       judges each beat against its own cycle's threshold.
     - ``health``, ``health_k8`` (every threshold written to and from zero
       and to another value under quiet traffic with no drop or failure,
       and the model checks ``quality_ok`` in every cycle; on a copy with
       the old enable the write from zero to 20 fails, as do the
       closed-eye and error-energy cases), ``top_threshold_writes_closed``
       and the other threshold-write tests
   * - H10
     - A change of the MSE window under traffic failed every lane: the
       running window went on with the new length, so a window shortened
       from 4,096 beats to 16 ended at once and its whole sum, divided by
       the new length, was compared with ``HEALTH_MSE``
       (``top_threshold_writes_window_tight``, seed 81, on this branch and
       on main).
     - Medium
     - A change of ``mse_window_log2`` restarts the window as the soft
       reset does: the running window is dropped without a compare, the
       next cycle starts the first new window, and that window does not
       count towards recovery. The MSE output keeps its last value until
       the new window ends.
     - ``health``, ``health_k8`` (the model restarts the window on every
       change, and a case changes it between 4, 1,024 and 16 beats in mid
       window under traffic with ``HEALTH_MSE`` at 64, with no failure;
       the RTL without the restart fails the model at the first change),
       ``top_threshold_writes_window_tight``
   * - V22
     - In the shipped build at 19.45 dB, ``top_master_fail_step_low_snr_shipped``
       erased four surviving lanes for about 5,140 beats when the CDR master
       failed during a +100 ppm step, and the erasure was put down to the
       handoff.
     - Medium
     - None in the RTL, because the handoff does not move the surviving
       lanes. On a copy of the test that printed every lane's sampling error
       against the channel model and each health monitor's eight-beat error
       energy, the error-energy check fired on six of the nine lanes 19 to
       26 beats after the step. The master was one of them, and its drop
       started the handoff 19 beats before its signal was lost. At P = 160
       the step is 1.02 codes per beat. The test itself now prints that
       each surviving lane's phase moved 0.115 to 0.141 UI from its mean in
       the 512 beats from the step, against 0.020 to 0.040 UI in the 256
       beats before it, and the copy's energy rose from 20 to 23 per error
       to 44 to 59 per error against the limit of 48. The same run without the signal loss tripped the same lanes in
       the same beats. With the check off (limit 0), the surviving lanes'
       phases were the same at every sampled beat with and without the
       master's loss and the handoff that followed it. Twice the
       proportional gain (KP 3) kept the move to 0.06 to 0.09 UI and the
       energy to at most 43 per error, and no surviving lane tripped, but
       the loop-gain sweep (``timing_gain_sweep``) gives that setting 0.0220 UI RMS at 19.45 dB
       against the target of 0.02 UI, so the default stays. At 26 dB the same
       step trips the closed-eye check instead, on every surviving lane 14
       to 21 beats after it (a copy of ``top_handoff_start_shipped`` that
       printed which fast check fired). The interface specification now
       states exactly which transfer lands after the master drops and when
       the next one comes.
     - ``freq_share``, whose handoff case checks that the transfer decided
       before the drop lands in F and in every lane copy in the first beat
       of the drop, that none lands in the next 63 beats and that the new
       master's first one lands 64 beats after the drop (a copy that
       stopped the transfer in the beat of the drop and a copy that let a
       second one land each failed it). ``top_master_fail_step_low_snr_shipped``
       now prints each surviving lane's largest phase move through the
       step and still fails: open
   * - V23
     - In the shipped build the +100 ppm step of case V22 took every lane's
       health down within 28 beats, before F had taken any of the step
       (``top_handoff_middle_low_snr_shipped``, seed 13). With no master
       the common step was F, so the common phase left every lane behind
       by about a code per beat. No lane was healthy again before the run
       ended 8,620 beats after the step, when every lane showed
       ``PHASE_ALARM``, no CDR lock and failed (``LANE_STATUS`` 0x3x411),
       and F would have expired only after 8,192 dark beats.
     - High
     - Without a master the common step follows the lowest-numbered
       tracking lane whose phase watch is armed, or else the
       lowest-numbered tracking lane, whether F is valid or not, and it is
       F only when no lane tracks. A lane that keeps its CDR lock through
       the step thus keeps the common phase with it. The RTL changes one
       condition, and the specification's "Frequency sharing" gives the
       rule and its reason.
     - ``freq_share``, whose new case takes every lane's health away while
       F lags a step and checks that the common step follows the armed
       lane and then F once no lane tracks (the previous RTL failed it and
       the model's random beats), ``freq_share_step`` (proved), the 74 ci
       tests of the small builds and the 16 ci ``top_handoff_*`` tests.
       ``top_handoff_middle_low_snr_shipped`` (``make test-long``) now
       elects a master again 6,911 beats after the step, ends with F at
       -67,159 against -67,109 and keeps every surviving lane within 11
       codes of the common phase, and ``top_handoff_start_shipped`` (26 dB)
       comes back at the same beat. Both still fail on the erasures of case
       V22: open
   * - V24
     - Second attempt at case V22. A +100 ppm step of the partner at
       P = 160 moves every lane's phase 0.115 to 0.141 UI before the loop
       turns, and the error energy of the surviving lanes peaks at 44.2 to
       59.7 per error against the limit of 48, so most lanes are erased in
       quality hold when the master fails during the step
       (``top_handoff_start_low_snr_shipped``: 20,173 erased beats).
     - High
     - None kept. A common move was built and measured on a branch that
       was not merged: frequency sharing watched every healthy lane's
       corrected detector sum, and when at least four lanes fed and every
       sum was beyond ±16 on the same side, it doubled every tracking
       lane's proportional gain for the step two beats later. It kept the
       jitter (``top_jitter_low_snr`` 0.0185 UI), took the energy peaks to
       31.7 to 44.8 per error and the phase moves to 0.090 to 0.140 UI,
       passed ``top_master_fail_step_low_snr_shipped``, and cut the
       erasure of ``top_handoff_start_low_snr_shipped`` to 2,883 beats on
       one lane. But lanes that now rode the step let the symbol errors of
       its first excursion leave unflagged (1 and 2 of 160 symbols in
       single words at 26 dB, 42 wrong symbols in 563 beats on one lane at
       19.45 dB against about 9 from noise), and some lanes still tripped
       in every shipped handoff case. The first excursion lasts about ten
       beats, before any common path can act, because the loop first
       answers five beats after the step. A common value added to every
       lane's step rang before it helped enough. Flagged erasure is kept
       rather than unflagged errors, so the design is unchanged. A shorter
       loop delay, or a check that catches the excursion's errors, would
       be needed.
     - ``top_handoff_*_shipped``, ``top_master_fail_step_low_snr_shipped``
       (``make test-long``), listed known issues. Open
   * - T21
     - The timing branch at P = 160 came to 944,712 cells in the layout's
       synthesis (1,108,856 after layout, 47,906 registers), 3.5 times the
       FFE's 267,051 in the same step, though it equalizes only 128 of the
       160 symbols. Each value sums 84 rows of t · G of about 18 bits in a
       carry-save tree, every position runs the four passes for all three
       pulse models, and twelve register copies of every value are loaded
       in every beat.
     - Medium
     - None kept. The smallest branch found that keeps every result of the
       timing loop corrected the samples as the front end does beside it,
       formed the FFE's sum of 8-bit products from registers (each value
       then the FFE's own, bit for bit), decided every position with the
       chosen pulse model and fitted all three models on eight positions
       only. It came to 450,366 cells and 33,153 registers in the same
       step, still 1.7 times the FFE, because its values repeat about 80%
       of the FFE's arithmetic. Its slicer and timing-loop tests, ci and
       long, passed with the figures of the present branch or within
       0.0003 UI of them. Alone at P = 160 it missed the clock before
       repair by 123 ps in its values stage, and in ``make synth-repeat``
       of the shipped build by 382 ps (first run, at the copies of its
       corrected samples), against 48 ps for the present branch, so it
       was not kept. Four fitted positions or a chain of three symbols lost
       loop results, and costs formed after the decision missed the clock
       by 165 ps at ``pd``. Taking the timing branch's values from an FFE
       that sums in one stage, so that the branch keeps only its decision
       stage, was not tried.
     - Open: see T22

   * - T22
     - Second attempt at case T21: a timing branch no larger than the FFE in
       the layout's synthesis at P = 160, with every timing-loop result
       kept and +100 ps before repair alone with the 150 ps margin on
       ``pd``.
     - Medium
     - The values keep the structure of T21's branch (carry-save rows from
       the ADC word, one rounding after the offset term), with each tap
       times the gain rounded to a 13-bit coefficient and the products of
       each pair of taps written as seven rows that select C_2p, C_2p+1 or
       their sum, one AND-OR cell per row bit. The decision stage is the one
       of T21's first attempt: the chosen pulse model at every position and
       all three at eight. Each position keeps extra value copies for its
       errors against the target, and the error fields of ``pd`` have their
       own best-path flags. On d2ce09b the synthesis step of ``make
       pnr-unit PNR_UNIT=ajr_slicer`` gives 499,577 cells and 33,889
       registers at P = 160, against 267,051 and 30,812 for ``ajr_ffe`` in
       the same step on the same commit, so the branch is 1.87 times the
       FFE (3.5 times before). Alone with the 150 ps margin on ``pd`` it
       meets the clock before repair by 13 ps at ``pd`` and by 51 ps in the
       products stage, short of the +100 ps asked. By synthesis's rough
       count the 3:2 rows of the values take about a third of the gates
       and the level differences of the decision stage an eighth. At
       13-bit coefficients each of the 128 values sums 42 rows of 14 bits,
       which costs about as much as one of the FFE's 160 values, so the
       FFE's size cannot be reached while the branch keeps 128 values of
       twelve taps and a decision stage of its own. Coefficients of 11 bits kept
       every ci timing-loop test but gave 0.0200 and 0.0200 UI in
       ``timing_jitter_lms_long``, over its limit, and 12 bits gave
       0.0201 there, so the coefficient stays at 13 bits. Radix-4 recoding
       of the sample gave more cells than AND rows for one value in
       synthesis, because each row bit then needs a select and an
       inversion. Synthesis's own adder tree in place of the 3:2 rows saved
       5% but missed the clock by 618 ps from the ADC word.
     - ``slicer_*`` against the model of the rounded coefficients,
       ``timing_*`` ci and long (chapter "Lane front end, equalizer, timing
       branch and eye histogram", section
       "Timing branch"). Open: the branch is larger than the FFE and its
       slack alone is under +100 ps
   * - T23
     - ``make synth`` of the shipped build passes every unit and every
       signal row but fails on the layout estimate at the lane's border.
       On fffa291 it missed by 21 ps (``mse_status`` into ``lane_stat``),
       and on the design with the timing branch of case T22 by 54.8 ps
       (clock recovery's ``tracking``, 22 loads at the border), 34.0 ps
       (``mse_status``) and 9.8 ps (``hold_failed`` into ``good_now``).
       Synthesis gives a lane port that a register drives straight into
       logic on the far side about 127 ps after the edge, and the kit's
       only flip-flop with an asynchronous reset, of the smallest drive,
       and one inverter reach a loaded port up to 30 ps after that, so
       every such port sits near zero and the worst moves with each draw.
     - Low
     - None kept. On a branch that was not merged, every status and control
       signal of the lane's own logic met a register on the far side of
       the border (status and events one cycle later at the registers,
       hunt values copied in each lane). That cleared the status paths,
       but the estimate then missed by 34.6 ps at ``beat_marker`` into
       the deskew buffer, and the draw put the lane manager at -133 ps
       before repair and its signal row at -104 ps. A higher synthesis
       effort moved the border paths of a 2 + 1 build by less than 2 ps.
     - ``make synth``, ``make synth-repeat``. Open
   * - T24
     - ``make synth`` of the shipped build on 5284da4 failed before repair
       in clock recovery, by 16.4 ps at ``integrator[12]``. The path ran
       from ``pd_hold_valid`` (10 loads, then an OR2 of 32 loads that gated
       ``ki_term``) through a ripple chain of about 35 full adders, which
       synthesis built because the estimate allowed it, into the
       saturation compare. The layout estimate missed by 23 ps from the
       lane's ``mse_status`` into ``lane_stat``, by 3.4 ps from the lane
       manager's ``hunt_restart`` into the lane, and by 0.35 ps on ``pd``
       into ``phase``, a path that carries its 350 ps margin in the
       estimate.
     - Low
     - The integral term is registered as zero in every beat that the
       integrator does not add it, so the integrator's sum starts from two
       registers, and the integrator gets a margin of 150 ps, as ``drift``
       has. The MSE of the lane's status passes a register in the top in
       place of the lane's copy, loaded in the same beat. The lane manager
       hands out the next value of ``hunt_restart``, and each lane
       registers it where it enters, so the lane's register holds the
       lane manager's bit of the same cycle. ``make synth`` builds the
       shipped top for 96% of the period. With the first three changes and
       98%, the estimate missed by 15 ps from the marker unit's ``lane_id``
       into ``lane_stat`` (``MARKER_ID``), whose register also drives the
       lane's ``marker_id`` port into the crossbar. That is a register of
       the lane into logic past the border, as in case T23.
     - ``cdr_*``, ``lane_mgr*`` (which now checks that ``hunt_restart``
       follows ``hunt_restart_next`` by one cycle), ``lane_*``,
       ``timing_*``, ``top_*``. ``make synth`` passes with 17,027,729
       cells, the estimate at +26 ps and the worst slack before repair at
       +13 ps (clock recovery's ``drift``), with the integrator at +69 ps.
       Open: the border paths pass by the time that the shorter aim leaves
       in the lane (95 ps), not by their structure. Each register of the
       lane that drives a port into logic past the border still reaches it
       65 to 70 ps after the time that synthesis gives the port, and
       synthesis does not know the slack of paths across the border at
       this size. With ``SYNTH_SEED=1`` the same text meets the estimate
       by 40 ps but the lane manager's ``keep`` misses by 96 ps before
       repair, through nets of 20 to 38 loads that the timing before repair
       does not buffer.
