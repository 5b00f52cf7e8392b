==================
yurt-met interface
==================

yurt-met is one phi-sector instance of a Level-1 particle-flow and pile-up
correlator. It takes six 64-bit AXI4-Stream input links, accepts one event per
slot of 64 cycles, and sends exactly one 57-beat record per slot at a fixed
latency L after the slot starts. Each record holds up to 96 weighted
candidates, the local and chained transverse-momentum sums, the missing
transverse energy (MET), the per-link status of the event, up to eight
calibrated seeded-cone jets, the chained jet HT and missing HT (MHT), the
chained track-only MET, and the isolation sums of up to eight electron, photon
and tau seeds. A second, 64-bit stream sends the 16 candidates of each event
with the highest weighted pT to the global trigger, 74 cycles ahead of the
record. A cascade port pair chains the partial sums of the instances of one
chip.

This document specifies what you see at the ports and registers, completely
enough to build a bit-accurate model of the block. Every number in it is the
specification's own. The type names refer to ``rtl/ym_pkg.sv``, whose packed
structs have the bit positions given here.

Ports
=====

All ports are synchronous to ``clk``. The link ports are arrays ``[5:0]``.

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through an internal synchronizer
   * - ``slot_sync_i``
     - in
     - 1
     - One-cycle pulse at phase 0 of a slot, shared by every instance of the chip
   * - ``link_tdata_i[l]``
     - in
     - 64
     - Data word of link ``l``
   * - ``link_tvalid_i[l]``
     - in
     - 1
     - Word valid
   * - ``link_tready_o[l]``
     - out
     - 1
     - High whenever the block is out of reset, so words are never refused
   * - ``link_tlast_i[l]``
     - in
     - 1
     - Marks the trailer word of a frame
   * - ``link_tuser_i[l]``
     - in
     - 1
     - Marks the header word of a frame
   * - ``cascade_i``
     - in
     - 249
     - Partial sums from the upstream instance, push only (``ym_cascade_t``)
   * - ``cascade_o``
     - out
     - 249
     - Partial sums to the downstream instance (``ym_cascade_t``); fields other than ``valid`` are undefined while ``valid`` is low
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, word aligned
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, accepted and ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``rec_tdata_o``
     - out
     - 256
     - Record beat
   * - ``rec_tvalid_o``
     - out
     - 1
     - Record beat valid
   * - ``rec_tready_i``
     - in
     - 1
     - Consumer ready
   * - ``rec_tlast_o``
     - out
     - 1
     - Last beat of a record
   * - ``topn_tdata_o``
     - out
     - 64
     - Top-N record beat
   * - ``topn_tvalid_o``
     - out
     - 1
     - Top-N beat valid
   * - ``topn_tready_i``
     - in
     - 1
     - Top-N consumer ready
   * - ``topn_tlast_o``
     - out
     - 1
     - Last beat of a top-N record
   * - ``irq_o``
     - out
     - 1
     - Level interrupt: any bit set in both ``IRQ_STATUS`` and ``IRQ_MASK``

The cascade struct ``ym_cascade_t`` is 249 bits wide. One transfer carries
every partial of an event: the candidate sums, the HT sums and the track
sums, with the flags that cover them.

.. list-table:: Cascade transfer
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 248
     - ``valid``
     - One cycle per transfer
   * - 247:232
     - ``event_num``
     - Event number of the partial
   * - 231:207
     - ``px``
     - Candidate px sum, signed, 0.25 GeV per count
   * - 206:182
     - ``py``
     - Candidate py sum, signed, 0.25 GeV per count
   * - 181:158
     - ``sum``
     - Candidate scalar sum, unsigned, 0.25 GeV per count
   * - 157:131
     - ``ht.px``
     - px sum of the HT jets, signed, 0.25 GeV per count
   * - 130:104
     - ``ht.py``
     - py sum of the HT jets, signed, 0.25 GeV per count
   * - 103:78
     - ``ht.sum``
     - HT, unsigned, 0.25 GeV per count
   * - 77:53
     - ``trk.px``
     - px sum of the vertex candidates, signed, 0.25 GeV per count
   * - 52:28
     - ``trk.py``
     - py sum of the vertex candidates, signed, 0.25 GeV per count
   * - 27:4
     - ``trk.sum``
     - pT sum of the vertex candidates, unsigned, 0.25 GeV per count
   * - 3
     - ``incomplete``
     - The sender, or an instance whose partial was merged on the way, left
       out its upstream partial or lost its jets
   * - 2
     - ``saturated``
     - A candidate sum saturated in the sender or in a partial merged on the
       way
   * - 1
     - ``trk_saturated``
     - A track sum saturated in the sender or in a partial merged on the way
   * - 0
     - ``vtx_missing``
     - The sender, or an instance whose partial was merged on the way, used
       ``DEFAULT_Z0`` for the event

The HT sums carry no saturation flag, because they never saturate along the
chain (see Local sums).

Clock and reset
===============

The block has one clock domain. ``rst_ni`` resets every control register
asynchronously. Its release reaches the logic through a two-flop synchronizer,
so the block leaves reset at the second clock edge after ``rst_ni`` rises.
Every input, and the release of ``rst_ni``, may change from 5% of the clock
period after a rising edge and must be settled by 30% of the period after it.
Every output changes no earlier than 5% of the period after the edge and is
settled within 70% of the period after it.
While the block is in reset, ``link_tready_o`` is low, ``pready_o`` is low,
``rec_tvalid_o``, ``topn_tvalid_o`` and ``cascade_o.valid`` are low and
``irq_o`` is low.
A reset abandons a record or top-N record in flight without its trailer, and
the first record after reset starts with its header. A consumer that is not
reset with the block discards the open record.
``pready_o`` and ``link_tready_o`` rise when the block leaves reset, and link
words are taken from then on. An APB transfer whose setup phase falls in
reset gets one wait state (``pready_o`` low in its first access cycle) and then
completes normally. A transfer whose access phase began in reset gets its wait
state in the first cycle out of reset, which takes the place of the setup
phase. Every other transfer has no wait state.

After reset every register holds its reset value, the block is disabled, the
aligner is unlocked, every counter is zero and no record is pending. The
weight tables are RAM and are not reset; you must write both banks before you
rely on neutral weights. The jet calibration tables are RAM as well and are
not reset. Calibration is off in both banks after reset, and you must write
the calibration table of both banks before you set ``JET_CAL_ENABLE`` in
either.

Slot timing
===========

Timer
-----

The slot timer counts the phase (0 to 63) and a 16-bit slot count. It is
stopped after reset. When ``CTRL.enable`` is set and the block is not busy (see
below), the timer starts at the next ``slot_sync_i`` pulse: that cycle is phase
0 of the first slot, and the slot count of that slot is 0. From then on the
timer runs freely and the slot count increments at every phase 0.

The timing system sends the pulse at phase 0 of every slot. A pulse at phase 0,
or while the timer is stopped, is not an error. A ``slot_sync_i`` pulse that
arrives while the timer runs at a phase other than 0 does not move the timer.
It sets ``IRQ_STATUS.sync_error``, increments ``SYNC_ERRORS`` and sets
``sync_error`` in the header of the first record that is not empty and starts
after the cycle of the pulse (see Backpressure).
To realign, you clear ``CTRL.enable``, wait until ``STATUS.busy`` is clear, and
set ``CTRL.enable`` again.

A slot is *active* when ``CTRL.enable`` was set at its phase 0. Every active
slot gets exactly one record and one top-N record. Clearing ``CTRL.enable``
takes effect at the next phase 0: that slot and later ones are not active, and
the records of active slots still leave. ``STATUS.busy`` is set from phase 1
of the first active slot until the record and the top-N record of the last
active slot have both been fully sent (or cut). In phase 0 of that slot, the
cycle in which ``slot_sync_i`` starts the timer, ``STATUS.running`` already
reads set and ``STATUS.busy`` still reads clear. It reads clear from the second
cycle after the cycle in which the later of the two trailers is accepted (or
the record is dropped). The timer stops when the block is disabled and not
busy. It still runs normally in the first such cycle, so a trailer accepted at
phase 62 or 63 still moves the slot count to the next slot. ``STATUS.running``
reads clear from the next cycle and ``STATUS.locked`` from the cycle after it,
so with the later trailer accepted (or the record dropped) in cycle t they
read clear from t + 3 and t + 4.

Latency and read-out
--------------------

The pipeline from an event's read-out to its release has a fixed depth
P = 284 cycles. With L the value of ``LATENCY`` (default 384):

* the headers of slot s are accepted in phases 0 to 31 of slot s;
* the event of slot s is read out starting at slot start + D, with D = L - P
  (D = 100 by default), for 32 cycles;
* its record is released at slot start + L.

The legal range of L is 352 to 508 (D from 68 to 224). D is at least 68 so
that a frame whose header arrives at phase 31 with 32 objects (its trailer at
phase 64) is complete. D is at most 224 because the link buffer keeps four slots.

The release time of a record is slot start + L. Its first beat is offered on
``rec_tdata_o`` at exactly the release time if the record before it has been
fully sent, otherwise in the cycle after that record's last beat is accepted.
The latency is measured as the cycle of that first offer with the bus idle.
Where this document says that a record is released, it means that its release
time has come, whether the record is then sent at once, delayed, cut or
dropped.

Input frames
============

Every link carries frames of 64-bit words. A frame is a header word, ``n``
object words and a trailer word, in consecutive transfers (gaps of invalid
cycles are allowed up to the timeout). The header word has ``tuser`` set and
``tlast`` clear. The trailer word has ``tlast`` set. Every other word has both
clear. Bits not listed are sent as zero and ignored on receipt.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 63:48
     - marker
     - ``0xB5E7``
   * - 42:40
     - link id
     - Must equal the link's programmed id (``LINK_ID``)
   * - 39:24
     - event
     - 16-bit event number
   * - 11:0
     - count
     - Number of object words ``n``

.. list-table:: Object word, common layout
   :header-rows: 1

   * - Bits
     - Field
     - Tracks
     - Clusters, muons
     - Vertex
   * - 13:0
     - pT, 0.25 GeV per count, ``0x3FFF`` is the saturated code
     - yes
     - yes
     - ignored
   * - 25:14
     - eta, signed, pi/2048 per count
     - yes
     - yes
     - ignored
   * - 37:26
     - phi, binary angle, 2pi/4096 per count
     - yes
     - yes
     - ignored
   * - 47:38
     - z0, signed, 0.25 mm per count
     - yes
     - ignored
     - yes
   * - 48
     - charge, 1 for negative
     - yes
     - ignored
     - ignored
   * - 51:49
     - quality
     - yes
     - yes
     - yes
   * - 52
     - em, set by the calorimeter clustering for an electromagnetic shower
     - ignored
     - clusters only
     - ignored

.. list-table:: Trailer word
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - CRC
     - CRC-32 of the header and object words

The CRC is the value that zlib's ``crc32`` returns over the header and object
words, each word taken as eight bytes with the least significant byte first
(IEEE 802.3 polynomial, reflected, initial value and final XOR all ones).

The links are assigned as follows.

.. list-table::
   :header-rows: 1

   * - Link
     - Carries
     - Link cap (objects per frame)
   * - 0, 1
     - Tracks
     - 32
   * - 2, 3
     - Calorimeter clusters
     - 32
   * - 4
     - Muons
     - 16
   * - 5
     - Primary vertex
     - 1

Frame reception
---------------

Each link has its own parser. A *valid header* is a word with ``tuser`` set,
``tlast`` clear, the marker, and the programmed link id. A disabled link
(``LINK_ENABLE``) ignores every word, abandons a frame in progress and reports
nothing of them. Objects that it received before it was disabled still reach
the next read-out, as received and dropped, with its fault bits zero.

While hunting, the parser discards every word that is not a valid header and
counts it as garbage (reason ``GARBAGE``, one per word). A valid header starts
a frame. The parser then expects ``n`` object words and a trailer. The frame
ends in exactly one of these outcomes, checked in this order for each word:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Word seen
     - Outcome
     - Then
   * - Valid header in an object or trailer position
     - ``LONG`` if in the trailer position, ``SHORT`` otherwise
     - The header starts the next frame
   * - ``tlast`` set in an object position
     - ``SHORT``
     - Hunt
   * - Trailer position, ``tlast`` clear
     - ``LONG``
     - The word is discarded as garbage, hunt
   * - Trailer position, ``tlast`` set, CRC differs
     - ``CRC``
     - Hunt
   * - Trailer position, ``tlast`` set, CRC matches
     - good frame
     - Hunt
   * - No word for more than ``TIMEOUT`` cycles inside a frame
     - ``TIMEOUT``
     - Hunt

The gap timer counts the cycles without a word since the last word of a
frame. A word after exactly ``TIMEOUT`` empty cycles continues the frame, and
the frame ends with ``TIMEOUT`` in the (``TIMEOUT`` + 1)-th empty cycle. In an
object position, a word with ``tuser`` set that is not a valid header is an
object, unless ``tlast`` is set. A header with ``tlast`` set is not a valid
header and is garbage. A header with
``n`` greater than the link cap is parsed to its end in the same way but
stores nothing. Its frame ends with ``OVERCAP`` whatever else happens to it,
so its outcome does not depend on when it ends. A frame with ``n`` = 0 is a
header and a trailer, and is a good empty contribution.

Alignment
=========

Acceptance
----------

A link's header belongs to slot s when it arrives in phases 0 to 31 of slot s
and the slot is active. The first valid header of a link in a slot's window is
that link's frame for the slot. A later valid header of the same link in the
same window is a duplicate: its frame is parsed and checked but its objects are
dropped (reason ``DUPLICATE``). A valid header that arrives in phases 32 to 63,
or in a slot that is not active, is dropped with its objects (reason
``WINDOW``). Headers that arrive while the timer is stopped are ``WINDOW`` too.
All objects of a duplicate or out-of-window frame are dropped under
``DUPLICATE`` or ``WINDOW``, whatever the frame's own outcome, and counted as
each object word arrives. The aligner keeps the frames of four slots per link
(region = slot count mod 4).

At read-out of slot s, each enabled link's contribution is one of:

* used: the link's frame for slot s is a good frame, complete before the
  read-out starts, and its event number equals the expected number of slot s;
* dropped as a whole, with the first reason that applies: ``SILENT`` (no frame
  for the slot; counted once per slot, no objects), the frame's own fault
  (``OVERCAP``, ``SHORT``, ``LONG``, ``CRC``, ``TIMEOUT``), ``INCOMPLETE`` (the
  trailer had not arrived when the read-out started), ``SKIPPED`` (event number
  after the expected one, modulo 2^16) or ``STALE`` (before it).

When a frame is not complete at the read-out, the objects received so far are
counted under ``INCOMPLETE`` at the read-out and each later object word as it
arrives, and the frame's own end adds nothing. An over-cap frame is the
exception: its status shows ``overcap`` even when it is incomplete, and all its
objects are counted under ``OVERCAP`` when it ends.

The event number comparison uses the 16-bit difference d = number - expected:
d = 0 matches, d in 1 to 32767 is skipped, and d in 32768 to 65535 is stale.

Lock
----

After enable the aligner is unlocked. At the read-out of each slot while
unlocked, it looks at the enabled links whose frames for the slot are good and
complete. If there is at least one, it takes the event number that most of
them carry (a tie goes to the number carried by the lowest-numbered link among
the tied groups) as the expected number of this slot and becomes locked. This
slot's event is then processed as a locked event. If there is none, the slot's
record is flagged unlocked and carries no candidates. With that read-out
starting in cycle r (slot start + D), ``STATUS.locked`` reads set from cycle
r + 2.

While locked, the expected number of slot s + 1 is the expected number of
slot s plus one, modulo 2^16. At each read-out the aligner counts m, the links
whose good frames match, and o, the largest number of links whose good frames
agree on one other number. When o > m holds at ``RELOCK`` consecutive
read-outs (slots without a read-out do not break the run), whether or not the other number stays the same, the
aligner takes the number of the largest other group at the last of those
read-outs (ties to the lowest-numbered link) as the expected number, and that
slot already uses it. A read-out with no good frame keeps the lock and
restarts the count. The expected number advances with the slot count, also
across slots that are not active, and the aligner unlocks when the timer
stops (the cycle is given under Timer).

Event accounting
----------------

Every object word that an enabled link delivers inside a frame is *received*,
and is either *used* (it becomes a candidate or, on the vertex link, the
event's vertex) or *dropped* with exactly one reason. Garbage words are not
objects: they are counted only under ``GARBAGE``.

Each record's status beat gives, per link, the objects received and dropped
that are attributed to its event, so that received = used + dropped for every
link of every record:

* the objects of a link's frame for slot s that arrived before the read-out
  started are attributed to event s;
* every other object word (the objects of a duplicate or out-of-window frame,
  and words that arrive after their slot's read-out started) is attributed to
  the next event whose read-out starts after the word arrives, as received and
  dropped;
* the objects of events lost to a watchdog clear are attributed to the next
  event whose read-out starts at T or later, as received and dropped (see
  Watchdog).

The status counts saturate at 4095.

Object decode and cuts
======================

Objects of a used contribution are decoded lane by lane. The object's
``index`` is its position in its frame (0 for the first object word). The
cuts are banked settings (see Registers). An object is dropped, with the first
reason that applies:

* ``SATURATED``: pT is ``0x3FFF`` and the link's ``SAT_POLICY`` bit is set. When
  the bit is clear the object is kept with pT ``0x3FFF`` and its ``sat`` flag
  set.
* ``CUT``: pT below the collection's minimum pT, or quality below its minimum
  quality.
* ``RANGE``: \|eta\| above the collection's maximum \|eta\|, or, for tracks, z0
  outside ``Z0_RANGE`` (``z0_min`` <= z0 <= ``z0_max``).

A saturated object that is kept is still subject to the quality, \|eta\| and z0
cuts. An eta of -2048 has the magnitude 2048, so it always fails the \|eta\|
cut.

The vertex link's object gives the event's vertex z0. Only its z0 field is
used, and no cut applies to it. If the vertex
contribution is not used, or its frame has no object, the event uses
``DEFAULT_Z0`` and its ``vtx_missing`` flag is set. A second vertex object
cannot occur because the vertex link cap is 1.

Collections and truncation
==========================

Tracks (links 0 and 1), clusters (links 2 and 3) and muons (link 4) form three
collections with caps of 48, 40 and 8 objects. Each collection is sorted by pT,
descending, ties broken by the lower key, where the key of an object is
32 x (link - first link of the collection) + index. Objects whose rank is at or
beyond the cap are dropped (reason ``CAP``). The rank of an object is its
position in this order, 0 for the hardest.

The reduced build that is laid out has caps of 8 tracks, 8 clusters and 2
muons, and link caps of 8 objects on the track and cluster links and 4 on the
muon link (1 on the vertex link). Every rule of this document applies to it
with these numbers, and its record layout is that of the full build.

Linking
=======

Distance
--------

For a track t and a cluster or muon c:

* deta = eta_t - eta_c, a 13-bit signed difference;
* dphi = (phi_t - phi_c) mod 4096, taken as a 12-bit signed value (-2048 to
  2047), so the difference wraps at the phi seam;
* if \|deta\| > 255 or \|dphi\| > 255, dR2 = 131071;
* otherwise dR2 = deta^2 + dphi^2 (at most 130050).

Track to cluster
----------------

Tracks are processed hardest first. A track that claims a muon (see below) is
not linked. Every other track links to the cluster with the smallest dR2 among
those with dR2 <= ``LINK_DR2`` and pT_t <= pT_c + ``ENERGY_MARGIN`` (the
cluster's decoded pT, not its residual). Ties go to the lower cluster rank. The
track's pT is added to the linked sum of that cluster. After the last track,
each cluster's residual is max(0, pT_c - linked sum). The sum pT_c +
``ENERGY_MARGIN`` is formed without wrap-around. Because the clamp value 131071
also passes a ``LINK_DR2`` or ``MUON_DR2`` of 131071, that setting accepts
every cluster or muon, however far. A cluster whose residual
is 0 and that has at least one linked track is *absorbed*.

Track to muon
-------------

Tracks are processed hardest first, and each track sees the claims of the
tracks before it. A track claims the unclaimed muon with the smallest dR2
among those with dR2 <= ``MUON_DR2`` (ties to the lower muon rank). A claimed
muon's candidate carries the kinematics of the claiming track (pT, eta, phi,
z0, charge) with the muon's own link and index and its ``claimed`` flag set.
The claiming track's charged slot becomes an empty candidate (``ctype`` 0)
with ``claimed`` set, the track's ``link``, ``index`` and ``pt_raw``, and every
other field zero, so the track's momentum enters the sums once.

Weights
=======

Weights have 8 bits with seven fraction bits (128 is 1.0). The weighted pT is
(pT x w + 64) >> 7.

* A charged candidate has w = 128 when \|z0_t - z0_vertex\| <= ``PV_DZ`` and 0
  otherwise.
* A muon candidate has w = 128.
* A neutral candidate has the pile-up weight below. When its residual is 0 its
  weighted pT is 0 whatever the weight.

Neutral pile-up weight
----------------------

For each cluster i, the sum S_i is accumulated over the tracks j that are
charged vertex tracks (w = 128, not claiming a muon) with
``MIN_DR2`` <= dR2_ij < ``CONE_DR2``. All terms are integers:

* q = pT_j^2 (28 bits). e_q = max(0, bitlength(q) - 16) and m_q = q >> e_q.
* r = dR2_ij (at least 1 because ``MIN_DR2`` is at least 1; a ``MIN_DR2`` of 0
  is treated as 1). e_r = bitlength(r) - 1, f = the 8 bits below the leading
  one of r, taken as (r << (16 - e_r)) >> 8 & 0xFF (r shifted so that its
  leading one sits at bit 16).
* R[f] = round(2^16 / (1 + (f + 0.5) / 256)), the reciprocal table, 16 bits.
* term = (m_q x R[f]) << e_q >> e_r, computed as a 32-bit product shifted left
  by e_q and then right by e_r with truncation.
* S_i is the sum of the terms, 52 bits, saturating at 2^52 - 1 (with 48 tracks
  it stays below 2^50, so the saturation never acts).

After the last track, the table index is formed from the log2 of S_i:

* if S_i = 0, the index is 0;
* otherwise e = bitlength(S_i) - 1 and g = the four bits below the leading
  one (zero-filled when e < 4); lg = 16 e + g;
* index = lg - ``LOG_OFFSET``, clamped to 0 to 255.

The zone of the neutral is 0 when \|eta\| < ``ZONE_ETA`` bound 0, 1 when below
bound 1, 2 when below bound 2, and 3 otherwise. The weight is byte ``zone`` of
word ``index`` of the weight table of the event's bank, clamped to 128.

Candidate momentum
==================

Every candidate's px and py come from a rotation of its weighted pT p by its
phi, exact to the following integer algorithm (arithmetic shifts round toward
minus infinity):

#. q = ((phi + 512) >> 10) & 3 and r = phi - 1024 q, taken in -512 to 511.
#. x = p << 6, y = 0, z = r << 10 (angles in turns x 2^22).
#. For i = 0 to 15 with A_i = round(atan(2^-i) / 2pi x 2^22) (524288, 309505,
   163534, 83012, 41667, 20854, 10430, 5215, 2608, 1304, 652, 326, 163, 81,
   41, 20): if z >= 0 then (x, y, z) = (x - (y >> i), y + (x >> i), z - A_i),
   else (x + (y >> i), y - (x >> i), z + A_i). All three updates use the
   values before the step.
#. X = (x K + 2^21) >> 22 and Y = (y K + 2^21) >> 22, K = 39797.
#. (px, py) = (X, Y), (-Y, X), (-X, -Y) or (Y, -X) for q = 0, 1, 2, 3.

An empty candidate has p = 0 and so px = py = 0. Against p cos(2pi phi/4096)
and p sin(2pi phi/4096) the result is within 2 LSB for every p and phi.

Jets
====

The jets of an event are clustered from its 96 candidate slots, as they appear
in the record. Candidate slot 2k is charged slot k (the lower half of
candidate beat k) and slot 2k + 1 is the upper half of beat k. Each slot
supplies its weighted ``pt``, ``eta``, ``phi``, ``px``, ``py`` and ``sat``.
The settings ``JET_SEED_PT`` and ``JET_CONE_DR2`` come from the event's bank.

For a seed s and a candidate c:

* deta = eta_c - eta_s, a 13-bit signed difference;
* dphi = (phi_c - phi_s) mod 4096, taken as a 12-bit signed value, so the
  difference wraps at the phi seam;
* each of \|deta\| and \|dphi\| is clamped to 511, and dR2 = deta^2 + dphi^2.

Because ``JET_CONE_DR2`` is at most 261121 (511^2), a clamped difference never
passes the cone test, and the cone is exact for every pair. Note that dR2
itself reaches 2 x 511^2 = 522242 and needs 19 bits, one more than the cone
and isolation bounds.

Every slot starts unclaimed. The jets are formed one at a time, at most eight:

#. The seed is the unclaimed slot with the highest ``pt`` among those with
   ``pt`` >= ``JET_SEED_PT``. Ties go to the lower slot number. If there is
   none, clustering stops.
#. The seed joins the jet and is claimed.
#. Every other unclaimed slot with ``pt`` > 0 and dR2 < ``JET_CONE_DR2`` joins
   the jet and is claimed.

A jet's exact pT, px and py are the sums of the ``pt``, ``px`` and ``py`` of its
members, its member count is their number, and its ``sat`` flag is set when
any member has ``sat`` set. Its eta and phi are the seed's. The exact pT has
21 bits, and px and py 23 bits signed. An unlocked event, an empty record and
an event lost to a watchdog clear have no jets. A candidate whose ``pt`` is 0
never joins a jet.

Calibration
-----------

Every jet is scaled by a factor f from the calibration table of the event's
bank before the jets are ordered, reported and summed into HT and MHT. The
factor is a 12-bit unsigned number in which 1024 is 1.0, so it runs from 0 to
4095/1024. ``JET_CAL_ENABLE`` and ``JET_CAL_SHIFT`` come from the event's bank.
For a jet with exact pT, px and py and seed eta:

#. The eta bin is e = min(\|eta\| >> 7, 15). An eta of -2048 has the
   magnitude 2048 and falls in bin 15.
#. The pT bin is b = min(pT >> ``JET_CAL_SHIFT``, 31).
#. When ``JET_CAL_ENABLE`` is set, f is the factor of eta bin e and pT bin b
   in the ``JET_CAL`` table of the event's bank (see Registers). When it is
   clear, f = 1024 and the table is not read.
#. The calibrated pT is (pT x f + 512) >> 10. The calibrated px and py are
   (px x f + 512) >> 10 and (py x f + 512) >> 10 with an arithmetic shift, so
   a value half way between two counts rounds toward plus infinity for either
   sign.

The calibrated values are exact at full width, with 23 bits for the pT and
24 bits signed for px and py, and nothing wraps or saturates before the
record. A jet whose calibrated pT is 0, from a factor of 0 or a small pT and
factor, is still a jet and keeps its seed, eta, phi, member count and
``sat``. The isolation sums, the taus, the top-N records and the candidate
sums are not calibrated.

The record carries the jets in descending calibrated pT, ties to the jet
formed first, followed by all-zero entries up to eight. The tie rule also
orders the jets of calibrated pT 0, which come after every other jet in the
order they were formed and ahead of the missing entries.

.. list-table:: Jet (64 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``pt``
     - Calibrated pT, 0.25 GeV, saturated at 65535
   * - 27:16
     - ``eta``
     - Seed eta, signed, pi/2048
   * - 39:28
     - ``phi``
     - Seed phi, binary angle
   * - 46:40
     - ``members``
     - Number of member slots, 1 to 96
   * - 47
     - ``sat``
     - A member has ``sat`` set
   * - 48
     - ``pt_ovf``
     - The calibrated pT exceeded 65535
   * - 60:49
     - ``factor``
     - The factor f applied to the jet

A missing jet is all zero, its factor field included, whatever
``JET_CAL_ENABLE`` is. The factor of a formed jet lets you recover its exact
pT from ``pt`` to the precision of the factor, unless the factor is 0.

With ``JET_CAL_ENABLE`` clear, every calibrated value equals the exact one.
The jet values, the order of the jets and the HT and MHT sums are then those
of the uncalibrated jets, and each jet word differs from the uncalibrated one
only in its factor field, which holds 1024 in every formed jet.

HT and MHT
----------

The HT jets of an event are its jets whose calibrated pT is at least
``HT_JET_PT`` and whose seed \|eta\| is at most ``HT_JET_ETA``, both settings
from the event's bank. The pT is compared at its full 23 bits. A seed eta of
-2048 has the magnitude 2048. The event's HT sums are three exact integers
over the HT jets: ``ht.sum``, the sum of their calibrated pT (HT), and
``ht.px`` and ``ht.py``, the sums of their calibrated px and py. With
``HT_JET_PT`` at 1 or more, a jet of calibrated pT 0 is never an HT jet.
An event with no HT jet, an unlocked event, an empty record and an event lost
to a watchdog clear have HT sums of zero. The sum tree takes an event's local
HT sums only from the jets of that event's own slot, in their scheduled cycle
(R + 248). When an upset removed them, the local HT sums are zero and, for a
locked event, the event's transfer and record carry ``incomplete``, as if a
partial were missing. The watchdog clears the pipeline for that miss. An event
whose record is released by the clear still sends its record, and it sends its
partial only if the sum tree forwarded it before the clear (see Watchdog,
Clear). The MHT vector is (-``ht.px``, -``ht.py``) of the merged HT sums, and
its magnitude and angle follow the MET's algorithm below.

Isolation
---------

Up to eight candidates of an event are isolation seeds, and each one gets the
sum of the weighted pT around it. The seeds are taken from the candidate slots
in slot order, and each slot is of at most one kind:

.. list-table::
   :header-rows: 1
   :widths: 14 40 30 16

   * - Kind
     - Candidate
     - Bounds
     - Entries
   * - electron (1)
     - ``ctype`` 1, ``vertex`` 1, ``em`` 1, ``pt`` >= ``ISO_E_PT``
     - ``ISO_EG_INNER_DR2``, ``ISO_EG_CONE_DR2``
     - 0 to 2
   * - photon (2)
     - ``ctype`` 2, ``em`` 1, ``pt`` >= ``ISO_G_PT``
     - ``ISO_EG_INNER_DR2``, ``ISO_EG_CONE_DR2``
     - 3 to 5
   * - tau (3)
     - ``ctype`` 1, ``vertex`` 1, ``em`` 0, ``pt`` >= ``ISO_TAU_PT``
     - ``ISO_TAU_INNER_DR2``, ``ISO_TAU_CONE_DR2``
     - 6 and 7

The first three electrons fill entries 0 to 2, the first three photons entries
3 to 5 and the first two taus entries 6 and 7. Further seeds of a kind are
ignored. Charged slots are in track rank order, and the weighted pT of a
vertex candidate is its track's pT, so the electrons and taus are the hardest
of their kind. Photons are neutral slots, which are in the rank order of the
cluster's decoded pT, not of its weighted pT, so the three photons taken need
not be the three with the highest weighted pT. All settings come from the
event's bank, and the thresholds are at least 1, so an empty candidate is
never a seed.

For a seed s with bounds INNER and CONE, the isolation sum is the sum of the
``pt`` of every other candidate slot c with ``pt`` > 0 and
INNER <= dR2(c, s) < CONE, where dR2 is the one of the Jets section (both
differences clamped to 511, so every cone up to 261121 is exact). The seed
itself never counts, so an INNER of 0 leaves out only the seed. Jet membership
plays no part, and another seed counts like any other candidate. An INNER at
or above CONE gives a sum of 0. The exact sum is at most 95 x 16383 and has 21
bits. The entry carries it saturated at 65535, with ``ovf`` set when it
exceeded 65535.

.. list-table:: Isolation entry (32 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``sum``
     - Isolation sum, 0.25 GeV, saturated at 65535
   * - 16
     - ``ovf``
     - The exact sum exceeded 65535
   * - 23:17
     - ``slot``
     - Candidate slot of the seed
   * - 25:24
     - ``kind``
     - 0 no seed, 1 electron, 2 photon, 3 tau

An entry with no seed is all zero. An unlocked event, an empty record and an
event lost to a watchdog clear have no seeds. The isolation sums ride with the
jets, so a released record whose jets never reached the packer has no
isolation entries either.

Hadronic taus
-------------

Each tau seed of the isolation (entries 6 and 7) starts a hadronic tau
candidate, so an event has up to two taus. Tau t comes from isolation entry
6 + t, and a missing seed gives an all-zero tau. The settings
``TAU_SIGNAL_DR2``, ``TAU_PI0_PT`` and ``TAU_ISO_REL`` come from the event's
bank.

The members of the tau of seed s are the candidate slots c, the seed included,
with ``pt`` > 0 and dR2(c, s) < ``TAU_SIGNAL_DR2`` that are of one of two
kinds:

* a prong: ``ctype`` 1 (charged) with ``vertex`` set;
* a photon: ``ctype`` 2 (neutral) with ``em`` set.

A neutral with ``em`` clear, every muon slot (``ctype`` 3) and a charged
candidate without ``vertex`` are never members. dR2 is the one of the Jets
section. Jet membership plays no part, and the two taus may share members.
The seed is a prong at dR2 0, so every tau has at least one prong.

A tau has these quantities:

* its exact pT, the sum of the ``pt`` of its members (21 bits);
* its prong count, the number of prong members;
* its photon pT, the exact sum of the ``pt`` of its photon members (21 bits);
* its decay mode: 0 for one prong with a photon pT below ``TAU_PI0_PT``, 1 for
  one prong with a photon pT of at least ``TAU_PI0_PT``, 2 for three prongs and
  3 for every other prong count;
* its isolation: the tau is isolated when 128 x iso <= ``TAU_ISO_REL`` x pT,
  with iso the exact isolation sum of the same seed (21 bits, before the
  isolation entry saturates it) and pT the tau's exact pT, so a
  ``TAU_ISO_REL`` of 128 allows an isolation sum equal to the tau pT.

.. list-table:: Tau (128 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``pt``
     - Exact pT, 0.25 GeV, saturated at 65535
   * - 16
     - ``pt_ovf``
     - The exact pT exceeded 65535
   * - 19:17
     - ``prongs``
     - Prong count, saturated at 7; 0 when there is no seed
   * - 21:20
     - ``mode``
     - Decay mode, from the exact prong count
   * - 22
     - ``isolated``
     - The tau passes the relative isolation
   * - 23
     - ``sat``
     - A member has ``sat`` set
   * - 39:24
     - ``photon_pt``
     - Photon pT, 0.25 GeV, saturated at 65535
   * - 40
     - ``photon_ovf``
     - The exact photon pT exceeded 65535
   * - 47:41
     - ``slot``
     - Candidate slot of the seed
   * - 59:48
     - ``eta``
     - Seed eta, signed, pi/2048
   * - 71:60
     - ``phi``
     - Seed phi, binary angle
   * - 87:72
     - ``iso``
     - Isolation sum of the seed, as the isolation entry carries it

A tau with no seed is all zero. An unlocked event, an empty record and an
event lost to a watchdog clear have no taus. The taus ride with the jets, so a
released record whose jets never reached the packer has no taus either.
Taus are local to the instance and are not passed along the chain.

Sums and cascade
================

Local sums
----------

The local candidate sums of an event are px = sum of candidate px, py = sum of
candidate py, and sum = sum of candidate weighted pT, over all 96 candidate
slots, exact. The local HT sums are those of the HT and MHT section. The local
track sums are the same three sums taken only over the candidate slots whose
``vertex`` bit is set (see Candidate), so over the charged candidates with
weight 128 and the claimed muons whose track passes the vertex window, whose
weighted pT is their pT. They are complete with the candidate sums.

The candidate and track sums have 25 bits signed for px and py and 24 bits
unsigned for the scalar sum, which hold eight chained instances of 96
full-scale candidates (8 x 96 x 16383 < 2^24). The track sums are a part of
the candidate sums and are bounded in the same way. The HT sums have 27 bits
signed for ``ht.px`` and ``ht.py`` and 26 bits unsigned for ``ht.sum``. A
jet's members are candidates of the event and no candidate is in two jets, so
the exact pT of the HT jets adds up to at most 96 x 16383 per instance. Their
\|px\| and \|py\| add up to at most 96 x 16385, because the rotation puts
every candidate's \|px\| and \|py\| within 2 counts of its pT (see
Candidate momentum). A factor scales them by at most 4095/1024 and the
rounding adds at most one count per jet. A local ``ht.sum`` is therefore at
most 96 x 16383 x 4095/1024 + 8, which is 6,289,544, and the magnitude of a
local ``ht.px`` or ``ht.py`` at most 96 x 16385 x 4095/1024 + 8, which is
6,290,311. Both are under 2^23, and eight chained instances stay under
2^26 = 67,108,864, so no HT sum can overflow along the chain.

Cascade merge
-------------

``CHAIN_POS`` k gives the instance's place in the chain, 0 for the head. Let C
be the cycle in which every local partial of an event is complete: read-out
start + 250. The candidate and track sums are complete at R + 212 and the HT
sums, which need the jets, at R + 250. The hop latency is h = 2. A partial is
one transfer with the three sets, and the rules below apply to the three sets
together: they are merged, held, discarded and forwarded as one.

* The head (k = 0) ignores ``cascade_i``. At C it drives ``cascade_o`` with its
  local sums for one cycle, two cycles later (at C + 2), and its merged sums
  equal its local sums.
* For k >= 1, the window of the event runs from C to its close at
  C + W + 3k, with W = ``CASCADE_WINDOW``, both cycles included. A partial
  whose event number equals that of an event whose window is open and that has
  not merged a partial yet is merged: each merged sum is local plus partial,
  and ``cascade_o`` carries them h = 2 cycles after the partial arrived. If
  no partial is merged by the close, ``cascade_o`` carries the local sums at
  close + 2 with ``incomplete`` set, and the record's ``incomplete`` flag is
  set.
* Any other partial is held if no partial is held, and discarded otherwise.
  At the next C of a locked event, a held partial that carries that event's number
  is merged as if it arrived then, and a held partial with another number is
  discarded. So a partial that arrives before its window opens is merged when
  it opens, and a late or mismatched partial is discarded at the next C at the
  latest. Every discarded partial is counted in ``CASCADE_DISCARDS``. At a C,
  the held partial is settled before a partial that arrives in the same cycle,
  which then finds the hold register free. If two open windows carry the
  partial's number, it merges into the older event. A held partial stays held
  across unlocked events and while the timer is stopped. A partial still held
  when the instance becomes the head is discarded at its next C of a locked
  event.
* The merged ``incomplete``, ``saturated``, ``trk_saturated`` and
  ``vtx_missing`` flags are the OR of the instance's own and the merged
  partial's flags. The instance's own ``vtx_missing`` is that of
  its record header. When no partial merges, the merged ``vtx_missing`` is the
  instance's own, and ``incomplete`` tells you that the upstream part is
  unknown.
* Each merged candidate or track sum that does not fit its width saturates at
  the largest value of its sign on its own. A candidate sum that saturates
  sets ``saturated`` and a track sum ``trk_saturated``. The merged HT sums are
  always local plus partial at their full width.
* An unlocked event has no window: it neither merges nor forwards, and its
  merged sums equal its local sums (zero).

Because every instance closes h + 1 cycles after the one before it, a partial
forwarded at an instance's close arrives in the next instance's window. The MET
must be ready before the sums beat leaves (see Schedule), which bounds W by
W + 3k <= 56. ``CASCADE_WINDOW`` accepts 0 to 35, which fits a chain of eight,
and the windows of two events then never overlap.

Missing transverse energy
=========================

The MET vector is (-px, -py) of the merged candidate sums, the MHT vector is
(-px, -py) of the merged HT sums, and the track MET vector is (-px, -py) of
the merged track sums. Each vector is taken at the full width of its merged
sums, which is 27 bits for the MHT components. The magnitude and angle of
each are formed by the same algorithm, given here for the MET. With
a = max(\|px\|, \|py\|) and
b = min(\|px\|, \|py\|):

* M = max(127 a + 24 b, 106 a + 74 b), computed with shifts and adds;
* mag = (M + 64) >> 7, saturated at 65535 with ``mag_ovf`` set.

Against the hypot H of the same integer sums, \|mag - H\| <= 0.0127 H + 1
wherever ``mag_ovf`` is clear, for every width of the sums. This is within the
aim of 2% plus 1 LSB.

The angle is a 12-bit binary angle of atan2(-py, -px), exact to this
algorithm:

#. X = -px and Y = -py. a = \|X\|, b = \|Y\|; if b > a, swap them and note the
   swap. If a = 0, the angle is 0.
#. s = 28 - bitlength(a); x = a << s, y = b << s, z = 0.
#. For i = 0 to 15: if y >= 0 then (x, y, z) = (x + (y >> i), y - (x >> i),
   z + A_i), else (x - (y >> i), y + (x >> i), z - A_i).
#. t = (z + 512) >> 10, then t = 1024 - t if swapped, t = 2048 - t if X < 0,
   t = -t if Y < 0, and the angle is t mod 4096.

The result is within 2 LSB of atan2.

Record format
=============

A record is 57 beats of 256 bits, in this order: a header beat, 48 candidate
beats, a sums beat, a status beat, two jet beats, an event-sums beat, an
isolation beat, a tau beat and a trailer beat. ``rec_tlast_o`` is set on
the trailer. Reserved bits are zero.

.. list-table:: Header beat (beat 0)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``event_num``
     - Event number, 0 when unlocked or empty
   * - 31:16
     - ``slot``
     - Slot count of the record's slot
   * - 32
     - ``locked``
     - The aligner was locked at this event's read-out
   * - 33
     - ``empty``
     - The pipeline did not deliver this slot's event; every other field except ``slot``, ``dropped_records``, ``chain_pos`` and ``version`` is zero
   * - 34
     - ``bank``
     - Settings bank used by the event
   * - 35
     - ``late_commit``
     - The bank switch named an earlier event number and applied here
   * - 36
     - ``vtx_missing``
     - The event used ``DEFAULT_Z0``
   * - 37
     - ``sync_error``
     - A sync at a phase other than 0 was seen since the previous record
   * - 47:40
     - ``dropped_records``
     - Records dropped whole since the previous record sent, saturating
   * - 50:48
     - ``chain_pos``
     - ``CHAIN_POS``
   * - 63:56
     - ``version``
     - Release version of the record format, major in [7:4] and minor in
       [3:0], ``0x17`` for 1.7
   * - 73:64
     - ``vtx_z0``
     - Vertex z0 used by the event

Candidate beat k (record beat 1 + k, k = 0 to 47) carries charged slot k in
bits 127:0 and, in bits 255:128, neutral slot k for k < 40 or muon slot k - 40
for k >= 40. Charged slot k holds the track of rank k, neutral slot k the
cluster of rank k, and muon slot m the muon of rank m. A slot with no object
is an empty candidate (all zero). An unlocked event has only empty candidates.
The record layout is the same in every build configuration: muon slot m is
always on beat 40 + m, and slots beyond a collection's cap are empty.

.. list-table:: Candidate (128 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``ctype``
     - 0 empty, 1 charged, 2 neutral, 3 muon
   * - 15:2
     - ``pt``
     - Weighted pT, 0.25 GeV
   * - 27:16
     - ``eta``
     - Signed, pi/2048
   * - 39:28
     - ``phi``
     - Binary angle
   * - 49:40
     - ``z0``
     - Signed, 0.25 mm; zero for neutrals and standalone muons
   * - 50
     - ``charge``
     - 1 for negative; zero for neutrals and standalone muons
   * - 58:51
     - ``weight``
     - Seven fraction bits
   * - 74:59
     - ``px``
     - Signed, 0.25 GeV
   * - 90:75
     - ``py``
     - Signed, 0.25 GeV
   * - 93:91
     - ``link``
     - Source link
   * - 98:94
     - ``index``
     - Position of the object in its frame
   * - 99
     - ``sat``
     - Saturated pT code kept at full scale
   * - 100
     - ``absorbed``
     - Neutral with zero residual and a linked track
   * - 101
     - ``claimed``
     - Charged slot whose track claimed a muon, or muon slot claimed by a track
   * - 115:102
     - ``pt_raw``
     - pT before weighting (the residual for a neutral)
   * - 116
     - ``vertex``
     - Charged candidate with weight 128, or claimed muon whose track passes
       the vertex window; the candidate enters the track sums
   * - 117
     - ``em``
     - Neutral whose cluster has ``em`` set, or charged candidate whose track
       linked to such a cluster

The fields of each kind of candidate are filled as follows. Fields not
named are zero.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Fields
   * - Charged
     - ``ctype`` 1; ``eta``, ``phi``, ``z0``, ``charge``, ``sat``, ``link`` and ``index`` of the track; ``pt_raw`` the track's pT; ``weight`` 0 or 128; ``vertex`` 1 when the weight is 128; ``em`` of the cluster the track linked to, 0 when it linked to none; ``pt``, ``px``, ``py`` weighted
   * - Claimed charged slot
     - ``ctype`` 0; ``claimed`` 1; ``link``, ``index`` and ``pt_raw`` of the track
   * - Neutral
     - ``ctype`` 2; ``eta``, ``phi``, ``sat``, ``link`` and ``index`` of the cluster; ``pt_raw`` the residual; ``absorbed``; ``em`` of the cluster; ``weight`` the pile-up weight; ``pt``, ``px``, ``py`` weighted
   * - Standalone muon
     - ``ctype`` 3; ``eta``, ``phi``, ``sat``, ``link``, ``index`` and ``pt_raw`` of the muon; ``weight`` 128; ``pt``, ``px``, ``py``
   * - Claimed muon
     - ``ctype`` 3; ``claimed`` 1; ``eta``, ``phi``, ``z0``, ``charge``, ``sat`` and ``pt_raw`` of the track; ``link`` and ``index`` of the muon; ``weight`` 128; ``vertex`` 1 when \|z0_t - z0_vertex\| <= ``PV_DZ`` for the track, as for a charged candidate; ``pt``, ``px``, ``py``

The sums beat packs two ``ym_sums_t`` values, each 74 bits with ``px`` in its
top 25 bits, ``py`` in the next 25 and ``sum`` in its low 24.

.. list-table:: Sums beat (beat 49)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 23:0
     - local ``sum``
     - Unsigned
   * - 48:24
     - local ``py``
     - Signed
   * - 73:49
     - local ``px``
     - Signed
   * - 97:74
     - merged ``sum``
     - Unsigned
   * - 122:98
     - merged ``py``
     - Signed
   * - 147:123
     - merged ``px``
     - Signed
   * - 163:148
     - ``mag``
     - MET magnitude, 0.25 GeV
   * - 175:164
     - ``angle``
     - MET angle, binary
   * - 176
     - ``mag_ovf``
     - Magnitude saturated
   * - 177
     - ``saturated``
     - The merged saturated flag: a candidate sum saturated here or in a
       partial merged up the chain
   * - 178
     - ``merged_partial``
     - An upstream partial was merged
   * - 179
     - ``incomplete``
     - The upstream partial was left out, or an instance lost its jets to an
       upset, here or up the chain
   * - 180
     - ``head``
     - ``CHAIN_POS`` is 0
   * - 181
     - ``sums_lost``
     - The record's sums never reached the packer, because a watchdog clear came after its release or an upset removed them; every other field of the beat is zero
   * - 182
     - ``chain_vtx_missing``
     - This instance or one up the chain whose partial was merged used
       ``DEFAULT_Z0`` for the event (the merged ``vtx_missing`` of Cascade
       merge)

.. list-table:: Status beat (beat 50)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 32l+7 : 32l
     - fault bits of link l
     - See below
   * - 32l+19 : 32l+8
     - received
     - Objects received, attributed to this event
   * - 32l+31 : 32l+20
     - dropped
     - Objects dropped, attributed to this event
   * - 192
     - ``vtx_missing``
     - As in the header
   * - 193
     - ``prev_truncated``
     - The last record sent before this one was cut

The fault bits of a link, from bit 0: ``crc``, ``short``, ``long``,
``timeout``, ``overcap``, ``rejected`` (skipped or stale number), ``silent``,
``incomplete``. They describe the link's contribution to this event and are
zero for a used contribution and for a disabled link.

Jet beat 51 carries jets 0 to 3 and jet beat 52 jets 4 to 7, jet j in bits
64(j mod 4) + 63 to 64(j mod 4) of its beat, in the order of the Jets
section. Both jet beats are zero in an empty record.

.. list-table:: Event-sums beat (beat 53)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 23:0
     - merged ``ht.sum``
     - HT, unsigned, saturated at 2^24 - 1
   * - 48:24
     - merged ``ht.py``
     - Signed, saturated at -2^24 and 2^24 - 1
   * - 73:49
     - merged ``ht.px``
     - Signed, saturated at -2^24 and 2^24 - 1
   * - 89:74
     - ``mht_mag``
     - MHT magnitude, 0.25 GeV
   * - 101:90
     - ``mht_angle``
     - MHT angle, binary
   * - 102
     - ``mht_ovf``
     - MHT magnitude saturated
   * - 103
     - ``ht_saturated``
     - One of the three merged HT fields of this record saturated
   * - 127:104
     - local ``ht.sum``
     - This instance's own HT, unsigned
   * - 151:128
     - merged ``trk.sum``
     - Track pT sum, unsigned
   * - 176:152
     - merged ``trk.py``
     - Signed
   * - 201:177
     - merged ``trk.px``
     - Signed
   * - 217:202
     - ``trkmet_mag``
     - Track MET magnitude, 0.25 GeV
   * - 229:218
     - ``trkmet_angle``
     - Track MET angle, binary
   * - 230
     - ``trkmet_ovf``
     - Track MET magnitude saturated
   * - 231
     - ``trk_saturated``
     - The merged track saturated flag: a track sum saturated here or in a
       partial merged up the chain
   * - 255:232
     - local ``trk.sum``
     - This instance's own track pT sum, unsigned

The merged HT fields are the merged HT sums, each saturated to its field on
its own, and ``mht_mag`` and ``mht_angle`` come from the merged HT sums before
this saturation. The local HT field never saturates, because a local
``ht.sum`` is under 2^23 (see Local sums). The event-sums beat is zero in an
empty record and in a record whose sums beat has ``sums_lost`` set. The
``incomplete`` and ``merged_partial`` flags of the sums beat cover the HT and
track sums too, because the three sets travel in one transfer.

The isolation beat (beat 54) carries the eight isolation entries of the
Isolation section, entry i in bits 32i + 31 to 32i: electrons in entries 0 to
2, photons in 3 to 5 and taus in 6 and 7. It is zero in an empty record, in an
unlocked event and in a record whose jet beats are zero because its jets never
reached the packer.

The tau beat (beat 55) carries the two taus of the Hadronic taus section, tau 0
(from isolation entry 6) in bits 127 to 0 and tau 1 (from entry 7) in bits 255
to 128. It is zero where the isolation beat is: in an empty record, in an
unlocked event and in a record whose jets never reached the packer.

.. list-table:: Trailer beat (beat 56)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``crc``
     - CRC-32 over the beats before the trailer that were sent
   * - 32
     - ``truncated``
     - The record was cut
   * - 38:33
     - ``beats_sent``
     - Number of beats before the trailer

The record CRC is zlib's ``crc32`` over the beats before the trailer, each
beat taken as 32 bytes with the least significant byte first.

Backpressure
------------

The block keeps four records. A record is assembled while the three before it
wait. The storage of the record of slot s is written from R + 160, and the
record of slot s + 4 writes the same storage from R + 4 x 64 + 160, which is
132 cycles after the release of slot s. A cut decided 124 cycles after the
release leaves the cut and its trailer inside that margin. A record of 57 beats
sent within 124 cycles of its release therefore allows 124 - 57 = 67 stall
cycles in a burst, and 64 - 57 = 7 stall cycles per slot in the long run. The
consumer may stall (hold ``rec_tready_i`` low while ``rec_tvalid_o`` is high)
for at most 7 cycles per slot in the long run and 67 cycles in a burst. No
record is cut while every record finishes within 124 cycles of its release
time. When the block needs the storage of a record that has not finished 124
cycles after its release time:

* a record that has started is cut: the beat on the bus stays until it is
  accepted, then a trailer with ``truncated`` set, the CRC of the beats sent and
  their number closes it;
* a record that has not started is dropped whole and counted in the next
  record's ``dropped_records`` and in ``RECORD_DROPS``.

The check is made in every cycle from 124 cycles after the release on, and
applies only once a later active slot that shares the record's storage (slot
s + 4, or s + 8 and so on when the slots between are not active) has started.
It applies from the cycle after the phase 0 of that slot, which in normal
operation is long before the 124 cycles have passed. A record whose trailer is already on the bus is not cut. At most one
record is dropped per cycle, and an overdue record whose storage is needed is
never started. A waiting record whose check applies in the cycle the previous
trailer is accepted is therefore dropped.

The fields of a record that depend on when it is sent (``sync_error``,
``dropped_records``, ``prev_truncated``) are taken in the cycle the record
starts: the cycle of its first offer on an idle bus, or the cycle the previous
trailer is accepted. A drop, or a ``slot_sync_i`` pulse at a phase other than
0, in the cycle before the start counts toward the record that starts, and one
in the start cycle counts toward the next.
An empty record has all-zero candidate, sums, jet, event-sums, isolation and tau beats, and its status
beat carries only ``prev_truncated``. A pending ``sync_error`` is kept for the next
record that is not empty.

Records are never reordered or duplicated. ``rec_tvalid_o`` stays high and the
beat stays stable until it is accepted.

Top-N records
=============

The top-N stream carries one record per active slot on ``topn_tdata_o``. A
top-N record lists the N = 16 candidates of the event with the highest
weighted ``pt``, taken from the record's own candidate slots, so the global
trigger can find each one in the main record by its slot. Ties go to the
lower candidate slot, and a candidate whose ``pt`` is 0 is never listed. The
record is 18 beats of 64 bits: a header, 16 entry beats in descending ``pt``
order with the unused entries all zero, and a trailer. ``topn_tlast_o`` is set
on the trailer.

.. list-table:: Top-N header (beat 0)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:0
     - ``event_num``
     - Event number, 0 when unlocked or empty
   * - 31:16
     - ``slot``
     - Slot count of the record's slot
   * - 32
     - ``locked``
     - As in the main record
   * - 33
     - ``empty``
     - The slot's list was not delivered, because the event was lost or an
       upset removed its token; every other field except ``slot``,
       ``dropped_records``, ``prev_truncated`` and ``version`` is zero
   * - 34
     - ``bank``
     - Settings bank used by the event
   * - 35
     - ``prev_truncated``
     - The top-N record sent before this one was cut
   * - 40:36
     - ``entries``
     - Number of entries listed, 0 to 16
   * - 55:48
     - ``dropped_records``
     - Top-N records dropped whole since the previous one sent, saturating
   * - 63:56
     - ``version``
     - As in the main record, ``0x17``

.. list-table:: Top-N entry (beats 1 to 16)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 13:0
     - ``pt``
     - Weighted pT of the candidate
   * - 25:14
     - ``eta``
     - As in the candidate
   * - 37:26
     - ``phi``
     - As in the candidate
   * - 47:38
     - ``z0``
     - As in the candidate
   * - 48
     - ``charge``
     - As in the candidate
   * - 50:49
     - ``ctype``
     - As in the candidate
   * - 51
     - ``vertex``
     - As in the candidate
   * - 52
     - ``em``
     - As in the candidate
   * - 53
     - ``sat``
     - As in the candidate
   * - 60:54
     - ``slot``
     - Candidate slot in the main record

.. list-table:: Top-N trailer (beat 17)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``crc``
     - CRC-32 over the beats before the trailer that were sent
   * - 32
     - ``truncated``
     - The record was cut
   * - 37:33
     - ``beats_sent``
     - Number of beats before the trailer, 17 for a whole record

The CRC is zlib's ``crc32`` over the header and entry beats sent, each beat
taken as eight bytes with the least significant byte first. Reserved bits are
zero.

The top-N record of slot s is released at slot start + L - 74, which is
R + 210, because its list is complete once the last candidate beat has left
the momentum rotation. Its first beat is offered at that release time if the
top-N record before it has been fully sent, otherwise in the cycle after that
record's trailer is accepted. The latency of the top-N stream is measured as
the cycle of that first offer with the bus idle. An unlocked event has a top-N
record with ``locked`` clear and no entries. A top-N record whose list was not
written at R + 208, because its event was lost to a watchdog clear or an upset
removed its token, is sent empty at its release time. ``dropped_records`` and
``prev_truncated`` are taken in the cycle the record starts, as for the main
record.

The block keeps two top-N lists. The list of slot s is held in buffer slot
count mod 2, and a watchdog clear does not change this. It is written at
R + 208, and the list of slot s + 2 overwrites it 126 cycles after the release
time of slot s. A top-N record that finishes within 126 cycles of its release
time is never cut, which allows 126 - 18 = 108 stall cycles in a burst and
64 - 18 = 46 stall cycles per slot in the long run. The check is made in every
cycle from 126 cycles after the release time on, and applies only once a
later active slot of the same parity (normally s + 2) has started, whether its
event is locked, unlocked or lost. As for the record, it applies from the cycle
after the phase 0 of that slot. When a record has not finished then:

* a top-N record that has started is cut: the beat on the bus stays until it
  is accepted, then a trailer with ``truncated`` set, the CRC of the beats sent
  and their number closes it;
* a top-N record that has not started is dropped whole and counted in the
  next top-N record's ``dropped_records`` and in ``TOPN_DROPS``.

A top-N record whose trailer is on the bus is not cut, and at most one top-N
record is dropped per cycle. A top-N record is never started once the check
applies to it, so a waiting one whose check applies in the cycle the previous
trailer is accepted is dropped. The beat on the bus at a cut is held in the
output register, so its list can be overwritten. Top-N records are never
reordered or duplicated, ``topn_tvalid_o`` stays high and the beat stable
until it is accepted, and ``topn_tvalid_o`` never drops within a record. The
two streams have their own backpressure, and a stall on one never delays the
other. Note that ``STATUS.busy`` waits for the top-N stream too, so you must
tie ``topn_tready_i`` high when you do not use the stream.

Registers
=========

The APB4 port has no wait states: ``pready_o`` is high in the access phase of
every transfer out of reset, except the one wait state of a transfer whose
setup phase fell in reset. A write with ``pstrb_i`` not all ones writes only
the enabled bytes, and a range check applies to the field's value after the
bytes are merged. Reserved bits of the written word are ignored by the range
check too, so a write with reserved bits set around an in-range field is
accepted and reads back as the field alone. A read returns the value that the
register, counter or table word held in the cycle of the transfer's setup
phase. A change made by the clock edge that ends that cycle is not seen, so a
read of ``SLOT_COUNT`` whose setup phase falls in phase 63 of slot n returns
n. For a transfer whose setup phase fell in reset, its wait state takes the
place of the setup phase (see Clock and reset). A write is checked and takes
effect in its access phase. A static write applies to the link words and
cascade partials of its access cycle and later ones. Note that a read of
``STATUS`` with its setup phase in the cycle before a static write's access
phase can still show ``busy`` set although the write is accepted. ``paddr_i[1:0]`` is ignored. An access to an
unmapped address reads zero and returns ``pslverr_o`` for a write. A write to
a read-only register returns ``pslverr_o`` and changes nothing. A read of a
write-only register returns zero without an error. Reserved bits read as zero
and are ignored on write. *Static* registers can be written only while
``CTRL.enable`` is clear and ``STATUS.busy`` is clear; otherwise the write
returns ``pslverr_o`` and changes nothing. A write whose value is outside the
stated range returns ``pslverr_o`` and changes nothing. *Banked* registers are
written to and read from the staging bank.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 16 8 8 60

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x594D0107
     - [31:16] block identifier 0x594D, [15:8] major and [7:0] minor release
       version (1.7)
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``enable``; always writable, effective at the next phase 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] ``running`` (timer), [1] ``locked``, [2] ``busy``, [3] ``active_bank``, [4] ``switch_pending``
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky: [0] ``sync_error``, [1] ``late_commit``, [2] ``record_cut``, [3] ``record_drop``, [4] ``cascade_incomplete``, [5] ``watchdog``, [6] ``topn_cut``, [7] ``topn_drop``
   * - 0x010
     - ``IRQ_MASK``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - Writing 1 to [0] clears every counter, not ``SLOT_COUNT``
   * - 0x020
     - ``LATENCY``
     - static
     - 384
     - [8:0] L, 352 to 508
   * - 0x024
     - ``LINK_ENABLE``
     - static
     - 0x3F
     - [5:0] one bit per link
   * - 0x028
     - ``LINK_ID``
     - static
     - 0x2C688
     - [3l+2:3l] id expected in link l's headers; the reset value gives link l the id l
   * - 0x02C
     - ``CHAIN_POS``
     - static
     - 0
     - [2:0] k
   * - 0x030
     - ``RELOCK``
     - static
     - 4
     - [7:0] slots, 1 to 255
   * - 0x034
     - ``TIMEOUT``
     - static
     - 16
     - [7:0] cycles, 1 to 255
   * - 0x038
     - ``SAT_POLICY``
     - static
     - 0
     - [5:0] per link: 1 drops saturated objects
   * - 0x03C
     - ``CASCADE_WINDOW``
     - static
     - 32
     - [5:0] W, 0 to 35
   * - 0x040
     - ``DEFAULT_Z0``
     - static
     - 0
     - [9:0] signed z0
   * - 0x050
     - ``SLOT_COUNT``
     - RO
     - 0
     - [15:0] current slot count; keeps its last value while the timer is
       stopped, reads its last value in the cycle of the pulse that starts the
       timer, and 0 from the next cycle
   * - 0x054
     - ``SYNC_ERRORS``
     - RO
     - 0
     - [15:0] saturating
   * - 0x058
     - ``RECORD_DROPS``
     - RO
     - 0
     - [15:0] saturating
   * - 0x05C
     - ``RECORD_CUTS``
     - RO
     - 0
     - [15:0] saturating
   * - 0x060
     - ``CASCADE_DISCARDS``
     - RO
     - 0
     - [15:0] saturating
   * - 0x064
     - ``WATCHDOG_COUNT``
     - RO
     - 0
     - [15:0] saturating
   * - 0x068
     - ``TOPN_CUTS``
     - RO
     - 0
     - [15:0] top-N records cut, saturating
   * - 0x06C
     - ``TOPN_DROPS``
     - RO
     - 0
     - [15:0] top-N records dropped whole, saturating
   * - 0x100
     - ``TRK_CUT``
     - banked
     - 0x7FF00000
     - [13:0] minimum pT, [18:16] minimum quality, [30:20] maximum abs eta (reset 0x7FF)
   * - 0x104
     - ``CLU_CUT``
     - banked
     - 0x7FF00000
     - As ``TRK_CUT``
   * - 0x108
     - ``MU_CUT``
     - banked
     - 0x7FF00000
     - As ``TRK_CUT``
   * - 0x10C
     - ``Z0_RANGE``
     - banked
     - 0x01FF0200
     - [9:0] ``z0_min``, [25:16] ``z0_max``, signed
   * - 0x110
     - ``LINK_DR2``
     - banked
     - 1024
     - [16:0]
   * - 0x114
     - ``ENERGY_MARGIN``
     - banked
     - 0x3FFF
     - [13:0]
   * - 0x118
     - ``MUON_DR2``
     - banked
     - 256
     - [16:0]
   * - 0x11C
     - ``PV_DZ``
     - banked
     - 40
     - [9:0] unsigned
   * - 0x120
     - ``CONE_DR2``
     - banked
     - 16384
     - [16:0]
   * - 0x124
     - ``MIN_DR2``
     - banked
     - 16
     - [16:0]
   * - 0x128
     - ``ZONE_ETA01``
     - banked
     - 0x07FF07FF
     - [10:0] zone bound 0, [26:16] zone bound 1
   * - 0x12C
     - ``ZONE_ETA2``
     - banked
     - 0x7FF
     - [10:0] zone bound 2
   * - 0x130
     - ``LOG_OFFSET``
     - banked
     - 0
     - [9:0]
   * - 0x134
     - ``JET_SEED_PT``
     - banked
     - 20
     - [13:0] minimum seed pT, 1 to 16383
   * - 0x138
     - ``JET_CONE_DR2``
     - banked
     - 65536
     - [17:0] cone dR2 bound, 1 to 261121
   * - 0x13C
     - ``HT_JET_PT``
     - banked
     - 120
     - [20:0] minimum calibrated jet pT for HT and MHT
   * - 0x140
     - ``COMMIT``
     - WO
     - 0
     - [15:0] event number E at which the staging bank becomes active; write it
       after every banked register and table word of the new setting, because
       banked registers lie on both sides of it and a pending switch refuses
       them
   * - 0x144
     - ``HT_JET_ETA``
     - banked
     - 2047
     - [10:0] maximum seed \|eta\| for HT and MHT
   * - 0x148
     - ``ISO_E_PT``
     - banked
     - 40
     - [13:0] minimum electron seed pT, 1 to 16383
   * - 0x14C
     - ``ISO_G_PT``
     - banked
     - 40
     - [13:0] minimum photon seed pT, 1 to 16383
   * - 0x150
     - ``ISO_TAU_PT``
     - banked
     - 60
     - [13:0] minimum tau seed pT, 1 to 16383
   * - 0x154
     - ``ISO_EG_CONE_DR2``
     - banked
     - 36864
     - [17:0] isolation cone bound of electrons and photons, 1 to 261121
   * - 0x158
     - ``ISO_EG_INNER_DR2``
     - banked
     - 64
     - [17:0] inner bound of electrons and photons, 0 to 261121
   * - 0x15C
     - ``ISO_TAU_CONE_DR2``
     - banked
     - 65536
     - [17:0] isolation cone bound of taus, 1 to 261121
   * - 0x160
     - ``ISO_TAU_INNER_DR2``
     - banked
     - 4096
     - [17:0] inner bound of taus, 0 to 261121
   * - 0x164
     - ``TAU_SIGNAL_DR2``
     - banked
     - 4096
     - [17:0] signal cone bound of hadronic taus, 1 to 261121
   * - 0x168
     - ``TAU_PI0_PT``
     - banked
     - 10
     - [13:0] minimum photon pT of decay mode 1, 1 to 16383
   * - 0x16C
     - ``TAU_ISO_REL``
     - banked
     - 32
     - [7:0] relative isolation bound of hadronic taus, 0 to 255, 128 is 1.0
   * - 0x170
     - ``JET_CAL_CTRL``
     - banked
     - 0x500
     - [0] ``JET_CAL_ENABLE``, [11:8] ``JET_CAL_SHIFT`` (every value is
       accepted)
   * - 0x400 + 64l + 4r
     - ``DROPS[l][r]``
     - RO
     - 0
     - [15:0] objects (or words, or slots) dropped on link l for reason r, saturating
   * - 0x800 + 4i
     - ``WTABLE[i]``
     - banked RAM
     - none
     - [8z+7:8z] weight of zone z at index i, i = 0 to 255
   * - 0xC00 + 4i
     - ``JET_CAL[i]``
     - banked RAM
     - none
     - Calibration factors of eta bin i / 16, i = 0 to 255: [11:0] pT bin
       2 (i mod 16), [27:16] pT bin 2 (i mod 16) + 1

After reset both banks hold the listed values, so no object fails a cut.

An ``IRQ_STATUS`` bit reads set within two cycles of its cause: the off-phase
sync (``sync_error``), the cut that takes a late switch (``late_commit``), the
cut or drop decision (``record_cut``, ``record_drop``, ``topn_cut``,
``topn_drop``), the sum tree token of
an event whose merged sums carry ``incomplete`` (``cascade_incomplete``), and
the clear cycle T (``watchdog``, set from the cycle after T). ``irq_o`` is high
in every cycle in which a bit is set in both ``IRQ_STATUS`` and ``IRQ_MASK``.

Settings banks
--------------

The banked registers, the weight table and the jet calibration table exist
twice. One bank is active and the other is staging. Each event carries the
bank it uses, and every part of the block reads that event's settings from
that bank, so an event never sees a mix of the two.

You write the staging bank and then write ``COMMIT`` with an event number E.
The switch is then pending. The first event whose read-out starts while the
switch is pending and whose number is at or after E (16-bit difference below
2^15) uses the staging bank, which becomes active. With that read-out starting
in cycle r, ``STATUS.active_bank`` reads the new bank from cycle r + 3. If that
event's number is not E, its header and ``IRQ_STATUS`` show ``late_commit``. A commit that
lands in the slot of event E before E's read-out starts therefore applies to E,
and one that lands after applies to the next event, flagged late. Unlocked
events use the active bank and never take a switch.

The switch stays pending up to and including the release time R of the
switching event's record, whether that record is then sent at once, delayed,
cut or dropped, and ``STATUS.switch_pending`` reads clear from cycle R + 1. A
write is refused when a switch is pending in either the setup or the access
phase of the transfer, so a write whose setup phase is in cycle R is refused.
While it is pending, a write to a banked register, to either table or to
``COMMIT`` returns ``pslverr_o`` and changes nothing. A read of a word of
either table is refused in the same way as a write and returns zero with
``pslverr_o``. Reads of the banked registers are never refused.

A table access never meets a calibration lookup. The jets of an event read
the calibration table of the event's own bank, which is the active bank from
that event's read-out on. The APB port reaches only the staging bank, and only
while no switch is pending. The event's bank becomes staging again only when a
later event takes a switch, and that switch stays pending until the later
event's record is released, which is after the last lookup of every earlier
event. The table of a bank is therefore never written while an event that uses
it is in flight, and a table access gets no wait state.

A ``COMMIT`` whose access phase falls in a cycle c in which ``STATUS.busy``
is clear, the cycle of the ``slot_sync_i`` pulse that starts the timer
included, completes without waiting for an event. The switch is pending in
cycle c + 1 only, and the staging bank is active from cycle c + 2. A banked
write whose setup phase is in cycle c + 1 is therefore refused, and one whose
setup phase is in cycle c + 2 or later goes to the new staging bank. Clearing
``CTRL.enable`` does not cancel a pending switch. The switch completes at
the release time of the switching event's record or, if no further event is read out, in
the first cycle in which ``STATUS.busy`` reads clear, and the staging bank is
active from the cycle after.

Counters
========

``DROPS[l][r]`` counts the objects of link l dropped for reason r, with these
exceptions: ``GARBAGE`` counts words, and ``SILENT`` counts slots. A counter is
incremented when the drop is decided: at the frame's end for a frame-level
fault, at the read-out for ``INCOMPLETE``, ``SKIPPED``, ``STALE`` and
``SILENT``, at decode for ``CUT``, ``RANGE`` and ``SATURATED``, and after
sorting for ``CAP``, and after a watchdog clear for the ``STALE`` objects of
lost events (see Accounting through a clear). Counters saturate at 65535 and
clear on ``COUNTER_CLEAR``. A clear discards only the value that a counter
holds in the cycle of its access phase, and every drop not in that value is
counted after the clear. An increment in the cycle of ``COUNTER_CLEAR`` is
therefore kept, and the counter then holds that increment. For every link,
the sum of the dropped fields of all records equals the sum of its counters
except ``GARBAGE`` and ``SILENT``, provided nothing saturated and no record was
dropped.

.. list-table:: Drop reasons
   :header-rows: 1

   * - r
     - Name
     - Decided in
   * - 0
     - ``CRC``
     - Frame receiver
   * - 1
     - ``SHORT``
     - Frame receiver
   * - 2
     - ``LONG``
     - Frame receiver
   * - 3
     - ``TIMEOUT``
     - Frame receiver
   * - 4
     - ``OVERCAP``
     - Frame receiver
   * - 5
     - ``SKIPPED``
     - Aligner, read-out
   * - 6
     - ``STALE``
     - Aligner, read-out; watchdog clear
   * - 7
     - ``DUPLICATE``
     - Aligner, header
   * - 8
     - ``WINDOW``
     - Aligner, header
   * - 9
     - ``INCOMPLETE``
     - Aligner, read-out and words after it
   * - 10
     - ``RANGE``
     - Decode
   * - 11
     - ``CUT``
     - Decode
   * - 12
     - ``SATURATED``
     - Decode
   * - 13
     - ``CAP``
     - Collection sort
   * - 14
     - ``GARBAGE``
     - Frame receiver (words)
   * - 15
     - ``SILENT``
     - Aligner, read-out (slots)

Watchdog
========

Every unit passes each event on with a token, one cycle wide, at a fixed
offset after the event's read-out start R. The watchdog predicts each of these
tokens from the read-outs that the slot timer starts and compares them, in
every cycle, with the tokens it sees. A missing token and a token where none is
predicted are both misses.

.. list-table:: Checked tokens
   :header-rows: 1

   * - Step
     - Token
     - Predicted cycle
   * - Aligner
     - event token at the end of the read-out cut
     - R + 2
   * - Decode
     - decoded event token
     - R + 36
   * - Collection store
     - first sorted track
     - R + 68
   * - Linker
     - first track result
     - R + 76
   * - Weights
     - first weighted candidate beat
     - R + 136
   * - Momentum rotation
     - first candidate beat with px and py
     - R + 160
   * - Jets
     - finished jets and HT sums of the event
     - R + 248
   * - Sum tree
     - merged sums of the event's slot
     - once, from C + 2 to close + 2 (see Cascade merge)
   * - MET
     - magnitudes and angles of the MET, MHT and track MET
     - 24 cycles after the sum tree's token
   * - Top-N packer
     - a top-N record that is not empty at its release time
     - R + 210
   * - Record packer
     - a record that is not empty at its release time
     - R + 284

The sum tree's token of an event is predicted once in the interval from C + 2
to close + 2, both included. It comes two cycles after the merge of a partial,
or at close + 2 when no partial merges. For the head, and for an unlocked
event, it comes at C + 2. A sum tree token is a miss when no event whose
interval contains the cycle carries its slot, or when that event has had its
token already, and close + 2 passing without one is a miss too. The packer's
token refers to the release time (slot start + L), whether or not the bus is
free then.

Clear
-----

A miss takes effect in the first cycle after it in which the phase is 0 or the
timer is stopped. That cycle is the clear, T. In cycle T:

* ``IRQ_STATUS.watchdog`` is set and ``WATCHDOG_COUNT`` is incremented once,
  however many misses were seen since the last clear;
* every event whose read-out started at T - 2 or earlier, whose record has
  not been released by T and that was not lost to an earlier clear is *lost*,
  together with its tokens and data words wherever they are in the pipeline
  (an event is lost at most once);
* the sum tree and the MET unit drop every event they hold, including events
  whose records were released at or before T;
* a read-out that started before T - 1 and is still in progress is abandoned,
  and one that starts at T - 1 or later is processed normally;
* tokens are not checked, and from T on only the tokens of read-outs started at
  T - 1 or later are predicted, so a clear never causes the next one.

Every other piece of the pipeline's control state (valid flags, token and
stream pipelines, buffer selects, sequencers) returns to its idle value. The
slot timer, the aligner's lock and expected number, the frames waiting in the
link buffers, both settings banks with their tables, a pending switch, the
static registers, the counters and ``IRQ_STATUS`` are kept. Link words and
cascade partials that arrive in cycle T are taken as in any other cycle. A
cascade partial held by the sum tree stays held and is settled by the hold
rule, and a partial already merged into a lost event is lost with it.

The slot of a lost event still gets exactly one record, at its release time,
and that record is empty. A lost event sends no cascade partial after T, and a
partial that arrives later for it is held or discarded like any other. Records
released at or before T are not emptied by the clear, and the backpressure
rules (cut and drop) apply to them as before. If the sums of such a record had
not reached the packer by T (a MET that arrives in cycle T has), its sums
beat is all zero except ``sums_lost``.
If the jets of a released record never reached the packer, because an upset
removed their token, both of its jet beats, its isolation beat and its tau beat
are zero.
The first event read out at T - 1 or later is processed normally, and its
record is released P - 1 to P + 62 cycles after T. A spurious token can make
the unit that receives it work on whatever its inputs hold until the clear,
but it touches no record released before T and loses no event that the clear
does not lose.

A switch whose switching event is lost completes when that event's empty record
is released, as for any other switching event.

The top-N stream keeps its own loss point, because its records leave 74
cycles ahead of the main records. The clear frees the top-N list of every
lost event whose top-N release time is after T, and that event's top-N record
is empty. The top-N sorter is emptied and takes no candidate beat until the next
event token (a token in cycle T is discarded). A top-N record whose release
time is at or before T stands and is sent unchanged, even when its event is
lost and its main record is empty, and the backpressure rules apply to it as
before. So an event can have a full top-N record and an empty main record, but
never the reverse. Note that an event whose read-out started at T - 1 or later
is processed normally in both streams.

Accounting through a clear
--------------------------

The objects of a lost event are dropped with reason ``STALE``, except those
already dropped for another reason: the objects that the event's status
counted as dropped at its read-out (a frame fault, an incomplete, over-cap,
skipped, stale or rejected contribution, late objects carried in) and the
objects dropped at decode or by the cap at or before T keep their own reason
and are not counted again. ``DROPS[l][STALE]`` is incremented by the number of
the remaining objects of link l three cycles after T, once the decode and cap
reports of cycle T are in. A ``COUNTER_CLEAR`` written after T and before that
increment does not discard it, as for any drop (see Counters). The number of
objects of link l in lost events (their ``received`` counts, including objects
carried into them) is added to both ``received`` and ``dropped`` of link l in
the status of the next event whose read-out starts at T or later, so the
dropped fields of all records still add up to the counters. An event read out at T - 1 is
processed normally but does not take these objects, because its status is
formed in cycle T.

A clear while the block is disabled follows the same rules. Clearing
``CTRL.enable`` while a clear is pending does not cancel it: the timer runs
while the block is busy, so the clear comes at the next phase 0, and if the
timer has stopped, in the next cycle. When no event is read out after the
clear, the lost objects are added to the next event read out after the block
is enabled again.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB write of a banked register while the pipeline reads the active bank
     - No conflict: the write goes to the staging bank
   * - APB write to a bank while a switch is pending
     - Refused with ``pslverr_o``
   * - APB read of a weight or calibration table word while a switch is pending
     - Refused with ``pslverr_o``, and the read data is zero
   * - APB access to a calibration table word while the jets of an event look up the table
     - Cannot happen, because the lookups read the event's own bank, which the
       APB port reaches only after a later switch has completed (see Settings
       banks)
   * - ``COMMIT`` for event E landing in E's slot
     - Applies to E if written before E's read-out starts, else to the next event with ``late_commit``
   * - ``COMMIT`` for an event that never arrives (relock, wrap)
     - Applies to the first event at or after E; the comparison is modulo 2^16
   * - ``slot_sync_i`` during a slot
     - Flagged and counted, timer unchanged
   * - ``CTRL.enable`` cleared in mid-slot
     - The current slot stays active; later slots are not
   * - Static register write while busy
     - Refused with ``pslverr_o``
   * - Banked write with its setup phase in the cycle after a ``COMMIT`` taken while ``STATUS.busy`` is clear
     - Refused with ``pslverr_o``, because the switch is pending in that cycle
   * - ``COUNTER_CLEAR`` in the cycle a counter increments
     - The counter reads the increment afterwards, so no drop goes uncounted
   * - A watchdog miss while ``CTRL.enable`` is being cleared
     - The clear comes at the next phase 0, or in the next cycle if the timer has stopped
   * - A watchdog miss in the cycle of a clear
     - Not checked; tokens in cycle T are discarded
   * - ``IRQ_STATUS`` write-one-to-clear in the cycle the same bit is set
     - The bit stays set
   * - Two headers of one link in one window
     - The first is the link's frame, the second is a duplicate
   * - Cascade partial and the window's close in one cycle
     - The partial is inside the window
   * - Watchdog clear while a top-N record is on the bus or queued
     - The top-N record finishes unchanged, because its release time is before
       the clear
   * - Top-N release time and a clear in one cycle
     - The top-N record stands, as any record released at or before T
   * - Stalls on the record port and on the top-N port
     - Independent: each stream has its own budget and its own cut and drop

Schedule
========

Offsets are cycles after the read-out start R = slot start + D of event s.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles after R
   * - Link buffer read, word i of every link
     - i, for i = 0 to 31
   * - Decoded objects
     - 4 + i
   * - Collections sorted
     - by 47
   * - Clusters and muons loaded into the linker (two clusters and one muon per cycle)
     - 48 to 67
   * - Tracks streamed, rank j
     - 68 + j, j = 0 to 47
   * - Linker result of track j
     - 76 + j
   * - Neutral residuals and muons complete
     - 124
   * - Candidate beat k entering the momentum rotation
     - 136 + k
   * - Candidate beat k with px and py
     - 160 + k
   * - Candidate sums complete
     - 212
   * - Jet loop, seed j
     - 184 + 6j, j = 0 to 7
   * - Isolation seeds taken from candidate beat k
     - 136 + k
   * - Isolation request i through the jets' distance units
     - 188 + i for i = 0 to 4, 189 + i for i = 5 to 7
   * - Tau request t through the jets' distance units, all members (pT, prong count)
     - 197 + t for t = 0 and 1
   * - Tau request t through the jets' distance units, photon members (photon pT)
     - 200 + t for t = 0 and 1
   * - Sum of jet j out of the member trees
     - 212 + j for j = 0 to 3, 218 + 6(j - 4) for j = 4 to 7
   * - Calibration table read for jet j
     - one cycle after the sum of jet j
   * - Calibrated jet j complete
     - six cycles after the sum of jet j
   * - Jet sort
     - 242 to 244
   * - HT jet selection and HT sums
     - 242 to 245
   * - Jets, isolation sums, taus and local HT sums complete
     - 248
   * - Every local partial complete (C)
     - 250
   * - Cascade window close
     - C, or C + W + 3k for k >= 1
   * - MET vector enters the magnitude and angle pipeline
     - sum tree token, at most close + 2
   * - MHT vector enters the same pipeline
     - one cycle later
   * - Track MET vector enters the same pipeline
     - two cycles after the MET vector
   * - MET, MHT and track MET complete, together in one cycle
     - sum tree token + 24, at most close + 26 and at most 332
   * - Top-N list complete
     - 208
   * - Top-N record released
     - 210
   * - Record released
     - P = 284
   * - Sums beat offered, earliest
     - 333
   * - Jet beats offered, earliest
     - 335 and 336
   * - Event-sums beat offered, earliest
     - 337
   * - Isolation beat offered, earliest
     - 338
   * - Tau beat offered, earliest
     - 339

Every resource is free for the next event 64 cycles after it took the last
one, or within its own reuse interval:

.. list-table::
   :header-rows: 1

   * - Resource
     - Holds event s (after R)
     - Reuse interval
   * - Link buffer region
     - from the first header of the slot (R - D) to 31
     - 256
   * - Decode lanes
     - 0 to 35
     - 64
   * - Collection bank (ping-pong)
     - 4 to 115
     - 128
   * - Sorter
     - 36 to 47
     - 64
   * - Linker cluster and muon shadows
     - 48 to 67
     - 64
   * - Linker working units
     - 68 to 124
     - 64
   * - Candidate buffer (double)
     - 76 to 183
     - 128
   * - Neutral weight accumulators
     - 76 to 135
     - 64
   * - Momentum rotation lanes
     - 136 to 207
     - 64
   * - Sum accumulators
     - 160 to 212
     - 64
   * - Candidate and track sums waiting for C
     - 212 to 250
     - 64
   * - Jet capture (double)
     - 136 to 247
     - 128
   * - Jet loop (claim mask, seed select, distance units)
     - 184 to 231
     - 64
   * - Isolation seed set
     - 136 to 200
     - 64
   * - Tau settings (loop copy)
     - 184 to 247
     - 64
   * - Calibration bank, ``JET_CAL_ENABLE`` and ``JET_CAL_SHIFT`` (loop copy)
     - 184 to 247
     - 64
   * - Jet member sums, sort and HT sums
     - 208 to 248
     - 64
   * - Calibration pipeline
     - 212 to 241
     - 64
   * - Calibrated jets
     - 218 to 247
     - 64
   * - Cascade window and merged sums
     - 250 to 310
     - 64
   * - Record storage slot
     - 160 to 284 + 124
     - 256
   * - Top-N sorter
     - 160 to 208
     - 64
   * - Top-N list (two buffers)
     - 208 to 210 + 126
     - 128

The isolation seed set is read by the last tau request in R + 200, the cycle
at whose end the next event's first seed is written, so that read still sees
event s. The tau settings are copied when the jet loop starts and held until
the taus are final, because the next event's settings reach the jet unit with
its weight token at R + 200. The calibration settings are copied and held in
the same way, for the same reason, and jet 7 reads them last at R + 238, when
it picks its factor.
