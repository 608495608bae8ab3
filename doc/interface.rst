Aljanah-RX interface specification
==================================

Aljanah-RX takes the ADC samples of nine physical lanes (eight logical lanes
plus one spare), recovers each lane's PAM4 symbols and delivers the logical
lanes side by side as one bonded AXI4-Stream. Everything runs on one clock,
``clk``, and one cycle is one beat: ``P`` symbols per lane. Nothing in the
block can stall. This chapter specifies everything that is seen at the ports
and registers. Figures are for the shipped build (8 + 1 lanes, P = 160, 12
taps) unless a formula is given.

Build parameters
----------------

The top level ``ajr_top`` takes one configuration struct, ``CFG`` of type
``ajr_pkg::ajr_cfg_t``.

================ ======= ==================================================
Field            Default Meaning
================ ======= ==================================================
NUM_LANES        8       Logical lanes, 1 to 8. There are NUM_LANES + 1
                         physical lanes, numbered 0 to NUM_LANES.
P                160     Symbols per lane per beat: 32, 64 or 160.
NUM_TAPS         12      FFE taps, 8 to 16.
NUM_PRE          3       Pre-cursor taps. Tap NUM_PRE is the main tap.
K                32      Phase-detector positions per beat.
MLSE_BLOCK       16      Decided symbols per trellis block.
MLSE_OVERLAP     8       Trellis overlap on each side of a block.
ACS_PER_STAGE    1       Add-compare-select steps per pipeline stage.
MARKER_PERIOD    4096    Beats from one marker to the next.
SKEW_BEATS       64      Largest skew between any two lanes, in beats.
SKEW_MARGIN      8       Extra deskew window, in beats.
DMIN             16      Smallest deskew delay, in beats.
DESKEW_DEPTH     256     Deskew buffer depth per lane, in beats.
================ ======= ==================================================

The window half-width is W = SKEW_BEATS + SKEW_MARGIN = 72 beats. Small
builds are made with ``ajr_pkg::ajr_cfg_small(num_lanes, p, num_taps)``,
which sets NUM_PRE to 3 from 12 taps and to 2 below, and K to 32 at P of 128
or more (a multiple of 32), 16 at P of 64 or more and P/4 below, and keeps
every other field.

Ports
-----

Every port is synchronous to the rising edge of ``clk`` except ``rst_n``.
Inputs are sampled at the rising edge, with an input delay of at most 1.0 ns
and at least 0.1 ns after the edge. Outputs are driven from flops, with an
output delay (the receiver's setup) of 1.0 ns and a hold of 0.1 ns. The
nominal clock period is 3.0117 ns (332.03 MHz), and a single period may be
shorter by the amount that "Clocking and the PHY contract" allows.
``NUM_PHYS`` is NUM_LANES + 1.

============== ====== =================================== ====================================
Port           Dir    Width                               Description
============== ====== =================================== ====================================
clk            in     1                                   Recovered word clock
rst_n          in     1                                   Asynchronous reset, active low
adc_valid      in     NUM_PHYS                            Signal detect per physical lane
adc_data       in     NUM_PHYS x P x 7                    ADC samples, two's complement
pi_code        out    NUM_PHYS x 6                        Phase-interpolator code per lane
ref_pi_code    out    6                                   Common phase code for the word clock
m_axis_tvalid  out    1                                   Output beat valid
m_axis_tdata   out    NUM_LANES x P x 2                   Gray-decoded symbols
m_axis_tuser   out    NUM_LANES                           Erasure mask, one bit per logical lane
psel           in     1                                   APB select
penable        in     1                                   APB enable
pwrite         in     1                                   APB write
paddr          in     16                                  APB byte address
pwdata         in     32                                  APB write data
pstrb          in     4                                   APB write strobes
pprot          in     3                                   APB protection (ignored)
pready         out    1                                   APB ready
prdata         out    32                                  APB read data
pslverr        out    1                                   APB error
irq            out    1                                   Interrupt, active high, level
lm_status      out    NUM_PHYS x ajr_lane_status_t        Lane status, every cycle
lm_req_valid   out    1                                   Remap request valid
lm_req_ready   in     1                                   Remap request ready
lm_req         out    ajr_remap_req_t                     Remap request (l, p, s)
lm_rsp_valid   in     1                                   Remap response valid
lm_rsp_ready   out    1                                   Remap response ready
lm_rsp         in     ajr_remap_rsp_t                     Remap response (accept, l, p, s)
============== ====== =================================== ====================================

Multi-dimensional ports are packed with the highest index in the most
significant bits. Sample ``k`` of lane ``p`` is ``adc_data[p][k]`` and sits at
bits ``(p * P + k) * 7`` upwards. Sample and symbol 0 are the earliest in
time. Symbol ``k`` of logical lane ``l`` is ``m_axis_tdata`` bits
``(l * P + k) * 2 + 1`` down to ``(l * P + k) * 2``.

The link-manager structs are type parameters of ``ajr_top``. Their default
layouts, from the most significant field down, are:

=================== ==========================================================
Struct              Fields
=================== ==========================================================
ajr_lane_status_t   signal_detect, cdr_lock, marker_lock, marker_id[3:0],
                    aligned, failed, master
ajr_remap_req_t     tag, logical[2:0], failed_phys[3:0], spare_phys[3:0]
ajr_remap_rsp_t     tag, accept, logical[2:0], failed_phys[3:0],
                    spare_phys[3:0]
=================== ==========================================================

Link-manager port
~~~~~~~~~~~~~~~~~

The lane manager registers every lane's status in every cycle and drives
``lm_status`` from that register, so each field shows its source one cycle
late (the ``failed`` field also stays high while a failed lane is held, see
"Repair"). The ``signal_detect`` field is taken from the lane's own register
of ``adc_valid``, the one that ``LANE_STATUS`` bit 0 shows. If ``adc_valid``
of lane p falls in cycle c, ``LANE_STATUS`` bit 0 is low from cycle c + 1
and ``lm_status[p].signal_detect`` from cycle c + 2, and a rise shows in the
same cycles. The lane's marker lock, which the loss of signal detect takes
down, is low on ``lm_status`` from cycle c + 3.

Symbols and PAM4 levels
-----------------------

A symbol is two bits, Gray coded onto the four PAM4 levels.

========== ======= ===========
Level      Index   Bits
========== ======= ===========
-3         0       00
-1         1       01
+1         2       11
+3         3       10
========== ======= ===========

The output carries the bits of the transmitted symbol. The receiver works on
the 1+αD target, so the ideal equalized sample is L[a] + α·L[b], where a is
the current symbol's level index and b the previous symbol's.

Clocking and the PHY contract
-----------------------------

``clk`` is the link's recovered word clock. The PHY derives it from its
reference through the common phase code ``ref_pi_code``, with the same phase
rotation that it applies to each lane through ``pi_code``. Once the common
frequency has settled, ``clk`` is frequency-locked to the partner and every
lane delivers exactly one transmitted symbol per sample. There is no rate
matching in the block.

Codes are six bits, 64 codes per unit interval (UI). The PHY unwraps each
code: the step taken from beat to beat is the code difference read in the
range -32 to +31, and the running sum of these steps is the lane's phase
Φp(b), in codes. A higher phase samples later. The code driven in beat b sets
the phase of the ADC word delivered in beat b + 1. Sample k of the word
delivered in beat b + 1 on lane p is taken at time
(P·(b + 1) + k + Φp(b)/64)·Tref, where Tref is the reference's symbol period.
The partner's symbols arrive every Tref/(1 + δ) for a frequency offset δ, so
at δ = 200 ppm every phase must move by 2.048 codes per beat (downward, since a
fast partner must be sampled earlier and earlier).

The PHY retimes each lane's ADC word into ``clk`` through a FIFO that absorbs a
drift of ±32 UI (2,048 codes) between that lane's phase and the common phase,
the unwrapped phase of ``ref_pi_code``. Both phases are zero after ``rst_n``.
Before the common frequency is valid the common phase follows one tracking
lane ("Frequency sharing"), so the other lanes that acquire on their own
differ from it by their skew and their own slips during acquisition, lanes
that are not tracking advance by exactly the common step, and the PHY
re-centres its FIFO until ``MASTER_STATUS.F_VALID`` is set. From then on the
FIFO is centred on the common phase.

While F is valid no lane moves further than 1,536 codes (24 UI) from the
common phase, plus at most 12 codes for the steps in flight, and a lane that
is further away when F becomes valid is brought back at up to one code per
beat:

* A lane that is not tracking (signal detect low, lane in soft reset, clock
  recovery disabled, a dark spare) advances by the common step plus a
  correction towards the common phase of an eighth of its distance, at most
  one code per beat, within the same 4-code limit. It reaches the common
  phase at up to one code per beat and then stays within one code of it
  (exactly on it to 2^-13 code), so a spare is always where a repair needs
  it, however long it has been dark.
* A tracking lane differs from the common phase by the skew of its data and
  its own loop's phase error. A lane that drifts more than 1,536 codes from
  the common phase stops tracking and loses CDR lock, is steered back to
  within 32 codes as above, and then acquires again.

Each lane registers ``adc_valid`` once, and that register is the lane's
signal detect wherever the lane uses it: in clock recovery, the health
monitor, the lane's health towards frequency sharing, the forced drop of its
marker lock, ``LANE_STATUS`` bit 0 and, one cycle later, the
``signal_detect`` field of ``lm_status`` ("Link-manager port"). If ``adc_valid`` is high for the
first time in cycle c (with clock recovery enabled and the lane out of soft
reset), the lane clears its integrator and takes F at the edge that ends
cycle c + 1 and tracks from cycle c + 2. If ``adc_valid`` falls in cycle c,
the lane stops tracking from cycle c + 2 as well.

Every code, the common one included, moves by at most 4 codes per beat in
every beat outside ``rst_n``. Asserting ``rst_n`` moves every code to zero at
once, and the PHY must be reset together with the block.

Because ``clk`` follows the common code, a beat in which that code steps by
-4 codes is 4/64 UI shorter than 160 UI, so 3,010.59 ps at 53.125 GBd
against the nominal 3,011.76 ps. On top of that step the PHY must keep the
period jitter of ``clk`` at the block's pin within 10 ps, which means that no
single period may be more than 10 ps shorter than 160 UI plus the step of
its beat. The shortest period that the block must accept is then 3,000.59
ps. The 10 ps covers the PHY's PLL, the phase interpolator's error on a step,
the reference's frequency error and the divider and driver that bring
``clk`` to the block. It is a budget rather than a measured figure. A PLL
that samples 53.125 GBd symbols has random jitter far below it, and the
rest is left for the supply noise of the PHY's clock path, which is not
known until the PHY is chosen.

The block is signed off at both corners with a setup uncertainty of 21.2 ps
on ``clk``: 1.2 ps for the code step, 10 ps for the PHY's period jitter and
10 ps for the jitter of the block's own clock tree, about 2% of the tree's
delay at the slow corner. Hold compares launch and capture on the same edge,
so neither the step nor the PHY's jitter applies, and the hold uncertainty of
5 ps covers only the tree's noise between the two branches.

Reset
-----

``rst_n`` is asynchronous and active low, and is released inside the block
through a two-flop synchronizer. While the block is in reset (``rst_n`` low
and two cycles after it rises) ``m_axis_tvalid`` is low, ``m_axis_tuser`` is
all ones, ``m_axis_tdata`` is zero, every PI code is zero, ``pready`` is low,
``lm_req_valid`` is low, ``lm_rsp_ready`` is low, ``irq`` is low and
``lm_status`` is all zero. An APB transfer started in the first cycle after
``rst_n`` rises waits in its access phase until the block leaves reset, then
completes normally. After reset every lane acquires from scratch and the
bonding group forms anew.

Each physical lane has a soft reset, ``LANE_CTRL.SOFT_RESET``. While the lane
is in soft reset, its front end, equalizer pipeline, adaptation state,
clock-recovery integrator and lock, marker lock, health state and deskew
buffer state are held in reset, the lane is not healthy, and it is erased
wherever it is mapped. The soft reset does not touch the lane's coefficient
banks (shadow or active), its registers, its phase accumulator (which keeps
advancing by the common step), the active map or any other lane.

The lane registers the bit once, and every part of the block that acts on
the lane's soft reset (the lane's units, its health and good state, the
deskew buffer and the lane manager) takes that register, so the lane is in
soft reset one cycle after the bit. Let the ``LANE_CTRL`` write that sets the
bit have ``pready`` high in cycle c. The lane is then in soft reset from cycle c + 1: its good state and health
are low in cycle c + 1, and its units and the deskew buffer's state of the
lane are cleared at the edge that ends cycle c + 1, so a CDR or marker lock
is low from cycle c + 2. Let the write that clears the bit have ``pready``
high in cycle c'. The lane is then in soft reset up to and including cycle
c', and acquires from scratch from cycle c' + 1.

The bonded output is registered, so the beat that leaves in a cycle was
read from the deskew buffer and judged by the rules of "Bonded output" in
the cycle before. The logical lane that the lane carries is therefore erased
from the output beat of cycle c + 2 up to and including that of cycle
c' + 1 (and after that until the lane is good again). The beat of cycle
c + 1 was read in cycle c, while the lane was not yet in soft reset, and
holds symbols that were written to the buffer before the reset.

Marker block
------------

Every MARKER_PERIOD beats the partner replaces one beat of every lane with a
marker block, on all lanes in the same transmit beat. The header fills the
first 32 symbols and uses only the outer levels: a header bit of 1 is sent as
+3 (bits 10) and a 0 as -3 (bits 00). Fields are sent most significant bit
first.

========== ========= ========================================================
Symbols    Field     Content
========== ========= ========================================================
0 to 11    sync      0xF9A (1111 1001 1010)
12 to 15   lane ID   Logical lane ID, 0 to 7
16 to 23   sequence  Count, one more than the previous marker's, modulo 256
24 to 31   CRC       CRC-8 over the 12 bits of lane ID and sequence
32 to P-1  fill      +3 on even symbol indices, -3 on odd ones
========== ========= ========================================================

The CRC uses the polynomial x^8 + x^2 + x + 1 (0x07), an initial value of
0xFF, no reflection and no final inversion, over the lane ID bits followed by
the sequence bits, most significant first. For example, lane ID 0 and
sequence 0 give the CRC of twelve zero bits starting from 0xFF.

Payload beats carry any symbols. The testbench's partner sends a PRBS per
logical lane, which the block does not rely on. A physical lane that carries
no logical lane (an idle spare) carries markers with lane ID 15, which matches
no logical lane.

Marker lock
-----------

Each physical lane searches for the marker header at all P symbol offsets. A
good marker has the sync word, a good CRC, the expected sequence count (one
more than the last good marker's) and, where the lane manager has set an
expected ID, that ID. A lane locks after two good markers exactly
MARKER_PERIOD beats apart at the same symbol offset. A locked lane checks
the marker position every MARKER_PERIOD beats and drops lock after four bad
markers in a row. A locked lane that sees a marker with good sync and CRC
but another lane ID drops lock at once and hunts again. A lane also drops
lock at once when its signal detect falls, when its phase watch fires, when
its fast quality detector finds a dead input or fires while ``CDR_LOCK`` is
low, and when it is reset. A closed eye, an error-energy or a burst event
while ``CDR_LOCK`` is set keeps the marker lock and puts the lane in quality
hold instead ("Bonded output"). A lane that is still hunting or confirming
its first marker restarts its hunt on any check. Because signal detect is
registered in the lane, a fall of ``adc_valid`` in cycle c takes the marker
lock down from cycle c + 2. The lane manager can restart a lane's hunt with
an expected ID, after which only markers with that ID count as good.

A locked lane keeps searching every other symbol offset and beat. A sync word
on outer levels found anywhere but at the locked position clears the good tag
of the beat that holds the start of that header, of the beat after it, and of
the beat before it if the header starts at or after the lane's locked offset
within the detector's beat (which begins NUM_PRE + MLSE_OVERLAP symbols ahead
of its ADC word), else of the second beat after it, so no marker beat leaves
as payload. When that header also has
a good CRC, the lane drops lock at once and hunts again, starting from that
marker. A partner restart, or a slip whose next marker arrives intact, is
therefore seen as that marker passes the lane. While the sync word is present
at the locked position, the rest of that marker's own block is not searched,
because the block seen from a shifted offset can look like a sync word.

Once locked, the lane is rotated so that the marker fills exactly one beat,
and every later beat goes into the deskew buffer with four tags: marker (set
on the beat at the locked position in every marker period while the lane
stays locked, whether the marker there is good or damaged, so that the beat
is removed by its position), marker good (set when that marker is good, so
its sequence count was received), good (CDR-locked, marker-locked with its
position confirmed since the CDR lock rose, not failed, not in reset and
passing the fast quality check at write time, see "Bonded output") and
the marker's sequence count.

Deskew and the bonding group
----------------------------

All buffers are written at one common write counter. The lanes that may
form or keep the group (the group lanes) are the mapped lanes plus the spare
of an accepted, outstanding repair. The group forms when ``CTRL.BOND_EN`` is
set and the first marker-locked group lane writes a good marker at write time
a. The group then reads markers at phase φR = a + W + DMIN (modulo
MARKER_PERIOD) and expects the sequence count of that marker plus one at each
later marker read. φR does not move while the group is up. Any lane, the
spare included, that writes a good marker at time t while the group is up
joins with the delay Dp = φR - t (modulo MARKER_PERIOD), provided
DMIN ≤ Dp ≤ DESKEW_DEPTH - 1. A lane outside that range reports a skew error
(``LANE_STATUS.SKEW_ERR`` and ``IRQ_SKEW_ERR``) and stays erased until a later
marker lands inside it.

In the group's marker beat every aligned lane must read a marker tag. If the
marker good tag is set, the sequence count must be the expected one. A
damaged marker (marker tag without marker good) keeps the lane aligned only
when the lane's marker at the previous group marker read was good, so one
damaged marker is passed over and two in a row drop the lane. A lane that
has joined since the last read must read a good marker with the expected
count. A lane that fails these checks is dropped from alignment, counted in
``CNT_ALIGN_ERR``, reported by ``IRQ_ALIGN_DROP``, and rejoins at its next good
marker. Lanes that are not involved in an event never see a change in their
delay.

Note that the read of a damaged marker checks only its position, that is,
that the lane's locked marker position still meets the group's read phase.
A lane whose symbols really moved is caught by its marker lock when its next
marker arrives intact at the new position, by its phase watch and closed-eye
detector, which lower its good state and restart its hunt, or at the latest
by the group's marker read after a second damaged marker.

The group is taken down, and ``m_axis_tvalid`` goes low, when ``BOND_EN`` is
cleared, or when no group lane has been aligned for two marker periods
(8,192 beats) and no group lane has joined since the last marker read, which
is what a partner restart produces. A group lane that has joined since the
last read when the two periods are up holds the group until the next marker
read. If it aligns there the group stays up, and if it fails the check the
group is taken down in the beat after that read. ``IRQ_GROUP_DOWN``
reports the take-down. The group then forms anew from the next good marker
of a group lane as above, with a new φR and a new expected count. The group
thus forms from whatever group lanes are aligned, and a repair never needs
another healthy lane to align. For example, in a 2 + 1 build in which both mapped
lanes have failed, the spare of the accepted repair joins the group that is
still up if its delay is in range. Otherwise the group is taken down two
marker periods after its last aligned group lane, and the spare forms a new
group on its own at its next good marker. The repair then completes as
"Repair" states. A spare whose repair ends without completing (refused or
timed out) is no longer a group lane, so a group that only it kept is taken
down two marker periods later.

Bonded output
-------------

While the group is up, ``m_axis_tvalid`` is low in the beat in which the
group reads its markers and high in every other beat, so 4,095 of every
4,096 beats carry payload. It is low before the group is up and until the
group's first marker read, so the first valid beat of a group always follows
a marker beat. The beat that
follows the group's marker beat carries, on every logical lane, the payload
beat that the partner sent right after that marker, and each later valid
beat carries the next payload beat in order.

``m_axis_tuser[l]`` is set, and lane l's field of ``m_axis_tdata`` is zero,
when any of these holds in the beat:

1. l is at or above the active lane count.
2. l has no physical lane in the active map.
3. Its physical lane p is not aligned.
4. The beat read from p's buffer has its good tag clear.
5. Lane p's current good state is low (so a lane failing now also erases
   the beats already buffered).
6. Lane p is failed.
7. Lane p's marker ID is not l.

When ``m_axis_tvalid`` is low, ``m_axis_tdata`` is zero and
``m_axis_tuser`` is all ones. Every beat that leaves with its bit clear is the
correct payload of its logical lane, in order, with none lost or repeated.

A lane event (loss of signal, a slip or walk of the lane's sampling phase,
lock loss, failure) lowers the lane's good state before the first beat that
the event has changed is read from the lane's buffer, so that beat and every
later one leave erased until the lane is marker-locked and aligned again.
The bound comes from the lane's latencies. The symbols of the ADC word that
arrives in cycle c reach the deskew buffer no earlier than cycle c + 41
(front end 1, FFE 2, MLSE 36, marker aligner 2), and a beat written in cycle
w is read no earlier than cycle w + DMIN + 2, when rule 5 above looks at
the lane's current good state. A good state that is low by cycle
c + 41 + DMIN + 2 = c + 59 therefore erases every beat that holds a symbol of
word c, whatever the lane's delay. Each check of the lane lowers the good
state within that bound, counted from the ADC word that completes the
check's condition:

============== ===================================================== =======
Check          Condition                                             Beats
============== ===================================================== =======
Signal detect  ``adc_valid`` low                                     1
Phase watch    the lane's phase against the common phase has moved   0
               more than 32 codes (half a UI) since the lane's last
               good marker
Closed eye     the squared slicer errors of the last two to four     6
               beats (at least 32 timing positions) reach
               ``CLOSED_THRESH``/4 times the lane's own average of
               about 256 beats (at least 8 per position)
Error energy   while ``CDR_LOCK`` is set, the squared slicer errors  7
               of both symbols at every timing position, each
               magnitude clipped at half a level spacing, summed
               over the last eight beats (at least 128 errors),
               reach ``ENERGY_LIMIT`` times the number of errors
Phase          while ``CDR_LOCK`` and ``MARKER_LOCK`` are set, clock  6
excursion      recovery's detector sum (with its gain correction)
               over the last beats that hold at least 128 timing
               positions reaches ``EXCURSION_LIMIT`` per 16
               positions in magnitude
Burst          in four consecutive beats, at least ``BURST_THRESH``  4
               of the K timing positions have a slicer error above
               half a level spacing
Dead input     in three consecutive beats, no timing position has a  4
               decision on an outer level
============== ===================================================== =======

For the phase watch the 0 means that the good state is low in the cycle in
which the first ADC word sampled beyond the limit arrives. For signal detect
the 1 means that it is low in the cycle after the first word with
``adc_valid`` low, because the lane's health takes the valid from a register.

What follows the event depends on the check and on the CDR lock:

* The phase watch and the dead-input check, any check that fires while
  ``CDR_LOCK`` is low, and any check of a lane that is not marker-locked
  restart the lane's marker hunt, so the lane stays erased until it has
  locked again on two good markers and rejoined at the group's marker read.
* A closed eye, an error-energy, a phase-excursion or a burst event of a
  marker-locked lane while ``CDR_LOCK`` is set puts the lane in quality
  hold. The lane keeps
  its marker lock, its alignment and its place in the deskew buffer, and
  its good state stays low. The lane leaves quality hold at the first good
  marker at its locked position whose beat is written while ``CDR_LOCK`` is
  set, 128 cycles or more after the last cycle in which a check of the
  fast quality detector held the good state low. That marker's beat is
  written good, so the lane is good again from the first payload beat after
  it. The payload beats written after the marker hold symbols of ADC words
  from 41 cycles and more before it, so the wait keeps every word that a
  check flagged, and at least 80 words of the transient's tail after it,
  in beats written before the marker. A further event during the hold only
  extends it, and a marker written during an event or less than 128 cycles
  after one leaves the lane held until the next marker. A fall of
  ``CDR_LOCK`` during the hold does not end it, and the rule below on
  confirmed alignment ends at the same marker. A marker away from the
  locked position, the run of bad markers, or any other cause takes the
  marker lock down as in "Marker lock", and the hold ends in the cycle in
  which the marker lock falls. The lane is then erased until it has locked
  again, as after a restart, and its hunt does not count towards
  ``QUALITY_LIMIT``.

The hold starts in the cycle in which the event lowers the good state, and
its last cycle is the one before the cycle that writes the ending marker or
the one before the first cycle without marker lock.
For the check that a test can see at the ports: a lane in quality hold is
not good (``LANE_STATUS.GOOD`` and the erasure of its beats by rule 5 above),
``LANE_STATUS.MARKER_LOCK`` and ``ALIGNED`` stay set, and
``LANE_STATUS.QUALITY_ALARM`` is set from the event.

A lane that rides a transient with its CDR lock kept (a fractional step of
the partner's phase, for example) is therefore erased from the event until
the first good marker at least 128 cycles after the last check that fired
in the transient, which is at most one marker period plus the transient and
those 128 cycles, and leaves no beat unflagged that holds a word a check
flagged. The quarter-UI step tests take the transient as at most 256 beats,
so every step they make may erase the stepped lane for at most
MARKER_PERIOD + 384 payload beats. ``LANE_STATUS.PHASE_ALARM`` and
``QUALITY_ALARM`` show which check took the lane down.

A lane that stays in quality hold for long is declared failed, so that a
lane whose signal has degraded for good is repaired rather than held erased
forever. The lane counts the cycles that it spends in quality hold with
``CDR_LOCK`` set, up to 65,535. The count is cleared by ``rst_n``, by the
lane's soft reset, and when the lane has been good from one good marker at
its locked position to the next, both marker beats included (it clears in
the cycle that writes the second). It is not cleared when the hold ends or
when the lane fails or recovers. In the cycle after the hold cycle with
``CDR_LOCK`` that takes the count to or past ``QUALITY_LIMIT``, the lane is
declared failed, as by the health monitor's other causes (interrupt 6,
``LANE_STATUS.FAILED``), and ``LANE_STATUS.QUALITY_TIMEOUT`` rises with the
failure. For example, a lane whose count is zero and whose hold starts in
cycle n with ``CDR_LOCK`` set throughout is failed from cycle n +
``QUALITY_LIMIT``. The limit fails a lane that is up or still acquiring,
mapped or not, and a lane already failed stays so without a new
``failed_event``. A count left at or above the limit by an earlier hold
fails the lane in the first cycle of its next hold with ``CDR_LOCK``. A
mapped lane so failed is repaired when ``REPAIR_EN`` is set, like any failed
lane ("Repair"). A beat in quality hold does not count as healthy towards
the lane's recovery, so the lane recovers only after it has left the hold
and then passed a whole window of good health. The default, 12,288 beats
(three marker periods), is longer than any transient that a lane rides with
its CDR lock kept, and a zero ``QUALITY_LIMIT`` turns the check off.

No register write fires a check by itself. Each check compares against
either the threshold before a write or the one after it, in every beat,
never against a value between them. Let the write of ``HEALTH_MSE``,
``HEALTH_CFG``, ``ACQ_TIMEOUT``, ``HEALTH_ENERGY`` or ``QUALITY_LIMIT`` have
``pready`` high in cycle c. Every compare up to cycle c uses the old value
and every compare from cycle c + 1 the new one, except the closed-eye
check, which forms its limit a cycle ahead and uses the new
``CLOSED_THRESH`` from cycle c + 2. The burst check compares each beat's
count with the threshold of that beat's own cycle, so a run of four beats
across a write of ``BURST_THRESH`` is judged beat by beat against old and
new values. A write that takes a threshold from zero (the check off) to a
value therefore fires the check only when the traffic after the write
meets the new value. A write that changes the MSE window
(``HEALTH_CFG[3:0]``) drops the running window without a compare in cycle
c + 1, and the first window of the new length starts in cycle c + 2, so
its MSE is published and compared with ``HEALTH_MSE`` from cycle
c + 2 + 2^window. That first window does not count towards a failed lane's
recovery. The running window is also dropped without a compare in the cycle
g in which an acquiring lane's good state is first high, and the first
window of the lane, now up, starts in cycle g + 1 (chapter "Lane
management, health and frequency sharing", "Failure and recovery").

A lane is good only while its alignment has been confirmed since its CDR
lock last rose. After ``rst_n``, after its soft reset and whenever its
``CDR_LOCK`` falls, the lane stays not good, even when marker-locked, until
a good marker arrives at its locked position while ``CDR_LOCK`` is set. The
beat of that marker is written good, so the deskew unit can join the lane
there. A lane whose marker lock rose before its CDR lock therefore waits for
its next marker. A lane that walks while its CDR lock is down and takes the
lock again before its next marker stays erased: that marker is missing from
the locked position, and when it arrives intact at the new position the
lane drops its lock ("Marker lock").

The phase watch of a lane is armed by a good marker (the hunt's candidate
or a marker at the locked position) that arrives while the lane tracks and
``CDR_LOCK`` is set. It is disarmed when ``CDR_LOCK`` falls, when the lane
stops tracking, by its own alarm and by either reset. Only an armed watch
can fire, and every firing sets ``LANE_STATUS.PHASE_ALARM``. A lane that is
still trying a wrong frequency has no CDR lock, so it is never armed and
never leads the common phase while another watch is armed ("Frequency
sharing"). In a run without phase steps or walks, such as a cold lock of
every lane, no lane may show ``PHASE_ALARM`` at any time.

A slip or walk of one UI or more on any lane is flagged, by these rules,
before the first shifted beat of that lane leaves the block:

* A walk, in which the lane's clock recovery moves its phase by a UI against
  the other lanes, moves the lane's symbols by one position only once the
  phase is about half a UI from the eye centre. The lane's phase at its last
  good marker is within a few codes of the eye centre, so the phase watch
  has fired by then, and the 59 beats of the data path and DMIN cover the
  rest. This holds for a walk of one UI within one marker period (4,096
  beats). A slower walk is left to the marker lock, as the step below.
* A slip that passes through a closed eye, such as a one-UI jump of the
  partner's phase that the clock recovery cannot follow, closes the eye for
  several beats around the moment the symbols move, and the closed-eye check
  fires within 6 beats of the worst of them, well inside the 59. On the
  reference channel at 26 dB a jump ramped over 8 beats closes the eye to
  7.25 to 12.75 times its average (nine seeds), against the default
  threshold of 5.
* Not covered: a step of exactly one UI between two ADC words, after which
  the partner's stream sits one symbol later with no movement of the lane's
  phase. The timing branch shows no trace of it (every slicer error stays
  within 7 LSB through the step at 26 dB), so it cannot be told from good
  data until the lane's next marker, which its marker lock then finds away
  from the locked position ("Marker lock"), or, if that marker is damaged,
  until the group's marker read after it. Beats of that lane written before
  then leave unflagged and shifted. This is a known issue of the block.
  Such a step reaches the block as one symbol lost or repeated in an
  otherwise normal signal, and payload beats carry no redundancy, so only
  the next marker can show it.

A lane that follows a fractional step of the partner's phase keeps its CDR
lock but samples off the eye centre for several beats. At the operating SNR
such beats can carry half their symbols wrong while staying below the
closed-eye limit, because the lane's own average is already high there. The
error-energy check catches them with an absolute limit. A beat with half its
symbols wrong spreads its slicer errors over the whole ±16 LSB, about 85 per
error whatever the SNR, and normal traffic at 19.45 dB gives about 20. The
default limit is 48 per error. For example, after a 0.25 UI step at 19.45 dB
on the 2 + 1 build (seeds 52 to 58, 14 steps) the stepped lane's eight-beat
mean reached 66 to 93 per error, and the first window at or above 48 ended 2
to 5 beats after the first ADC word sampled at the new phase, so the good
state was low 9 to 12 beats after that word, inside the 59.

The closed-eye check compares the lane with its own average, so its
false-alarm behaviour does not depend on the SNR. In normal traffic on the
reference channel, from 17.5 to 26 dB (the detector's operating point, SER
1e-4, is at 19.45 dB for the floating-point model and about 19.5 dB for the
P = 32 build) and with ±200 ppm and 0.2 UIpp of 2 MHz jitter, the ratio has
stayed at or below 3.75 times the average over about 4·10^6 lane-beats,
against the default threshold of 5, and no false alarm has been seen. A
false alarm of a locked lane with CDR lock would cost it a quality hold, up
to one marker period of erased beats, and never a wrong beat. The phase watch's sum has stayed
within 20 codes under the same conditions, against its limit of 32.

The error-energy limit is absolute, so its false-alarm rate does depend on
the SNR, and the default assumes a lane at or above the operating SNR. At
19.45 dB with ±200 ppm and 0.2 UIpp of 2 MHz jitter the mean square is about
19.3 per error on the 2 + 1 build, and in 10^7 symbols on each of its three
lanes at each sign of the offset (1.4·10^6 eight-beat windows) the
eight-beat mean stayed at or below 39.7. A Chernoff bound for eight
independent beats drawn from the measured beat sums puts the chance of a
window at 48 at about 2·10^-13 per beat at K = 8. The shipped build sums 512
errors in the same eight beats, so its spread is half as wide. Software can
raise ``ENERGY_LIMIT`` for a noisier channel or clear it to turn the check
off. The lane management chapter gives the measurements.

The phase-excursion check is there for a frequency step of the partner in
the shipped build, which moves every lane's sampling phase by about one code
per beat until clock recovery turns it. Past about 0.12 UI the detector gets
symbols wrong while the slicer errors, folded into half a level spacing,
leave the other checks quiet. Clock recovery's detector sum follows the
offset, at roughly 2,000 per UI per 16 positions on the reference channel.
``EXCURSION_LIMIT`` resets to 0xC0 (192, about 0.095 UI) where K = 32. In
normal traffic from 17.5 to 26 dB at up to ±200 ppm without jitter the
mean over 128 positions stayed at or below 150, and every +100 or -100 ppm
step at 26 dB that left wrong words peaked at 269 or more and dropped
``quality_ok`` 35 beats or more before the first of them was written. At
19.45 dB, where symbols go wrong from about 0.1 UI, two of 20 such steps
peaked below the limit and left wrong words good, which is a known issue.
The builds with fewer
positions reset it to zero, because their sum reached 142 in normal traffic
at 19.45 dB and their phase moves a fifth as fast under the same step. The
lane management chapter gives the measurements.

Active map and lane count
-------------------------

Software stages the map in ``MAP_SHADOW`` and the lane count in
``LANES_SHADOW``, then writes ``COMMIT``. The commit takes effect at one beat
boundary within four cycles after the write completes: every output beat is
formed entirely under the old map and count or entirely under the new ones.
The commit is rejected whole, with the active map and count unchanged, its
reason in ``LANES_ACTIVE.RESULT`` and ``IRQ_COMMIT_ERR``, when:

1. an entry for a lane below NUM_LANES names a physical lane at or above
   NUM_PHYS other than 0xF (no lane),
2. two such entries name the same physical lane,
3. an entry names a lane reserved by an outstanding repair or held after a
   timeout that it did not already hold, or changes the entry of the logical
   lane under repair,
4. two physical lanes of the new map are marker-locked with the same ID,
5. the lane count is zero or above NUM_LANES.

An entry of 0xF is legal for any lane, which is then erased.

An accepted commit raises ``IRQ_COMMIT_DONE``. The active map is one-to-one
in every cycle. Lanes that leave the active count are erased at once, and
lanes that join stay erased until aligned. Lanes that are not involved keep
their delay, buffer and map entry. A planned switch is hitless: the partner
sends logical lane l on both p and s, and software commits map[l] = s once s
is aligned with ID l, that is once s shows marker lock, marker ID l and
aligned together in ``LANE_STATUS`` or ``lm_status``.

A lane reads aligned (``LANE_STATUS`` bit 3, the ``aligned`` field of
``lm_status``) only while it is also marker-locked. A lane that loses its
lock stays in the deskew unit's alignment until the group's next marker
read, and its marker ID already shows the candidate of its new hunt, so
without this rule a spare that the partner has just switched to lane l
would read aligned with ID l about one marker period before it has locked
to l. A commit made then is accepted, but lane l stays erased until the
spare has locked and joined the group.

Repair
------

With ``CTRL.REPAIR_EN`` set, the lane manager repairs a mapped lane that the
health monitor declares failed, through the link manager, as the chapter
on the repair protocol specifies. In short: a free, healthy, unmapped lane s
is reserved, request (l, p, s) goes out on ``lm_req``, the link manager answers
on ``lm_rsp`` with accept or refuse echoing (l, p, s), and after an accept the
spare's hunt restarts with expected ID l and map[l] moves to s once s is
aligned with ID l. A response that does not match the outstanding request is
dropped and counted. One repair is outstanding at a time. A failed lane that
finds no eligible spare keeps a pending repair that starts when one becomes
eligible, and the pending repair is cancelled when the failed lane itself
recovers with its own ID. ``REPAIR_TIMEOUT`` beats after the request without
completion the reservation ends with ``IRQ_REPAIR_TIMEOUT``. Because the link
manager may still act on a request that timed out, both lanes of that repair
are then held: they stay failed, no new request is raised and a commit that
maps either of them to an entry that did not already hold it is rejected
with RESULT 3, until software writes
``REPAIR_RELEASE``. A released lane stays failed until its restarted hunt has
dropped the old lock.

Every failed mapped lane is repaired the same way, whatever made it fail:
a lane that never came up after reset (no signal, or no clock lock within
``ACQ_TIMEOUT`` beats) is repaired once the health monitor declares it
failed, and nothing in the lane manager waits for a lane to have been up
first.

The bonding group forms from whatever lanes may belong to it and are
aligned, and a repair never needs another healthy lane to align. The lanes
that may form or keep the group are the mapped lanes and the spare of an
accepted repair that is still outstanding. The spare counts from the cycle
after the accept is taken to the cycle in which the repair ends, and after a
completion it stays in the group as a mapped lane without a gap. So when
every mapped lane has failed and the group has gone down, the spare of an
accepted repair forms the group anew from its own markers, aligns and
completes the repair.

After a refusal, the next request for the same logical lane is decided no
earlier than ``REPAIR_HOLDOFF`` beats after the cycle in which the refusal
was taken (a value of 0 or 1 allows it in the next cycle), so for a value
of 1 or more ``lm_req_valid`` rises at the earliest ``REPAIR_HOLDOFF`` + 1
beats after that cycle. A failed lane in its hold-off is not pending, and another
logical lane that needs a repair may be served in the meantime. When a
second lane is refused during a hold-off, the hold-off of both lanes runs
from the second refusal, so each lane waits at least ``REPAIR_HOLDOFF``
beats after its own refusal.

Clearing ``CTRL.REPAIR_EN`` stops new requests and ends an outstanding
repair as a timeout does, but without ``IRQ_REPAIR_TIMEOUT``.
``REPAIR_STATUS.OUTSTANDING`` reads 0 and both lanes read
``LANE_STATUS.RESERVED`` from the cycle after the ``CTRL`` write
completes:

* The reservation ends, and the spare and the failed lane are both held
  (``LANE_STATUS.RESERVED`` reads 1 on both), because the link manager may
  still take and accept the request.
* A request still waiting for ``lm_req_ready`` stays on ``lm_req``, unchanged,
  until the link manager takes it. No new request is raised while the lanes
  are held.
* A refusal of that request that arrives afterwards (tag, l, p and s all
  matching) is taken: ``IRQ_REPAIR_REFUSED`` pulses, the hold-off of l
  starts, and both lanes are released at once, with no restarted hunt,
  because the partner has changed neither of them. Any other response,
  the accept of that request included, is dropped and counted in
  ``RSP_DROPPED`` with ``IRQ_RSP_DROPPED``, and the lanes then stay held
  until software writes ``REPAIR_RELEASE``.
* The logical lane under repair stays on its failed lane and stays erased.
  The spare's expected ID is withdrawn, and the spare no longer counts for
  the group.

A response or a completion in the same cycle as the clear is handled first,
as at a timeout. Software releases the lanes once the link manager has
confirmed that nothing naming them is left, and with ``REPAIR_EN`` set again
a lane that is still failed is then repaired anew.

A soft reset does not end a repair. A failed mapped lane that is put into
soft reset keeps needing its repair and stays held (erased, and failed
towards the crossbar) during the soft reset and the acquisition after it,
until it is marker-locked again with the ID of its logical lane. It is then
released like a failed lane that recovers with its own ID. If it locks with
another ID instead, the repair goes on. The failed lane of an outstanding
repair stays held until the repair ends in any case. The ``failed`` bit of
``lm_status`` stays high for a failed lane as long as it is held in this way,
through the soft reset and the acquisition after it, until the repair
completes, the lane is released, or it relocks with its own ID.
``LANE_STATUS.FAILED`` shows the lane's health monitor, which the soft
reset clears.

The request's ``tag`` flips with every new request, so a retry of the same
(l, p, s) after a refusal carries the other tag, and a response must echo the
tag of the request it answers. A response whose tag, l, p or s differs from
the outstanding request is dropped and counted in ``RSP_DROPPED``.

``lm_req`` holds its value while ``lm_req_valid`` is high and not accepted.
``lm_rsp_ready`` rises one cycle after the block leaves reset and stays high.

Frequency sharing
-----------------

The common frequency F (codes per beat, 16 fractional bits) is held by the
block, not by any lane. An elected master lane moves a fraction of its own
integrator into F each beat, and the same amount is taken in the same beat
from the integrator of every tracking lane, so no lane's total frequency
changes. The master is elected among the healthy lanes (CDR locked, not
failed, not in reset, not in quality hold, and not taken down by its fast
quality detector since it last locked or last left quality hold, see
``LANE_STATUS.QUALITY_ALARM``): it keeps the role while it stays healthy and is
replaced by ``FREQ_CTRL.PREF_MASTER`` if that lane is healthy, or else by the
lowest-numbered healthy lane. The transfer per beat is clamped to 1/256 code
per beat. F becomes valid at the first transfer and is invalidated (and
cleared) when no lane has been healthy for 8,192 beats. A lane that starts
tracking while F is valid clears its integrator and uses F at once.

The transfer that lands in a beat is decided in the beat before it, so a
master that drops out still hands over one transfer. Take beat c as the
first beat in which the master is no longer healthy or no longer tracking.
Then:

* the transfer decided in beat c - 1 lands at the edge that ends beat c. F
  gains it and every tracking lane gives it up, so it moves no lane's total
  frequency, and like every transfer it is at most 1/256 code per beat;
* the new master (or none) holds the role from beat c + 1;
* no transfer lands at the edges that end beats c + 1 to c + 63, so F holds
  over those beats;
* the new master's first transfer lands at the edge that ends beat c + 64.

The same count applies to every change of master, the change to no master
included: the first transfer lands 64 edges after the edge at which the role
changed, and a further change within those 64 beats starts the count again.
For example, when the master's health is first low in cycle 10,000, F takes
that master's last transfer at the edge that ends cycle 10,000, keeps its
value at every edge up to the one that ends cycle 10,063, and takes the new
master's first transfer at the edge that ends cycle 10,064.

The common step, which moves ``ref_pi_code`` and every lane that is not
tracking, is the total step that the master took two beats earlier, in every
beat in which the master was healthy and tracking. In any other beat it is
the total step that the lowest-numbered tracking lane whose phase watch is
armed took two beats earlier (the lane has taken a good marker while
tracking with CDR lock, and has kept the lock with no phase alarm since, see
"Bonded output"), or that of the lowest-numbered tracking lane while no
watch is armed, and F as it was two beats earlier only when no lane tracks.
A lane that has no CDR lock or has not yet found its markers is thus never
the reference for a watch that compares. This holds whether F is valid or
not. F lacks
whatever part of a frequency step the lanes' integrators hold and no
transfer has yet moved, so a common phase run on F after the last master
dropped out would leave every lane behind by up to the whole step per beat.
The common phase therefore follows the live lanes without drift, and a
dark spare, steered onto the common phase while F is valid ("Clocking and the
PHY contract"), keeps its place in the deskew window however long it waits.

Coefficient banks
-----------------

Each lane has a shadow register set and two datapath banks, each holding the
FFE taps, α, the four slicer levels and the sixteen expected levels
E[4a + b] = L[a] + α·L[b] (α in units of 1/256, rounded to nearest,
saturated to 9 bits). One datapath bank is active. A swap copies the shadow
into the inactive bank and makes it active, in one cycle. Every beat carries
the tag of the bank that was active when it entered the equalizer, and every
unit uses that bank's values for that beat, so no beat is ever processed with
a mix of banks. Swaps of one lane are at least G beats apart, where
G = ceil((MLSE_BLOCK + 2·MLSE_OVERLAP) / ACS_PER_STAGE) + 8 is the
equalizer-to-detector latency plus two (40 in every build with the default
detector), so the previous bank is kept until its last beat has left.

The main tap (tap NUM_PRE) is fixed at 1.0 (64) and the first pre-cursor tap
(tap NUM_PRE - 1) is held at its programmed value outside LMS. With
``LANE_CTRL.LMS_EN`` or ``LEVEL_EN`` set and ``BANK_CTRL.SW_OWN`` clear, the
lane adapts the shadow by sign-sign LMS and swaps it in every
``SWAP_INTERVAL`` beats.

Software loads a bank by setting ``SW_OWN``, which stops LMS writing the
shadow and holds off LMS swaps, writing the shadow registers, and writing
``BANK_CTRL.COMMIT``. The swap happens at the first beat that the spacing
allows, ``BANK_CTRL.SWAP_PENDING`` reads 1 until then, and software then
clears ``SW_OWN``. Software must see ``SWAP_PENDING`` clear before it writes the shadow
again, because a pending commit swaps in the shadow as it stands when the
spacing allows. A software write to a shadow register in the same cycle as
an LMS update of that register wins.

The word on which a swap takes effect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit swaps the banks at the rising edge at which its ``BANK_CTRL`` write
completes (the edge at which ``pready`` is sampled high), provided that

1. ``SW_OWN`` was set by an earlier write that completed at least G edges
   before, and
2. the lane's previous swap took place at least G edges before.

The ADC word that the lane's ``adc_data`` carries at that same edge is then
the first word whose symbols are all equalized with the new bank. The
equalizer's beat starts NUM_PRE symbols ahead of the ADC word, so the first
symbol equalized with the new bank is symbol P - NUM_PRE of the word before
(symbol 157 at P = 160), and every later symbol is equalized and detected
with the new bank. For example, when the setup cycle of the commit falls in
cycle 1,000, ``pready`` is high in cycle 1,002 and the word on ``adc_data``
in cycle 1,002 is the first new word. Shadow writes made with ``SW_OWN`` set
never delay the swap, because the expected levels are fresh again before
any later transfer can complete.

Condition 1 covers the LMS swaps. No LMS swap happens at or after the edge
at which the write that sets ``SW_OWN`` completes, but one may happen at the
edge before it. When only condition 2 is not met the commit waits with
``SWAP_PENDING`` set, and the swap takes place at the edge exactly G edges
after the previous swap, so it takes effect on the word that ``adc_data``
carries at that edge. Condition 1 alone never delays a commit whose
``SW_OWN`` was set by an earlier write: with the previous swap at least G
edges before, the swap takes place at the edge at which the write completes.
With ``SW_OWN`` clear, or set by the commit's own write, the edge is not
fixed: an LMS
level step in the cycle before the commit delays the swap by up to two
cycles while the expected levels are recomputed, and an LMS swap can make
the commit wait for the guard. A soft reset does not hold swaps off.

Simultaneous events
-------------------

================================================ ==============================================
Events in one cycle                              Outcome
================================================ ==============================================
APB shadow write and LMS update, same register   The APB write wins
COMMIT and LMS swap request                      One swap, taking the shadow as written
Software map commit and repair completion        The repair completes first, then the commit is
                                                 checked against the updated map
Software map commit and repair request           The commit is checked with the spare reserved
Remap response and new lane failure              The response is handled, the failure waits
``REPAIR_EN`` cleared and a matching response    The response is handled first, and an accept
                                                 then ends with both lanes held in the next
                                                 cycle
``REPAIR_EN`` cleared and repair completion      The completion wins
``REPAIR_EN`` cleared and repair timeout         The timeout wins, with ``IRQ_REPAIR_TIMEOUT``
Lane soft reset and marker read of the group     The lane drops from alignment, counted
Counter increment and counter clear              The clear wins
IRQ status set and W1C write of the same bit     The bit stays set
================================================ ==============================================

Register map
------------

Registers are 32 bits wide at word-aligned byte addresses. The global page
starts at 0x0000 and the page of physical lane p at 0x1000 + 0x200·p. A read
of an unmapped address and a write to a read-only register complete with
``pslverr`` high and change nothing. Address bits 1 and 0 are ignored.
Writes honour ``pstrb`` byte by byte.
Every transfer has exactly one wait state: ``pready`` is low in the first
access cycle and high in the second. Bits not listed read as zero and ignore
writes. W1C bits are cleared by writing 1. WO bits read as zero.

Global page
~~~~~~~~~~~

====== =============== ==== =========== =============================================
Offset Name            Type Reset       Fields
====== =============== ==== =========== =============================================
0x000  ID              RO   0x414A5258  Block identifier
0x004  BUILD           RO   build       [3:0] NUM_LANES, [15:8] P, [20:16] NUM_TAPS,
                                        [27:24] NUM_PRE
0x008  CTRL            RW   0x0         [0] BOND_EN, [1] REPAIR_EN, [2] FREQ_SHARE_EN
0x00C  MAP_SHADOW      RW   identity    [4l+3:4l] physical lane of logical lane l,
                                        0xF for none
0x010  LANES_SHADOW    RW   NUM_LANES   [3:0] active lane count
0x014  COMMIT          WO   0x0         [0] write 1 to commit map and lane count
0x018  MAP_ACTIVE      RO   identity    Active map, same layout as MAP_SHADOW
0x01C  LANES_ACTIVE    RO   NUM_LANES   [3:0] active count, [8] commit pending,
                                        [18:16] RESULT of the last commit
0x020  IRQ_STATUS      W1C  0x0         One bit per interrupt cause, see below
0x024  IRQ_ENABLE      RW   0x0         Same layout
0x028  GROUP_STATUS    RO   0x0         [0] group up, [23:12] read phase φR,
                                        [31:24] expected sequence count
0x02C  FREQ_STATUS     RO   0x0         [21:0] F (signed, 16 fractional bits)
0x030  FREQ_CTRL       RW   0x0000080F  [3:0] PREF_MASTER (0xF none),
                                        [11:8] TRANSFER_SHIFT
0x034  MASTER_STATUS   RO   0x0         [3:0] master lane, [4] master valid,
                                        [5] F valid
0x038  REPAIR_STATUS   RO   0x0         [0] outstanding, [1] pending,
                                        [6:4] logical, [11:8] failed,
                                        [15:12] spare lane of the last
                                        request raised
0x03C  REPAIR_TIMEOUT  RW   0x4000      [15:0] beats
0x040  HEALTH_MSE      RW   0x0400      [15:0] MSE threshold
0x044  HEALTH_CFG      RW   0x14040408  [3:0] MSE window log2 (beats),
                                        [11:8] BURST_THRESH,
                                        [19:16] bad-marker threshold
                                        (zero turns that check off),
                                        [31:24] CLOSED_THRESH, the closed-eye
                                        limit in quarters of the lane's
                                        average squared error (20 = 5
                                        times; zero turns the check off)
0x048  RSP_DROPPED     RO   0x0         [15:0] dropped remap responses,
                                        saturating
0x04C  REPAIR_RELEASE  WO   0x0         [0] write 1 to release the lanes held
                                        after a repair timeout
0x050  EYE_CTRL        RW   0x0         [0] START (self-clearing), [7:4] lane
0x054  EYE_WINDOW      RW   0x0100      [15:0] beats to collect
0x058  EYE_STATUS      RO   0x0         [0] busy, [1] done
0x05C  REPAIR_HOLDOFF  RW   0x0400      [15:0] beats from a refusal to the
                                        next request for the same lane
0x060  ACQ_TIMEOUT     RW   0x7530      [15:0] beats a mapped lane may take
                                        to reach clock lock after reset or
                                        its soft reset; a lane that has
                                        gone that many beats in a row
                                        without CDR lock and has never come
                                        up is declared failed while mapped
                                        (zero turns the check off)
0x064  HEALTH_ENERGY   RW   0xC030      [7:0] ENERGY_LIMIT, the error-energy
                                        limit in squared LSB per slicer
                                        error; [15:8] EXCURSION_LIMIT, the
                                        phase-excursion limit on the
                                        detector sum per 16 timing
                                        positions, which resets to 0xC0
                                        where K = 32 and to zero in the
                                        builds with fewer positions,
                                        whose register resets to 0x30
                                        ("Bonded output"; zero turns
                                        either check off)
0x068  QUALITY_LIMIT   RW   0x3000      [15:0] beats of quality hold with CDR
                                        lock after which a lane is declared
                                        failed ("Bonded output"; zero turns
                                        the check off)
0x100  EYE_BIN[i]      RO   0x0         64 bins at 0x100 + 4i, [15:0] count
====== =============== ==== =========== =============================================

The identity map sends logical lane l to physical lane l for every l below
NUM_LANES and holds 0xF in the other fields (0x76543210 in the shipped build),
so physical lane NUM_LANES starts as the spare. Fields at or above NUM_LANES
store what is written, take no part in a commit, and read 0xF in MAP_ACTIVE.
The RESULT codes are 0 accepted, 1 not one-to-one, 2 missing lane, 3 reserved
lane, 4 duplicate marker ID, 5 bad lane count.

Interrupt causes, by bit of ``IRQ_STATUS`` and ``IRQ_ENABLE``: 0 commit done,
1 commit error, 2 repair done, 3 repair refused, 4 repair timeout, 5 repair
without a spare, 6 lane failed, 7 skew error, 8 alignment drop, 9 duplicate
lane ID, 10 lock loss, 11 eye scan done, 12 group down, 13 response
dropped, 14 master change. ``irq`` is high while any bit is set in both
registers.

Lane page
~~~~~~~~~

====== =============== ==== =========== =============================================
Offset Name            Type Reset       Fields
====== =============== ==== =========== =============================================
0x000  LANE_CTRL       RW   0x0000003E  [0] SOFT_RESET, [1] AGC_EN, [2] CDR_EN,
                                        [3] LMS_EN, [4] LEVEL_EN, [5] TRAIN_EN
0x004  LANE_STATUS     RO   0x0         [0] signal detect, [1] CDR lock,
                                        [2] marker lock, [3] aligned (only while
                                        marker-locked), [4] failed,
                                        [5] master, [6] good, [7] skew error,
                                        [8] reserved, [11:9] training state
                                        (0 IDLE, 1 AGC, 2 TIMING, 3 ADAPT,
                                        4 TRACK), [15:12] marker ID,
                                        [16] phase alarm, [17] quality alarm,
                                        [18] acquisition timeout,
                                        [19] quality timeout (see below)
0x008  FE_OFFSET       RW   0x0         [7:0] signed offset, ADC units
0x00C  FE_TRIM         RW   0x80        [7:0] gain trim, 128 = 1.0
0x010  AGC_CFG         RW   0x00000423  [7:0] mean-absolute target,
                                        [11:8] loop shift
0x014  AGC_GAIN        RO   0x80        [9:0] AGC gain, 128 = 1.0
0x018  CDR_CFG         RW   0x00100A04  [3:0] Kp shift, [11:8] Ki shift,
                                        [23:16] lock threshold, all per 16
                                        detector positions (see below)
0x01C  CDR_STATUS      RO   0x0         [5:0] code, [31:8] integrator [23:0]
0x024  BANK_CTRL       RW   0x0         [0] SW_OWN, [1] COMMIT (WO, self-clearing),
                                        [8] active bank (RO), [9] SWAP_PENDING (RO)
0x028  SHADOW_ALPHA    RW   0x9A        [7:0] α in 1/256
0x02C  SHADOW_LEVELS   RW   0x3010F0D0  [8i+7:8i] signed level L[i]
0x030  ACTIVE_ALPHA    RO   0x9A        As SHADOW_ALPHA, active bank
0x034  ACTIVE_LEVELS   RO   0x3010F0D0  As SHADOW_LEVELS, active bank
0x038  ADAPT_CFG       RW   0x0100000B  [3:0] LMS shift, [31:16] SWAP_INTERVAL
                                        (see below)
0x040  SHADOW_TAP[i]   RW   main 0x40   [7:0] signed tap i at 0x040 + 4i,
                                        i < NUM_TAPS, 64 = 1.0
0x080  ACTIVE_TAP[i]   RO   main 0x40   Tap i of the active bank at 0x080 + 4i
0x0C0  CNT_BAD_MARKER  RO   0x0         [15:0] saturating count
0x0C4  CNT_CRC_ERR     RO   0x0         [15:0]
0x0C8  CNT_LOCK_LOSS   RO   0x0         [15:0]
0x0CC  CNT_ALIGN_ERR   RO   0x0         [15:0]
0x0D0  CNT_ERASED      RO   0x0         [15:0] valid output beats in which
                                        a logical lane below the active
                                        count that is mapped to this lane
                                        is erased
0x0D4  CNT_REPAIRS     RO   0x0         [15:0]
0x0D8  CNT_CTRL        WO   0x0         [0] clear this lane's counters
0x0E0  MSE             RO   0x0         [15:0] mean squared slicer error
0x0E4  DESKEW          RO   0x0         [7:0] delay Dp in beats
0x0E8  HUNT            RO   0x0         [3:0] expected ID, [4] valid
====== =============== ==== =========== =============================================

SHADOW_TAP and ACTIVE_TAP registers at or above NUM_TAPS are unmapped. Writes to the main
tap are ignored and it reads 64. The reset values of the taps are 1.0 on the
main tap and zero elsewhere.

``LANE_STATUS`` bits 4 (failed), 6 (good), 18 and 19 are read from
registers, so they show the lane's health monitor and good state one cycle
late. A failure and its cause (bit 18 or 19) are therefore still set in the
same cycle. The beats written to the deskew buffer and the lane manager see
the good state of their own cycle ("Bonded output").

``LANE_STATUS`` bits 16 to 18 say why a lane went down ("Bonded output"):

* [16] phase alarm: the lane's phase watch fired, which only an armed watch
  does ("Bonded output"). It is set from the alarm until the lane's marker
  lock rises again, and cleared by the lane's soft reset.
* [17] quality alarm: the fast quality detector dropped (closed eye, error
  energy, burst or dead input) while the lane was marker-locked. It is set
  from the drop until the lane leaves quality hold (it reads clear from the
  cycle after the marker that ends the hold) or its marker lock rises
  again, and cleared by the lane's soft reset. While it is set the lane is not healthy for the master election
  ("Frequency sharing").
* [18] acquisition timeout: the lane was declared failed because it was
  mapped and had gone ``ACQ_TIMEOUT`` beats in a row without CDR lock since
  reset or its soft reset, without ever coming up. It is set with that
  failure and clears when the lane recovers from it or is reset. Bit 4
  (failed) is set with it.
* [19] quality timeout: the lane was declared failed because it spent
  ``QUALITY_LIMIT`` beats in quality hold with CDR lock ("Bonded output").
  It is set with that failure and clears when the lane recovers from it or
  is reset. Bit 4 (failed) is set with it.

``CDR_CFG`` counts per 16 detector positions, so one setting gives the same
loop for every K: the proportional term is (16/K)·PD·2^(12-KP), with KP above
7 acting as 7, and the integral term (16/K)·PD·2^(14-KI), in 2^-16 code, and
the lock thresholds
apply to the averaged detector scaled by 16/K. The reset values suit a
detector gain of about 100 per UI per position, which both test channels
have. For a channel with r times that gain, software sets KP = 4 +
round(log2 r) and KI = KP + 6 (chapter "Lane adaptation and clock recovery",
section "Loop gain and margin").

Adaptation is specified to converge with ``ADAPT_CFG`` at its reset values,
an LMS shift of 11 (13 in TRACK) and a ``SWAP_INTERVAL`` of 256, from a bank
that software has loaded with the channel's least-squares taps. That is how
the top-level tests and ``timing_lms_long`` (make test-long) run it. Other
values are free: the LMS and the swaps follow the same rules, but
convergence is not specified. A soft reset keeps the banks and the shadow,
so a diverged bank is restored only by a software bank load (or by
``rst_n``).
