Marker lock, deskew and the crossbar
====================================

Every physical lane ends in a marker unit (``ajr_marker``), which finds the
lane's marker blocks, locks to them and rotates the lane so that each marker
fills exactly one beat. The aligned beats go into that lane's deskew buffer
(``ajr_deskew``), which delays each lane so that all markers of one transmit
beat are read in the same cycle. The crossbar (``ajr_xbar``) then picks one
physical lane per logical lane and forms TDATA, TUSER and TVALID. This note
explains how the three units work and the choices we made where the interface
specification leaves room.

Marker unit
-----------

The unit keeps the previous beat, so it always sees a window of two beats
(the older beat first). It has two paths that look at this window.

The search path checks a 32-symbol header at each of the P offsets of the
older beat in parallel (``ajr_marker_search``). A candidate needs outer-level
symbols only, the sync word, a good CRC and, while the lane manager has set an
expected ID (``hunt_id_valid``), that ID. In the next cycle the earliest
candidate wins and its ID and sequence count are taken from the saved header
bits. The hunting state takes its candidates from this path, and the locked
state uses it to watch every position other than its own (below).

The aligned path shifts the window by the locked offset (``ajr_marker_align``),
so symbol k of the aligned beat is the k-th symbol after the marker start. Once
a candidate is found, the expected marker is always at symbols 0 to 31 of one
aligned beat, and it is checked there with the same header decoder
(``ajr_marker_header``) once every MARKER_PERIOD beats. A marker at the
expected position is good when it has the sync, a good CRC, the lane's ID,
the expected sequence count and, if one is set, the expected hunt ID.

Lock states
~~~~~~~~~~~

========= ====================================================================
State     Behaviour
========= ====================================================================
HUNT      The first search candidate moves the lane to CONFIRM, with its
          offset, ID and sequence count plus one as the expected count.
CONFIRM   One period later the aligned path checks the expected position. A
          good marker locks the lane, anything else returns it to HUNT. Other
          search candidates are ignored in this state.
LOCKED    Each period the expected position is checked. A good marker clears
          the bad count. A marker with good sync and CRC but another ID drops
          lock at once. Any other marker is bad, and the fourth bad marker in
          a row drops lock. A header with sync and CRC anywhere else drops
          lock at once.
========= ====================================================================

The expected count advances by one at every checked position, good or bad.
``force_unlock`` and ``hunt_restart`` drop the lane to HUNT in the cycle they
are seen, and so does ``soft_reset``, which also clears the whole unit.

Markers away from the lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

A locked lane has no reason to see a marker header anywhere but at its locked
position, so one found elsewhere means that the partner restarted its markers
or that the lane's symbols moved. In LOCKED the search results of every offset
(sync on outer levels, and sync with a good CRC) are compared with the locked
position in the same cycle as the search, one cycle before the window reaches
the aligned stage:

* A stray sync word erases three aligned beats: the one before the window's
  beat, that beat and the one after. With the marker start in the older beat
  at offset q and the lock at offset o, the marker block overlaps the aligned
  beat before when q < o and the one after when q > o, so the three cover
  every case without decoding q.
* A stray header that also has a good CRC drops the lock in the next cycle
  (``lock_loss``). Its search hit reaches the state in the cycle after that,
  in HUNT, so the same marker starts the new hunt and the lane locks again one
  period later, at the new position.

For example, after a partner restart a third of a period later, each lane
erases the beats around the first new marker, drops its lock as that marker
passes, confirms at the second new marker and is locked again from then on.
A one-symbol slip is caught the same way as soon as the lane's next marker
arrives, if it arrives intact.

The expected marker's own block is left out of the watch while that marker
is there. Seen from a shifted offset, the block can pass the sync check
itself: a CRC of 0xF9 followed by the fill reads as the sync word 0xF9A at
offset 24. So when the sync word is found at the locked position, the offsets
above it in that window and those below it in the next window are not
watched. When the marker at the locked position is missing or damaged, the
whole window is watched, which is what catches a moved marker.

Outputs
~~~~~~~

``out_valid`` is high for beats that leave while the lane is locked, including
the marker beat that completes the lock, and low for the beats that a stray
marker erases. ``out_marker`` marks the beat at the expected position while
the lane stays locked, whether that marker was good or damaged, so a damaged
marker is still taken out of the payload by its position.
``out_marker_good`` is also set when the marker there was good, which tells
the deskew that its sequence count was received. ``out_seq`` is the count of
the latest expected marker, which for a good marker is the received count. An
aligned beat leaves three cycles after the older beat of its window enters,
so the latency is fixed whatever the offset.

``locked`` is high in LOCKED, and ``locked_next`` gives the same one cycle
ahead (the state the unit moves to). The lane's health monitor and phase
watch end their held alarms on ``locked_next``, so that the lane's good state
is already high in the cycle of the marker beat that completes the lock. The
deskew unit joins a lane only at a good marker written while the lane is
good, and that beat is the first chance.

The events are one-cycle pulses. ``good_marker`` fires for every good marker,
the search candidate that starts CONFIRM included. ``bad_marker``,
``crc_error`` (sync good, CRC bad) and ``id_mismatch`` fire only for checks in
LOCKED. ``lock_loss`` fires when LOCKED is left for any reason except
``soft_reset``, which is silent because the lane is being reset anyway.

Besides the ports in the unit interface list, the unit takes the lane's
``soft_reset``, as every lane unit does.

The watch puts the search's header checks, a select by the locked offset and
a reduction over the P offsets in front of the ``out_valid`` and tag
registers, in the same cycle as the search. Synthesized alone at the slow
corner with the default build (``make synth SYNTH_TOP=ajr_marker
SYNTH_KEEP=``), the unit meets 3.0117 ns with 44 ps to spare before repair
and 184 ps by the layout estimate, where every input carries the 1.0 ns
input delay. Its latest path runs from ``in_valid`` through the watch to
``out_marker_good``. The unit as it was before the watch gave 12 ps and
20 ps in the same kind of run. These figures move by 100 ps or more from one
build to the next as area recovery changes, so we read them only as both
meeting the clock. The watch adds about 7% to the unit's area.

Deskew buffer
-------------

All lanes write at one common write count, which runs modulo MARKER_PERIOD.
Each lane stores its beats in one ``ajr_ram_1rw`` of DESKEW_DEPTH / 2 words,
two beats to a word, with the tags (marker, marker good, good and sequence
count) beside each beat. The port writes in beats with an odd write count and
reads in the even ones. The RAM gives a word on ``rdata`` only in the cycle
right after its read (see the RAM wrapper below), so the lane keeps what it
still needs in two holding registers of one beat each:

* An even beat waits in the beat holding register, and the pair is written
  together with the odd beat that follows.
* A lane with delay D reads at the write count minus D. The read address is
  registered one beat ahead of the read, and the chosen beat goes through an
  output register, so a beat written at write count t is on ``rd_data`` at
  t + D + 2.
* In the odd cycle after a read, one beat of the word goes on to the output
  register and the other is kept. When D is even, the lower beat is wanted at
  once and the upper one in the next cycle, which the read holding register
  covers. When D is odd, the lower beat is wanted in the next cycle and the
  upper one a cycle later, so the lower beat goes into the beat holding
  register, which the write of that cycle has just emptied, and the upper one
  into the read holding register.

For example, with D = 17 the word of beats 100 and 101 is read at write count
116 and is on ``rdata`` at 117. Beat 99, kept from the word before, goes to
the output register at 117, beat 100 at 118 from the beat holding register and
beat 101 at 119 from the read holding register, so beat 100 is on ``rd_data``
at 100 + 17 + 2 = 119.

Three reset flags follow whether each of these registers holds a word that was
really read, and a beat's marker and good tags are passed on only when it
does, so a lane that has just joined never acts on RAM data from before its
first read. Assertions check that an aligned lane and every group marker read
use only such beats, and the deskew-order proof checks it for aligned lanes.
Every read slot of an idle lane is skipped, and an assertion checks that a
write and a read never meet on the port.

The group
~~~~~~~~~

The lane manager gives the deskew the group mask ``group_lanes``: the mapped
lanes plus the spare of an accepted, outstanding repair. The group forms when
``bond_en`` is set and a lane of the mask writes a good marker (``wr_valid``,
``wr_marker``, ``wr_marker_good`` and ``wr_good`` together) at write count a.
The read phase is then φR = a + W + DMIN modulo MARKER_PERIOD, and the
expected count starts at that marker's count. For example, with the default
build a founding marker at a = 100 gives φR = 188, and the group checks its
markers when the write count reads 190, two beats later because of the read
pipeline. ``marker_beat`` is high in that cycle, aligned with ``rd_data``.

A lane that is not joined and writes a good marker at t while the group is up
(or in the cycle it forms) takes D = φR - t modulo MARKER_PERIOD. If DMIN ≤ D
≤ DESKEW_DEPTH - 1 the lane becomes pending, otherwise it raises
``skew_event`` and holds ``skew_error`` until it joins, is reset or the group
goes down. A pending lane becomes aligned at the next group marker read if it
reads its own good marker there with the expected count. This keeps the beats
before that marker, which were never checked against the group, erased.

An aligned lane stays aligned at a group marker read when it reads a marker
tag there and either the marker was good and carries the expected count, or
it was damaged and the lane's marker at the read before was good. The marker
unit tags a damaged marker by its locked position, so this read still checks
that the lane's marker sits at the group's read phase, though not its symbols.
Allowing one damaged marker in a row keeps a lane through a marker hit by
noise, while the count is still checked at every second read at least.

A lane that reads anything else at a group marker read is dropped
(``align_drop``) and joins again at its next good marker. Joined lanes ignore
their own marker writes, so a lane's delay only changes when it joins.

A lane whose symbols moved by a whole number of symbols is caught in one of
three ways. If its next marker arrives intact, the marker unit sees it away
from the locked position, drops the lock and erases the lane (see "Markers
away from the lock"). If that marker is damaged as well, the lane stays
through the read of it and is dropped at the next one at the latest, either
by the marker unit seeing the moved marker or by a second damaged marker.
The lane's phase watch and closed-eye detector, where they fire, lower its
good state and restart its hunt before any of this.

The group goes down (``group_down``) when ``bond_en`` clears or when no lane
of the mask has been aligned for 2 x MARKER_PERIOD beats and none is
pending. The idle count stays at that limit while a lane of the mask is
pending. Such a lane is checked at the next group marker read, at most
DESKEW_DEPTH + 2 beats later, because it joined inside the window. If it
aligns there the group stays up, and if it is dropped the group goes down
in the next beat. A lane that keeps joining with a wrong count thus holds
the group for no more than that one read. All lanes leave alignment
silently and the group forms anew from the next good marker of a lane of
the mask. A repair therefore never needs another healthy lane. When every
mapped lane has failed, the spare of the accepted repair joins the group
that is still up if its delay fits, and otherwise forms a group of its own
once the old one has gone down.

``lane_reset`` clears that lane's alignment and skew error. It counts as an
alignment drop only when it coincides with a group marker read, as the
interface specification asks.

RAM wrapper
~~~~~~~~~~~

``ajr_ram_1rw`` is a single-port RAM. An array of more than 4,096 bits is
tiled from 128 x 64 macros in width and depth, and a smaller one is built from
flops. The word read in cycle n is on ``rdata`` in cycle n + 1 and in no other
cycle, where ``rdata`` is undefined. The macros' liberty files give no read
data for the cycle after a write, and their simulation models drive ``rdata``
unknown there. The flop build happens to keep the last read word, which no
user may count on. The wrapper has no read register of its own, so a user
that needs a word for longer keeps it, as the deskew lane does. The wrapper
tests (``dv/wrappers``) check every read against a reference array and, on
the macro builds, that a write to the row last read never leaves the last
read word on ``rdata``.

Build limits
~~~~~~~~~~~~

MARKER_PERIOD and DESKEW_DEPTH must be powers of two, DESKEW_DEPTH + 2 must be
below MARKER_PERIOD, and DESKEW_DEPTH must hold 2W + DMIN + 1 beats.
Elaboration stops with an error otherwise. The deskew unit test and the
path testbench use MARKER_PERIOD = 512 at P = 32 to keep them short, and the
path testbench the full 4,096 at P = 160. The marker unit test uses 64 at
P = 32, and 256 or 4,096 at P = 160.

Crossbar
--------

For each logical lane l the crossbar takes the read data of physical lane
``map_active[l]`` and clears TUSER[l] only when every one of these holds:
l is below ``lanes_active``, the map entry names an existing physical lane p,
p is aligned, the beat's good tag is set, p's current good state is high, p is
not failed and p's marker ID is l. Everything else leaves the lane's TDATA
field zero with TUSER[l] set. TVALID is high while the group is up except in
the group's marker beat. When TVALID is low, TDATA is zero and TUSER all ones.
The output is registered, and so is ``erased_beat[p]``, which is set in a valid
beat when a counted logical lane mapped to p is erased.

Assertions check that the map is one-to-one in every cycle and that an erased
lane's TDATA is zero.

Tests
-----

The marker tests (``dv/marker``) drive one marker unit with a PRBS31 symbol
stream carrying markers, and compare every cycle against a reference that
searches the stream symbol by symbol and applies the lock rules above. The
scenario runs through damaged markers (CRC, sync, sequence, an inner-level
symbol, a missing marker), four bad markers in a row, a lane ID change, a hunt
restart with an expected ID, a header with a bad CRC inside a payload beat, a
three-symbol slip, a full header inside a payload beat, a loss of signal, a
soft reset, a forced unlock, a sequence jump, and finally 40 periods of
payload without markers, in which nothing may lock. The reference checks the
position and good tags of every marker beat and the beats that stray headers
erase.

The deskew test (``dv/deskew``) writes beats that encode their lane and write
time, walks one lane's marker through delays at both ends of the window and
just outside it, gives one lane a damaged marker once and then twice in a
row, resets a lane, stops the mapped lanes until the group goes down, re-forms
it, clears ``bond_en``, and lets a lane that only the group mask names form
the next group alone. Every aligned read is checked against the beat written
D + 2 beats earlier. Its second case loses the group's last aligned lane
while a lane of the mask is pending for the read at or after the idle limit,
three times: a one-lane group whose lane loses its input and drops at a read
so that the limit falls on the spare's first read, a reset lane whose limit
falls 50 beats before that read, and a pending lane with a wrong count,
after whose failed read the group must go down in the next beat.

The path testbench (``dv/bond``) connects nine marker units, the deskew and
the crossbar. A partner model sends PRBS31 payload and markers on every
logical lane, and a channel model gives each physical lane its own delay in
symbols. The scoreboard finds the latency at the first marker beat and then
checks every unflagged word against the payload of its logical lane and
transmit beat, so a lost, repeated or shifted beat fails. Lanes that the
scenario leaves healthy must not be erased at all after they settle, and their
delay must not move.

============================== ================================================
Test                           Scenario
============================== ================================================
marker_p32                     All marker cases at P = 32, marker at offset 0
marker_p32_last_offset         The same with the marker at offset P - 1
marker_p160_full_period        P = 160, MARKER_PERIOD = 4,096, offset P - 1
marker_p160_offset0            P = 160, MARKER_PERIOD = 256, offset 0, so
                               that header and fill read from a shifted
                               offset fall in the marker's own window
deskew_window                  Deskew unit test above
deskew_spare_at_limit          Its second case, a pending lane of the mask
                               at the idle limit
bond_skew_64_late              Founding lane first, last lane exactly 64
                               beats later, marker at offset 0
bond_skew_64_late_last_offset  The same with the marker at offset P - 1
bond_skew_64_early             Last lane exactly 64 beats earlier than the
                               founder, lit after the group forms, offset 0
bond_skew_64_early_last_offset The same at offset P - 1
bond_lane_loss                 One lane loses its signal (noise on the wire)
                               and comes back, another is failed for 100 beats
bond_one_lane_left             All lanes but one lose their signal for good
bond_map_changes               Lane count 8 to 4 to 7, an unmapped lane, two
                               lanes swapped in the map, then identity again
bond_spare_switch              The spare carries a duplicate of lane 5, the
                               map moves lane 5 onto it, the old lane goes
                               dark, and lane 5 must see no erased beat
bond_regroup                   All lanes dark for three periods, group goes
                               down, partner restarts at another phase and
                               sequence, group re-forms
bond_partner_restart           The partner restarts a third of a period later
                               while every lane is locked: no marker beat
                               leaves as payload, every lane drops its lock
                               at the first new marker, the group goes down
                               and re-forms
bond_false_lock                40 periods of PRBS payload without markers
bond_resets                    Soft reset of one lane, then ``rst_n`` in
                               mid-traffic with the output checked in reset
bond_p160_full_period          Skew case at P = 160, full period
bond_p160_spare_switch (long)  Spare switch at P = 160, full period
============================== ================================================

Every test starts from a random initial state and runs in the simulator used
by ``make test`` as well as in Verilator.

Known limits
------------

* The path testbench stands in for the lane wrapper with a simple good state
  (locked, signal present, not in reset, not failed). The real lane's health
  monitor and its latency to a low good state are tested elsewhere.
* The lane manager is not in the path testbench. The map and lane count are
  driven directly, and only one-to-one maps are driven.
* The marker tests apply drops and restarts away from marker beats. A drop in
  the cycles where a search hit is in flight discards that hit, which the
  reference does not model.
* A marker that arrives damaged away from the locked position (its sync word
  or an outer level hit) is not seen by the watch, and the beats around it
  leave as payload unless the lane's good state is already low.
