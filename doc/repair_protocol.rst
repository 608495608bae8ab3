Lane repair protocol
====================

Four parties decide which physical lane carries which logical lane: the
lane manager in the block, the link manager outside it, the partner's
transmitter, and software. The lane manager owns the active map. The link
manager answers its remap requests and tells the partner what to send on
which physical lane. Software commits whole maps and stages planned
switches. The protocol between them must keep every logical lane's words in
order and must never let a logical lane leave unflagged while its physical
lane carries another lane's words, whatever order their messages arrive in.

The hazard behind every rule below is the same one. A marker unit learns
what its lane carries only from its markers, so after the partner changes
what it sends on a physical lane, that lane keeps its old lock ID until the
next marker (4,096 beats) when another lane arrives, and until the fourth
bad marker when nothing arrives. If the lane is mapped to the logical lane
of its old ID during that window, the crossbar's ID check passes and the
wrong words leave as good data. So the partner may change only lanes that
the receiver cannot map with a stale lock, and the rules make sure of
that.

We checked the protocol with explicit-state models in Murphi. The rules
are written so that a designer can implement them and a verifier can test
each one. The unit's cycle-level behaviour (registers, ports and
interrupts) is in the chapter "Lane management, health and frequency
sharing".

Terms
-----

The 2 + 1 build (logical lanes 0 and 1, physical lanes 0 to 2) is used in
the examples, because it is the smallest one in which requests collide.

================ =============================================================
Term             Meaning
================ =============================================================
(l, p, s)        A repair of logical lane l, mapped on failed physical lane p,
                 onto spare physical lane s
Healthy          Signal detect and CDR lock, not failed, not in soft reset
Good             Healthy, marker-locked and aligned
Eligible spare   Healthy, unmapped, not reserved and not held
Reserved         The spare of the outstanding repair
Held             A lane left over from a repair that timed out, until software
                 releases it
Stale lock       A lane whose lock ID no longer matches what the partner sends
                 on it, because no marker has been seen since the change
================ =============================================================

Rules
-----

The rules are numbered so that tests and the models can refer to them.

Map ownership
~~~~~~~~~~~~~

1. The active map changes only by a software commit, which replaces it
   whole, and by a repair completion, which moves exactly one entry.
2. The active map is one-to-one in every cycle. A reserved or held lane is
   never newly mapped by either writer.

Starting a repair
~~~~~~~~~~~~~~~~~

3. A repair is needed for logical lane l when l is below the active lane
   count, repair is enabled, and map[l] = p is failed. A soft reset of a
   failed p does not end the need, although it takes p's health monitor back
   to acquisition: p counts as failed until it is marker-locked with ID l
   again after the reset (rule 20).
4. The lane manager raises request (l, p, s) when a repair is needed, no
   repair is outstanding, no earlier request is still waiting on the request
   port, no lane is held, l is not in its hold-off (rule 12), and s is an
   eligible spare. It reserves s in the same cycle. One repair is
   outstanding at a time, so a second failure waits.
5. If no spare is eligible, the repair stays pending. It starts as soon as
   a spare becomes eligible, for example when an unmapped failed lane
   recovers.
6. From the cycle in which the request is decided up to and including the
   cycle in which the repair ends, p is kept failed. Without this, p could
   recover while the partner is already stopping l on p, and a stale lock
   on p would let l leave unflagged (cases C2 and C8 below).
7. A pending repair, one with no request raised, is cancelled when p
   recovers first, meaning it relocks with its own ID l, aligns and is
   healthy. Its failed state is cleared. A lane that recovers with another
   ID is no longer failed either, but it stays erased by the crossbar's ID
   check until software commits a new map.

Request and response
~~~~~~~~~~~~~~~~~~~~

8. The request stays on the valid/ready port until the link manager takes
   it, even after the repair has timed out.
9. Every request carries a one-bit tag that toggles with each request, and
   the response echoes (l, p, s) and the tag. The lane manager takes a
   response only while it waits for one on a taken request, and only if all
   four fields match. Any other response is dropped and counted. Without the
   tag, a repeated refusal of a request is taken as the answer to its
   identical retry (case C5).
10. On accept, s's marker hunt restarts with expected ID l. Its CDR is left
    alone.
11. The repair completes when s has dropped its old lock since the accept,
    is good with ID l, and no other mapped good lane shows ID l. Then map[l]
    moves to s, the reservation ends, and p becomes unmapped and still
    failed. The hunt of p restarts without an expected ID, because the
    partner may stop sending l on p at any time after the accept (case C7).
12. On refusal, the reservation ends and l stays erased on p. The repair is
    still needed, but a new request for l follows by rule 4 only after
    ``REPAIR_HOLDOFF`` beats, possibly with the same (l, p, s). Another
    logical lane may be served during the hold-off.
13. On timeout, the repair ends and both p and s are held. The link manager
    may still accept the old request, and the partner may then stop l on p
    and start it on s, so neither lane may be trusted until software
    releases them (case C2). No request is raised while any lane is held
    (case C6).
14. Software releases the held lanes once the link manager has confirmed
    that no request or response naming them is left. The release restarts
    both lanes' hunts without an expected ID.

Commits
~~~~~~~

15. A commit is rejected whole, with the active map unchanged, when the new
    map names a physical lane that does not exist, is not one-to-one, maps
    a reserved or held lane to an entry that did not already hold it,
    changes the entry of the logical lane under repair (case C3), or maps
    two physical lanes that are both marker-locked with the same ID. The
    planned switch passes the last check, because it unmaps the old lane in
    the same commit.

Marker lock
~~~~~~~~~~~

16. A locked lane that sees a good-CRC marker with another lane ID drops
    lock at once and hunts again, with the expected ID the lane manager has
    set, if any.
17. The hardware never maps a lane whose ID duplicates that of another
    mapped good lane. A repair waits in rule 11 instead (case C4).

Ending a repair early, the group and soft resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

18. Clearing repair enable ends an outstanding repair as a timeout does
    (rule 13): both p and s are held, and a request still on the port stays
    there until it is taken. A refusal of that request that arrives later,
    with its tag, l, p and s, releases both lanes, because under E3 the link
    manager then holds nothing that names them and the partner has moved
    nothing. Every other response is dropped and counted, and the lanes stay
    held until software releases them. Freeing the lanes at the clear, or at
    a late accept, would let the partner move onto a lane that nothing
    protects (case C10).
19. The bonding group forms from, and is kept up by, the mapped lanes and
    the spare of an accepted, outstanding repair. The spare counts from the
    cycle after the accept until the repair ends, and by completion it has
    become a mapped lane. A repair therefore never needs another healthy
    lane to align, also when every mapped lane has failed or was dead from
    reset (case C9).
20. A soft reset of a failed mapped lane keeps its repair need and its
    hold until the lane is marker-locked with its own ID again, so a reset
    cannot turn a lane that needs a repair into an unrepaired, erased lane.
    The lane shows failed on ``lm_status`` for as long as it is held.

Obligations of the other parties
--------------------------------

The lane manager cannot see the partner, so the protocol is safe only if
the link manager, the partner and software keep these rules. The models
build them into their environment. Case C1 shows that E2 is needed, and
the others were not tried without.

== ==========================================================================
E1 The partner changes what it sends on a physical lane only to carry out
   an accepted repair (l onto s, and possibly nothing more on p), or on a
   lane that is unmapped, not reserved and not held (a planned switch, or
   idling a lane).
E2 Software does not map a lane that the partner changed under E1 until
   the lane shows a marker lock taken after the change, or has had a soft
   reset after the change, so that its lock ID is not stale (case C1).
E3 The link manager answers each request once, accept or refuse. It may
   answer late, also after the lane manager has timed out or repair enable
   was cleared, and it may send an answer twice, but both copies go out
   before it takes the next request.
E4 Software releases held lanes only under rule 14.
== ==========================================================================

Events in the same cycle
------------------------

The lane management chapter gives the cycle timing. The outcomes below
are the ones the protocol depends on.

========================================== ====================================
Events in one cycle                        Outcome
========================================== ====================================
Commit check and repair request decision   The request is decided first, so
                                           the commit is checked with s
                                           reserved
Commit check and repair completion         The completion moves its entry
                                           first, then the commit is checked
                                           against the updated map. The old
                                           lane is still kept failed in that
                                           cycle (rule 6)
Response and timeout                       The response wins
Completion and timeout                     The completion wins
Response and a new lane failure            The response is handled, and the
                                           new failure waits for the repair
                                           to end (rule 4)
Response and repair enable cleared         The response is handled first, as
                                           at a timeout (rule 18)
Completion and repair enable cleared       The completion wins
========================================== ====================================

The models
----------

There are two models, both of the 2 + 1 build. The message model takes
each party's step as atomic and lets them interleave in every order. The
cycle model takes one clock cycle per step and follows the lane manager's
pipeline.

Message model
~~~~~~~~~~~~~

``model/repair_messages.m`` models the messages. Each
rule of the model is one atomic step of one party:

* the lane manager raises a request, takes or drops a response, completes
  a repair, cancels a pending one or times out (at any point of an
  outstanding repair),
* software clears repair enable at any point of an outstanding repair,
  which ends it with both lanes held until the link manager refuses it or
  software releases them (rule 18),
* the link manager takes a request and answers any request it holds, late
  or at once, accepting (with the partner keeping or idling l on p) or
  refusing, and may send an answer twice, under E3,
* the partner duplicates a lane or idles one under E1,
* software commits any map whose entries are a physical lane, no lane or
  a lane that does not exist (25 maps), and releases held lanes under E4,
* every physical lane can fail, recover while unmapped, lock to the markers
  it receives (with the expected ID, if set), drop lock on a marker with
  another ID, and drop lock for any other reason,
* the group forms when a healthy, locked lane of the group (rule 19) is
  there, and goes down when no lane of the group is good. A lane is good
  only while the group is up.

The link manager holds up to two requests and the response port up to two
answers, which is enough for a late answer and a new request to be in
flight together.

Each message also carries a bit that only the model sees, set when it
belongs to the outstanding request. It lets the model check that a response
is never applied to a request it does not answer.

Checked properties of the message model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================================== =====================================
Property                                   How it is checked
========================================== =====================================
The active map is one-to-one               Invariant in every state
The reserved spare is unmapped             Invariant in every state
No logical lane is unflagged while its     Invariant in every state, with the
physical lane carries another lane         crossbar's erasure conditions
A response is applied only to the request  Assertion when a response is taken
it answers
The response to the outstanding request    Assertion when a response is dropped
is never dropped
A repair never maps a duplicate ID         Assertion at completion
Every repair can end                       Liveness: from every reachable state
                                           a state with no repair outstanding
                                           can be reached
Every failed mapped lane can be repaired   Liveness: from every reachable state
                                           a state with no logical lane on a
                                           failed lane can be reached
========================================== =====================================

The liveness properties are of the form "can always reach", with no
fairness. They show that no state traps the protocol, but not that a repair
ends within a bound. The bound comes from the hardware timeout, which the
model takes as free to fire at any time in an outstanding repair. Deadlock
detection is off, because a state in which only the environment can move is
normal.

Order is not a separate property in the model. A logical lane's read
source changes only by a completion or a commit, between two lanes aligned
to the same group read phase, and a lane whose content changed cannot be
mapped with its old lock and alignment (rules 10, 11, 14 and E2). The order
of words within a lane is left to the deskew proof.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The two good markers of a lock are one step, and a locked lane is aligned
  whenever the group is up. A skew error or lost alignment is a drop of
  lock, and the group's take-down after two marker periods is a step that
  may come at any time once no lane of the group is good.
* CDR loss, signal loss and a lane soft reset are folded into failure (for
  eligibility) and into a drop of lock (for the data path).
* The deskew buffers and their delay. A word is taken as read in the step
  it is written. The read-time erasure of beats written before a lane event
  is the deskew unit's job.
* The active lane count, and the interrupt and counter side effects.
* The hold-off after a refusal. It only delays a request that the model
  may already raise at any later point, so it removes behaviours and adds
  none.
* The soft reset of rule 20. Under E1 a failed lane that is reset can only
  relock with its own ID or stay unlocked, which the model already has. A
  relock with another ID needs a partner that breaks E1, and that case is in
  the lane manager's testbench.
* Repair enable as a register. After a clear the model may raise a request
  again as soon as the held lanes are released, which covers software
  setting the bit again at any time.
* Cycle timing: registered status, the commit's two-cycle check, and the
  timeout counter. The cycle model covers these.

Scopes
~~~~~~

``make model`` runs the message model in five scopes, selected by
constants at the top of the file:

========== =====================================================================
Scope      Environment
========== =====================================================================
links      No software commits and no partner moves outside repairs, with a
           link manager that times out, answers late and repeats itself
spares     As links, with only logical lane 0 mapped at the start, so that two
           spares are free
software   Software commits, planned switches and idle lanes, with a link
           manager that answers each request once and never times out. The
           group never goes down in this scope, which keeps it within five
           minutes
dead       Both mapped lanes dead from reset (failed, unable to lock, no group
           formed), no software and no timeout, so only the repair itself can
           bring a logical lane back
cancel     As dead but with every lane up at the start, and software clears
           repair enable at any point of a repair
========== =====================================================================

No scope has software commits together with timeouts, repeated answers or
a cleared repair enable. Cases that need both (a commit during a timed-out
repair, for example) are left to the lane manager's testbench, whose random
run commits, toggles repair enable and lets the link manager time out
together.

Cycle model
~~~~~~~~~~~

``model/repair_cycles.m`` steps the repair engine and the commit checker
one clock cycle at a time, as the lane management chapter describes them:

* The lane manager acts on a registered copy of every lane's status, one
  cycle late. The failed bit that starts a repair is read as presented.
* A commit request captures the shadow map, and the captured map is checked
  in the next cycle, after the repair engine has taken its step, against
  the reservation, the held lanes and the map that step leaves.
* The request port holds its request until it is taken. A response is
  taken only in the wait state, and it wins over the timeout in the same
  cycle, as a completion does. Clearing repair enable has the same effect
  and the same priorities as the timeout in the hardware, so the timeout
  input, which may come in any cycle, stands for both.
* ``hunt_restart``, ``hunt_id_valid`` and ``hunt_id`` are registered, and
  the marker unit drops lock in the cycle after it sees ``hunt_restart``.
  Completion needs the spare's registered lock to have been seen low after
  the accept (the ``fresh`` flag).
* ``hold_failed`` is formed in the same cycle from the repair's next state,
  and the health monitor does not clear a held lane's failure. A mapped
  lane needs marker lock, as presented, to recover.
* Every physical lane can fail, recover, lock to what the partner sends (the
  expected ID, if set) and drop lock, and a lane that sees another lane's
  ID drops lock at once.

In one cycle the environment gives one input: a lane event, a link manager
action (take the request, accept with the partner keeping or idling l on p,
or refuse), a commit request of a map with both logical lanes mapped, or
the timeout counter at its limit. A response and a new failure on any lane
can also come in the same cycle. The release of held lanes is a step of its
own, taken when nothing names the held lanes.

It checks the same three invariants as the message model and the response
pairing assertion. It also asserts that the link manager never holds two
requests, which rule 4 should guarantee.

What the cycle model leaves out, to stay within five minutes:

* Repeated responses and the request tag (the message model has them).
* Partner moves outside repairs, and commits that leave a logical lane
  unmapped or name a missing lane. One commit is made per run.
* The timeout counter. The limit is an input that can come in any cycle of
  an outstanding repair, so the model does not check the timeout's length.
* The hold-off after a refusal, which only delays a request that the model
  may raise in any later cycle, and the soft reset of rule 20.
* The active lane count, the deskew buffers, the group and the lock
  confirmation: a lock and its alignment are one event. The message model
  checks the group rule.

Results
~~~~~~~

These are the figures of one ``make model`` run on a shared machine, with
two threads per model, while the machine's load average stood near 50 on
eight cores. Each run is exhaustive within its scope.

========== ============ ============== =======
Model      States       Rules fired    Time
========== ============ ============== =======
links      300,768      2,082,000      47 s
spares     121,632      857,184        24 s
software   353,584      8,715,720      71 s
dead       27,644       169,336        3 s
cancel     80,736       521,112        5 s
cycles     571,884      9,718,908      216 s
========== ============ ============== =======

``make model`` fails when a model reports an error, runs past five
minutes, or cannot be built, and when a fault copy below passes. The whole
run, with the eleven fault copies, took 11 minutes of wall time and under 5
minutes of processor time at that load. An earlier run of the same cycle
model on a quiet machine took 56 s, and the times vary by a factor of four
or more with the load. The links and spares scopes doubled in size when the
group was added to the model. With commits, planned switches, timeouts and
repeated answers all switched on, the message model had not finished after
five minutes and more than six million states, which is why it runs in
scopes. The software scope with the group allowed to go down explored about
700,000 states and had not finished its liveness check within five minutes
at that load, which is why that scope keeps the group up.

Counterexamples
---------------

Each case below was found by an earlier version of a model or of the
design, which lacked the rule named. C1 to C7 come from the message model
and C8 from the cycle model. C9 was seen first in a top-level test (case V7
of the verification chapter) and C10 came up while rule 18 was written. The
message model reproduces both with their fault copies. Each is a case for the lane manager's testbench in the
2 + 1 build, unless it names another start. The scoreboard must find no
unflagged word of another lane in every case, and the expected result
states the rest.

``make model`` keeps every case alive: it removes the rule from a copy of
the model and expects the property named to fail. These copies are
deliberate test faults. They are never part of the design.

C1. Software maps a lane right after the partner idled it
   *Stimulus:* Commit map[1] = none. The partner stops sending on physical
   lane 1. Before lane 1's next marker, commit map[1] = 1 again.
   *Expected:* Software waits for a lock taken after the change, or resets
   the lane first (E2), and logical lane 1 stays erased until then.
   *Seen:* Lane 1 kept its lock with ID 1, and logical lane 1 left
   unflagged with no data behind it.
   *Resolution:* E2. No hardware check can see the change before the lane's
   lock drops. The test checks that a commit made after a soft reset of
   lane 1 is clean. Fault copy: ``fault_software_maps_moved_lane``.

C2. Late accept after a timeout
   *Stimulus:* Physical lane 0 fails and request (0, 0, 2) goes out. The
   repair times out before the link manager takes the request. The link
   manager then takes and accepts it, and the partner stops sending logical
   lane 0 on physical lane 0. Lane 0 still holds its earlier lock with ID 0
   and recovers.
   *Expected:* Lanes 0 and 2 are held (rule 13), lane 0 stays failed and
   logical lane 0 stays erased until release.
   *Seen:* Lane 0's failure was cleared and logical lane 0 left unflagged.
   Fault copy: ``fault_timeout_frees_failed_lane``.

C3. Commit during a repair gives its failed lane to another logical lane
   *Stimulus:* Commit map = (1, 0), so logical 0 is on physical 1 and
   logical 1 on physical 0. Physical 0 fails and (1, 0, 2) is taken by the
   link manager. Commit map = (0, 1) while the repair waits. Physical 0
   relocks with ID 0. The link manager accepts and the partner stops
   sending on physical 0.
   *Expected:* The second commit is rejected because it changes the entry
   of logical lane 1, which is under repair (rule 15).
   *Seen:* The commit passed, physical 0 recovered with a stale ID 0, and
   logical lane 0 left unflagged.
   Fault copy: ``fault_commit_moves_repaired_lane``.

C4. Repair onto a lane whose ID is already mapped
   *Stimulus:* Physical 2 fails. Commit map = (1, 2), so
   logical 0 sits on physical 1, which is locked with ID 1 (and erased).
   (1, 2, 0) is accepted, and physical 0 locks with ID 1.
   *Expected:* The completion waits while physical 1, mapped and good,
   shows ID 1 (rule 17), until software fixes the map or the repair times
   out.
   *Seen:* map[1] moved to physical 0, so two mapped good lanes showed ID 1.
   Fault copy: ``fault_completion_ignores_duplicate``.

C5. Repeated refusal taken by the retry
   *Stimulus:* Start with logical 1 unmapped. Physical 0 fails, and
   (0, 0, 1) is refused with the refusal sent twice. The first copy ends
   the repair, and the retry (0, 0, 1) is raised and taken before the
   second copy arrives.
   *Expected:* The second copy carries the first request's tag, so it is
   dropped and counted, and the retry still waits for its own answer
   (rule 9).
   *Seen:* The copy matched (l, p, s) and ended the retry as refused. The
   link manager can still accept the retry, and the partner then moves
   logical 0 onto a lane that is no longer reserved.
   Fault copy: ``fault_response_without_tag``.

C6. The one-bit tag wraps after a timeout
   *Stimulus:* Only logical 0 is mapped, physical 1 and 2 are spares.
   Physical 0 fails, (0, 0, 1) with tag 0 is refused, with the refusal sent
   twice. (0, 0, 2) with tag 1 times out before it is taken. Without the
   rule, (0, 0, 1) with tag 0 is raised next and the second copy of the
   first refusal arrives.
   *Expected:* No request is raised while lanes 0 and 2 are held (rule 13),
   so the copy arrives with nothing outstanding and is dropped.
   *Seen:* The copy matched the new request in all four fields.
   Fault copy: ``fault_request_while_lanes_held``.

C7. The old lane keeps its lock after a completion
   *Stimulus:* Physical 0 fails and relocks with ID 0. (0, 0, 2) is
   accepted and the partner stops sending on physical 0. Physical 2 locks
   with ID 0 and the repair completes. Software commits map[0] = 0 again.
   *Expected:* Physical 0's hunt restarted at the completion (rule 11), so
   logical 0 stays erased on it.
   *Seen:* Physical 0 kept its stale lock with ID 0, recovered, and logical
   0 left unflagged. Fault copy: ``fault_old_lane_keeps_lock``.

C8. A stale commit checked in the completion cycle (cycle model)
   *Stimulus:* Physical 0 fails while still locked with ID 0. (0, 0, 2) is
   taken and accepted, and the partner stops sending on physical 0.
   Physical 2 locks with ID 0. Software requests a commit of the old map
   (0, 1), so the check falls in the completion cycle. In that same cycle
   the health monitor would clear physical 0's failure.
   *Expected:* The completion moves map[0] to 2 and the commit then puts it
   back on physical 0, which is allowed. Physical 0 is still kept failed in
   that cycle (rule 6), its hunt restart lands in the next, and logical 0
   stays erased.
   *Seen:* The hold ended with the repair, physical 0 recovered in the
   completion cycle with its stale lock, and logical 0 left unflagged for
   the cycles until the hunt restart landed.
   Fault copy: ``fault_old_lane_freed_at_completion``.

C9. Every mapped lane failed
   *Stimulus:* Physical 0 fails and (0, 0, 2) goes out. Physical 1 fails
   while the link manager takes 3,000 beats to accept. With no mapped lane
   aligned the group goes down. Physical 2 locks with ID 0. The dead scope
   starts the same way, with both mapped lanes failed from reset.
   *Expected:* The spare of the accepted repair forms the group anew, aligns
   and completes the repair (rule 19). Logical 1 is repaired next, once
   physical 0 has recovered as a spare.
   *Seen:* Only a mapped lane could form the group, so the spare locked but
   never aligned, and the repair timed out with both lanes held.
   Fault copy: ``fault_group_from_mapped_only``, caught by the liveness
   property that every failed mapped lane can be repaired.

C10. Repair enable cleared while the link manager holds the request
   *Stimulus:* Physical 0 fails and (0, 0, 2) is taken by the link manager.
   Software clears repair enable. The link manager then accepts, and the
   partner stops sending logical 0 on physical 0, which still holds its
   lock with ID 0.
   *Expected:* Physical 0 and 2 are held (rule 18), physical 0 stays
   failed, the accept is dropped, and logical 0 stays erased until release.
   A refusal in its place would have released both lanes.
   *Seen (fault copy):* With the lanes freed at the clear, or by the late
   accept as if it were a refusal, physical 0 recovered with its stale lock
   and logical 0 left unflagged.
   Fault copies: ``fault_cancel_frees_lanes``,
   ``fault_cancel_release_on_accept``.

Decisions
---------

These points were open in the architecture, and the models needed an
answer:

* A refusal does not end the need for a repair, so the lane manager asks
  again after the hold-off (rule 12). A link manager that keeps refusing is
  answered by software clearing repair enable.
* Clearing repair enable ends a repair at once and holds both lanes, as a
  timeout does (rule 18), rather than waiting for the link manager's answer.
  The hardware cannot withdraw a request that the link manager may already
  hold. A later refusal of that request releases the lanes, so a link
  manager that keeps refusing needs no release from software.
* A timeout holds both lanes rather than releasing the spare, and hands the
  decision to software, which can ask the link manager what happened. The
  hardware has no other way to learn whether a late accept is coming.
* Completion checks for a duplicate ID on every mapped good lane, not only
  on the spare.
* The lane manager never retires a planned switch's duplicate itself. Only
  a software commit can map it.
