=====================
yurt-met design guide
=====================

yurt-met is a fixed-latency pipeline that turns one event per 64-cycle slot
into one 57-beat record. Six link receivers parse frames into a buffer that
holds four slots per link. At a programmable delay after each slot starts, the
aligner reads the slot's frames out as one event and sends it down a static
pipeline: object decode, collection sort, particle-flow linking, pile-up
weighting, momentum rotation, calibrated jets and their HT, local sums,
cascade merge, and the MET and MHT. The record packer releases the event's
record L cycles after its slot started. Every unit works on a fixed offset
from the read-out, so no unit waits on another and there are no handshakes
inside the pipeline. An event travels as an *event
token* (``ym_token_t``) that carries its number, slot, settings bank, vertex
and per-link status beside the data streams. The control unit owns the slot
timer, the registers, the two settings banks and the counters. The ports,
registers and the numbers of the algorithms are in the interface
specification. This guide describes how the RTL is built.

Block diagram
=============

The control unit drives the schedule (``ym_sched_t``), the static settings and
both settings banks into the units, and collects the drop reports of the
aligner, the decoder and the collection store. Those connections are left out
of the drawing.

::

     link_*_i[5:0]                                    APB     slot_sync_i
          |                                             |          |
   +------v------+  ym_rx_t   +----------------+   +----v----------v----+
   | ym_link_rx  |----------->| ym_event_align |   | ym_ctrl            |
   | (six)       |  per link  | link buffers   |   | timer, registers,  |
   +-------------+            +-------+--------+   | banks, counters    |
                                      |            +--------------------+
                                      | raw lanes, token
                              +-------v--------+
                              | ym_unpack      |
                              +-------+--------+
                                      | object lanes, token
                              +-------v--------+
                              | ym_obj_store   |  ym_bitonic_sorter (3)
                              +-------+--------+
                                      | clusters, muons, tracks by rank
                              +-------v--------+
                              | ym_pf_link     |
                              +-------+--------+
                                      | track results, neutrals, muons
                              +-------v--------+
                              | ym_pu_weight   |  weight tables (2)
                              +-------+--------+
                                      | candidate beats, token
                              +-------v--------+
                              | ym_cordic_xy   |
                              +---+--------+---+
                                  |        | candidate beats, token
                cascade_i    +----v-----+  |
                ------------>| ym_sum_  |  |
                <------------| tree     |  |
                cascade_o    +----+-----+  |
                                  | merge  |
                             +----v-----+  |
                             | ym_met_  |  |
                             | mag      |  |
                             +----+-----+  |
                                  | MET    |
                             +----v--------v--+
                             | ym_out_pack    |------> rec_*
                             +----------------+

The buses between the units are packed structs of ``rtl/ym_pkg.sv``.

.. list-table:: Internal buses
   :header-rows: 1
   :widths: 22 20 58

   * - Bus
     - Type
     - Contents
   * - Receiver report
     - ``ym_rx_t``
     - One parsed word per cycle and link: header, object with its index, or
       frame end with its fault bits, or a garbage word
   * - Raw lanes
     - ``ym_raw_lane_t``
     - Word i of each link's frame at R + 2 + i, valid only for a used
       contribution
   * - Event token
     - ``ym_token_t``
     - Event number, slot, lock, bank, late commit, vertex and the status of
       each link. Every unit delays it by its own latency
   * - Object lanes
     - ``ym_obj_lane_t``
     - Decoded objects of links 0 to 4 that passed the cuts
   * - Track result
     - ``ym_trk_res_t``
     - One track per cycle with its rank, linked cluster and claimed muon,
       with the track's dR2 to each cluster beside it
   * - Neutrals and muons
     - ``ym_neutral_t``, ``ym_muon_t``
     - Residual, absorbed flag and claim of each cluster and muon, in one
       cycle after the last track
   * - Candidate beat
     - ``ym_cand_beat_t``
     - Two ``ym_cand_t`` candidates in the layout of the record
   * - Jets
     - ``ym_jets_t``
     - The eight record jets of one event with their calibrated pT, px and
       py, the HT sums, the isolation entries and the taus
   * - Calibration table port
     - ``ym_jtab_word_t``
     - One APB access to a calibration table word, from the control unit to
       the jet unit, with the read data in the next cycle
   * - Merge report
     - ``ym_merge_t``
     - Local and merged sums of one event and its cascade flags
   * - MET
     - ``ym_met_t``
     - The merge report with the magnitude and angle added

Clock and reset
===============

The block has one clock, ``clk``, constrained at 384 MHz in
``syn/ym_top.sdc``. There are no clock gates and no other clock domain.

``rst_ni`` is asserted asynchronously and released through ``ym_reset_sync``,
two flops whose output is the reset of all units. The SDC times only the
release of ``rst_ni`` into the first of those flops. The synchronized reset
also drives ``pready_o`` and every link receiver's ``tready`` directly, so APB
is ready and link words are taken from the first cycle out of reset. The one
exception is a transfer whose setup phase fell in reset, which gets one wait
state so that its access phase still starts from a decoded setup.

Every control register (valids, counters, state, pointers) has an asynchronous
reset. Data registers are not reset, and most load only with a valid, so
nothing downstream may depend on a data register that has not been written.
The weight tables, the jet calibration tables and the record storage are RAMs
and are not reset. The four-state simulator runs of the unit tests start all
registers at X to catch a read of such a value. A calibration lookup enables
its table only for a formed jet of an event with ``JET_CAL_ENABLE`` set, so
with calibration off the jet unit never reads an unwritten table (DR-33).

Static schedule
===============

Read-out and release
--------------------

The slot timer in ``ym_ctrl_timer`` counts the phase (0 to 63) and the slot
count, and keeps a history of which of the last eight slots were active. With
D = L - 284, the aligner starts the read-out of slot s at slot start + D and
the record packer releases it at slot start + L. D mod 64 is the read-out
phase and D / 64 (1 to 3) selects the history bit that decides it. L mod 64 is
the release phase and L / 64 (5 to 7) selects its bit in the same history.
Because P is not a whole number of slots, the two pulses fall on different
phases. Both pulses are registered one cycle ahead, so they leave the timer
as plain flops.

Every step after the read-out start R happens at a fixed offset. The offsets
are constants of ``ym_pkg`` (``OffAlignOut``, ``OffUnpackOut`` and so on) and
each unit derives its internal timing from them. The interface specification,
section Schedule, lists the offsets, and the unit sections below give the
stages inside each unit.

Why P = 284
-----------

P, the depth from read-out to release, is set by the MET. The cascade carries
the candidate sums and the HT sums in one transfer, and the HT sums need the
jets, which are complete at R + 248. Every local partial is therefore loaded
at C = R + 250. In the worst case (chain position 7 with a window of 35), the
window closes at C + 56 = R + 306, the report reaches the MET unit at R + 308,
and the MET, MHT and track MET leave it together 24 cycles later, at
R + 332. The sums beat is record beat 49, so P + 49 must be later than that,
which needs P of at least 284. It is also the largest depth for which
the legal latency range (P + 68 to P + 224) still contains 352, so
``LATENCY`` keeps nine bits (DR-18).

Resources held longer than a slot
---------------------------------

A unit that finishes with an event within 64 cycles of taking it simply takes
the next one. Where an event stays longer, the unit keeps more than one copy,
as the hold table in the interface specification, section Schedule, requires.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Resource
     - Copies
     - Where
   * - Link buffer regions
     - 4 per link
     - ``ym_align_link``, region = slot count mod 4
   * - Collection banks
     - 2 (ping-pong)
     - ``ym_obj_store``
   * - Linker cluster and muon units
     - 2 (shadow and working)
     - ``ym_pf_link``
   * - Track ranks of the stream
     - 2 (sorter output and stream copy)
     - ``ym_obj_store``, tracks only
   * - Candidate buffer
     - 2 halves
     - ``ym_pu_cand_buf``
   * - Cascade contexts
     - 2
     - ``ym_sum_tree``
   * - Record storage, sums, jets and event fields
     - 4 (by storage label)
     - ``ym_out_pack``

Units
=====

The units are described in pipeline order. Latencies are given for the full
configuration. In the reduced configuration the streams are shorter but each
offset stays the same.

ym_link_rx
----------

One receiver per link parses AXI4-Stream words into frames. It holds the
parser state (hunt, object or trailer), the object index and count, the gap
timer and the running CRC of the frame. ``tready`` is the synchronized reset
itself, high from the cycle the block leaves reset, so no word is refused.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - 1
     - Register the port word, ``tlast`` and ``tuser``
   * - 2
     - Decode the header, check the CRC, decide the outcome and register the
       report (``ym_rx_t``)

The latency from the port to the report is ``RxLatency`` = 2 cycles, and the
aligner delays the schedule fields by the same amount so that a word is judged
against the phase at which it reached the port. The CRC is ``ym_crc32``, which
folds a 64-bit word into the state in one cycle. Its next-state matrix is
computed at elaboration and each output bit is a flat XOR tree, because a
bit-serial loop synthesizes to about 80 XOR levels. A frame whose count is
over the link cap is parsed to its end like any other, and its over-cap flag
overrides the other outcomes. A disabled link clears the parser and reports
nothing. There is no storage.

The assertions check that an object word carries no other report, that a
header is never garbage, that a frame ends with one outcome, that only
receiver faults are reported and only with an outcome or a header, that the
over-cap flag of a header follows its count, that the object index stays
within the count and that a disabled link stays quiet.

ym_event_align
--------------

The aligner holds the frames of four slots per link and turns the frames of
one slot into an event. Each link has its own ``ym_align_link``, which holds
the link buffer, the state of the four regions (accepted, event number,
objects received, done, fault bits), the frame in progress and the count of
objects owed to the next read-out. The shared part holds the lock, the
expected event number and the relock count, and decides each contribution.

A header is accepted as the link's frame for the slot if it arrives in phases
0 to 31 of an active slot and its region has no frame yet. Later headers in
the window are duplicates and out-of-window headers are ``WINDOW`` drops. The
objects of an accepted frame are written to the buffer at
region x cap + index. A region is cleared at the start of its slot.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - R
     - Read word 0 of each buffer, look at each link's region (accepted,
       number), compare the numbers with the expected number, with the
       pending switch and with each other, and register the comparisons and
       whether the frame in progress will be the region's own at the cut
   * - R + 1
     - Cut the region, taking the word that arrives in this cycle into
       account, and decide lock, relock, used links and the bank switch
   * - R + 2
     - Token out, and raw lane word i at R + 2 + i
   * - R + 3
     - Read-out drop reports (``SILENT``, ``INCOMPLETE``, ``SKIPPED``,
       ``STALE``)

The cut comes one cycle after the read-out start because the receiver reports
lag the port by two cycles. The word reported in that cycle reached the port
before the read-out and so still belongs to the event. The expected number is
kept as an offset from the slot count, so it advances in slots without a
read-out. Majority voting uses a 6 x 6 equality matrix registered at R, so the
vote at R + 1 is a few adders and comparators. Each link also registers at R
whether its frame in progress is the cut region's own in the cut cycle, with
the region clear of that cycle taken from the slot fields one stage earlier.
The word that arrives with the cut then reaches the vote through a few gates,
and no slot field is compared in the cut cycle. A relock needs the winning
group to have more links than the expected number. That holds exactly when
any candidate's group has more, so the relock test runs beside the pick of the
winner instead of after it. The lane registers of each
link are loaded whatever the vote, and the registered use decision gates them
as they leave, because the vote in front of the lane registers missed the
clock.

Each link buffer is a ``ym_ram_1r1w`` of 4 x cap words of 64 bits. Links 0 to
3 use the 128 x 64 register-file macro. The muon and vertex buffers are small
enough for flops. The RAM returns the old word when it is written and read at
the same address in one cycle. That happens when a frame completes in the last
cycle before the read-out, because its last object is written in the first
read cycle, so the link keeps that object in a forwarding register.

Objects that arrive after their read-out, or in a duplicate or out-of-window
frame, are counted as received and dropped and added to the next read-out's
status. Only a cut clears that count. A disabled link abandons its frame in
progress and keeps the count, so the objects it received before the disable
reach the next read-out with its fault bits zero. Each link has two drop
report ports. The first carries frame faults and per-word drops. The second
carries read-out reports and garbage words, and holds a garbage word back for
one cycle when both meet.

A watchdog clear (``pipe_clear_i``) in cycle T abandons a read-out that
started at T - 2 or earlier. Its reads stop and no lane follows T, but its
token and read-out reports, which were decided at its cut before T, still
leave. A read-out that started at T - 1 has its cut in T and runs on, as does
one that starts at T. The lock, the expected number, the buffers and the
frames not yet read out are kept. The control unit drives ``clear_carry_i``
with the objects of the lost events, and the aligner adds it to ``received``
and ``dropped`` of every link, enabled or not, in the token formed at each
cut, saturating at 4095. Each link forms both sums for either value of the
word that arrives with the cut, and that word only selects one. The token
register holds the link's remaining count in ``dropped``, and the registered
use decision replaces it with ``received`` for an unused link as the token
leaves, so the vote never sits in front of the 72 ``dropped`` bits.

The assertions check the token's timing against the read-out, that lanes are
valid only inside the read window, only for used contributions and never
after an abandoned read-out, that dropped is at most received, that one
header is accepted per region and window, that no buffer write hits the region
being read, and that a switch or late commit comes only with a locked token.

ym_unpack
---------

The decoder checks the objects of the used contributions lane by lane. It
latches the cut settings of the token's bank and the static ``SAT_POLICY`` and
``DEFAULT_Z0`` when the token arrives, and holds the token for the length of
the event.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - R + 2
     - Token in, with vertex word 0 on lane 5
   * - R + 3 + i
     - Register raw word i, decode the fields and find the first drop reason
   * - R + 4 + i
     - Object out on lanes 0 to 4, or a drop report for its link
   * - R + 36
     - Token out, with the decode drops of each link added to its dropped
       count (saturating at 4095)

The vertex is taken from word 0 of link 5, which arrives with the token, so
the token leaves with ``vtx_z0`` and ``vtx_missing`` already set. There is no
storage beyond the pipeline registers and the per-link drop counts of the
event.

Bit 52 of a cluster word (links 2 and 3) is the ``em`` flag of the
calorimeter clustering, and the decoder copies it into ``obj.em``. The bit is
ignored on tracks, muons and the vertex, whose ``obj.em`` is 0. No cut reads
it.

A clear discards the token and words that arrive in its cycle, returns the
step count, the word valid bits and the drop counts to their reset values, and
holds back the objects, drop reports and token that would leave in the next
cycle. Words are taken only with their token and in the 31 cycles
after it, so the words of a discarded token are ignored. The last decode drop
report of a lost event is therefore seen in the cycle of the clear at the
latest.

The assertions check that words arrive on schedule with the right index, that
tokens are a slot apart and leave 34 cycles after they arrive unless a clear
came in between, that the unit is idle in the cycle after a clear, that no
object is both kept and dropped, and that only clusters carry ``em``.

ym_obj_store and ym_bitonic_sorter
----------------------------------

The collection store fills one bank per collection with the decoded objects,
sorts the bank when the token arrives and streams the objects in rank order.
Objects are written at 32 x (link - first link) + index, with the link cap in
place of 32, so the slot number is the tie-break key of the specification.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - R + 4 to R + 35
     - Write objects into the filling bank and set their valid bits
   * - R + 36
     - Token in. The bank enters the sorter and the other bank starts filling
       with the next event
   * - R + 47
     - Tracks and clusters sorted (64 entries, 11 stages). Muons are sorted at
       R + 41 (16 entries, 5 stages)
   * - R + 47
     - Read the first two clusters and the first muon, with their ranks taken
       straight from the sorter output
   * - R + 48, R + 49
     - Count the objects at or beyond each cap per link, in groups of eight
       and then in total, and add them to the token as ``CAP`` drops
   * - R + 48 to R + 67
     - Stream two clusters and one muon per cycle to the linker
   * - R + 68 to R + 115
     - Stream one track per cycle, token with the first track

``ym_bitonic_sorter`` is a full bitonic network with a register after every
two compare layers. A 64-entry sort has 21 layers, so one stage holds a single
layer. The registers are counted back from the last layer, which puts that
stage first, where the bank select and the valid gating of the sorter input
sit. Three layers per stage do not fit the 2604 ps clock. The key is {valid,
pT, inverted slot}, so the hardest valid object comes first and a tie goes to
the lower slot. Its stage registers load only with a valid set, to save power
between events.

Keys are compared with ``ym_pkg::compare_tree``, a tree of greater and equal
pairs whose depth grows with the log of the key width. A compare that is left
to synthesis ripples through the key, and two layers then no longer fit a
stage. The key is zero-extended to ``CompareW`` (32 bits), and the constant
top bits fold away in synthesis. Elaboration fails if ``KeyW`` is wider than
``CompareW``.

The banks are flop arrays inside ``ym_obj_store`` and use no RAM wrapper,
because the sorter reads all 64 entries in parallel and the stream reads two
arbitrary entries per cycle. Each entry holds 54 bits, ``em`` included (link
and index follow from the slot). Only the cluster stream reads ``em`` out,
which leaves the bit without a load in the track and muon banks.

The track stream runs from R + 68 to R + 115, which is past the next event's
sort at R + 111. The track ranks are therefore copied out of the sorter into a
second register at the sort, and loaded into the stream register just before
the stream starts. The cluster and muon streams end before the next sort and
use the sorter output in place. The 64-entry cluster sort ends in the cycle of
the first cluster read, so that read takes its ranks from the sorter output and
the stream register loads the rest.

A watchdog clear (``pipe_clear_i``) discards the token and the objects of the
clear cycle, empties both banks, and resets the bank select, the step counter,
the sorter's valid stages, the streams, the cap counts and the output
registers. Nothing of an event that was in the store appears after the clear,
and the next event runs exactly as after a reset. Objects must be followed by
their token within 32 cycles of the first one (``OffUnpackToken -
OffUnpackOut``). When the token does not come, the filling bank is emptied, so
that the objects of an abandoned read-out, which can still arrive after a
clear, never join the next event.

The assertions check that objects come from the right lane with an index
within the link cap, that tracks and muons arrive with ``em`` clear, that no
object is written into the bank that is streaming, that the sort finished
before the stream starts, that cap drops reach the token before it leaves, and
that tokens are a slot apart. ``ym_bitonic_sorter`` checks its latency and
that each output set is sorted. Elaboration fails if a sort size does not
match the links of its collection, a cap does not fit, or a sort ends too late
for its stream or for the cap drops to reach the token.

ym_pf_link
----------

The linker links tracks to clusters and lets tracks claim muons. It holds two
copies of each cluster unit and muon unit. The shadow copy loads two clusters
and one muon per cycle from R + 48 to R + 67 while the working copy still
serves the previous event's tracks. All units swap to the shadow in the cycle
of the first track. This is the fix for case DR-01 of the Design review.

One track enters per cycle and is compared with all 40 clusters and 8 muons at
once.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Step
   * - 0
     - Track in at R + 68 + j (rank j)
   * - 1
     - Register the track
   * - 2 to 4
     - ``ym_pf_dist`` per cluster and muon: deta and wrapped dphi with the
       clamp test, squares, then dR2 (131071 when clamped or absent) and the
       limit test. The margin is subtracted from the track's pT once in stage
       2, and the energy test of each cluster is registered in stage 4
   * - 4 to 7
     - ``ym_pf_argmin`` picks the nearest eligible cluster, two tree levels per
       register, ties to the lower rank
   * - 5
     - Register the muon tests and order every pair of muons by dR2 in an
       8 x 8 matrix
   * - 6
     - Claim the nearest unclaimed muon inside ``MUON_DR2`` and update the
       claimed set
   * - 7
     - Add the track's pT to the linked sum of its cluster, unless it claimed
       a muon, and select the ``em`` bit of the linked cluster
   * - 8
     - Track result out at R + 76 + j, with its dR2 to each cluster beside it

A claim depends on the claims of the track before it, one cycle earlier. That
loop is kept to one cycle by the preference matrix of stage 5, which leaves
only an AND-OR over eight muons between the claimed set and its next value.
The energy test compares pT_t - margin with pT_c in 15-bit signed arithmetic,
which cannot wrap, instead of forming pT_c + margin for each cluster.

The cluster units hold ``em`` with the other fields of the cluster. A track
result carries the ``em`` of the cluster it linked to, and 0 when it is not
linked or claimed a muon. The bit is selected from the 40 clusters by the
registered index of the argmin tree and registered with ``linked`` in the
result, so it lengthens no path. The neutral bundles carry ``em`` in ``obj``.

At R + 124, one cycle after the last result, the residuals, absorbed flags and
claims of the event are registered onto the neutral and muon outputs. That
copy frees the linked sums for the next event, whose first track clears them.
The storage is flops: 2 x 40 cluster units and 2 x 8 muon units of
``ym_obj_t``, the linked sums (20 bits each) and the claimed tracks.

A clear discards the load start, the first track and the tracks of its cycle,
and returns every flag of the unit to its reset value: the shadow load and
stream counts, the valid bits of the shadow and working units, the track
pipeline, the valid and inside flags of the distance units, the stage flags of
the argmin tree, the muon tests, the claims and the linked flags. No result,
token or neutral capture of an earlier event leaves after it. Tracks are taken
only with the first track and in the stream after it. The linked sums are data
and are restarted by the next first track.

The assertions check that the units change only at the first track or a clear,
that shadows do not load during the swap, that each result carries the event
number of its stream, that ``em`` is set only on a linked result, that at most
one muon is claimed per track and only an unclaimed one, that the neutrals
come 56 cycles after the first track unless a clear came in between, and that
the unit and its distance units are idle in the cycle after a clear.
Elaboration fails if the search does not fit the eight-stage latency or the
shadows cannot load within 20 cycles.

ym_pu_weight
------------

This unit computes the neutral pile-up weights and assembles the candidate
beats. It holds the candidate buffer (``ym_pu_cand_buf``), one pile-up
accumulator and one index unit per cluster rank, and the two weight tables.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - R + 77 + j
     - Register track result j and the square of its pT, test the track
       against the vertex (``PV_DZ``), write its charged slot into the buffer
       and normalise pT^2 to a 16-bit mantissa and an exponent
   * - R + 77 + j to R + 82 + j
     - ``ym_pu_accum`` per cluster: weight pT^2 by the reciprocal of dR2 and
       add it to the 52-bit sum (see the lane table below)
   * - R + 124
     - Capture the neutrals (with their eta zone) and muons into the buffer,
       and test the track of each claimed muon against the vertex
       (``PV_DZ``)
   * - R + 129 to R + 132
     - ``ym_pu_index`` per cluster: pick the top nonzero 16-bit group of the
       sum, find the leading one and four fraction bits, subtract
       ``LOG_OFFSET`` and clamp to the table
   * - R + 132 + k
     - Read beat k: charged slot k, neutral slot k or muon slot k - 40, and the
       weight table word of neutral k
   * - R + 133 + k to R + 136 + k
     - Form both slots with their weights, multiply pT by the weight, round,
       and drive candidate beat k at R + 136 + k

The lane of cluster rank c takes track j through these registers, each
listed at the cycle in which it holds its result.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Register
   * - R + 77 + j
     - dR2, its leading one and the eight fraction bits below it, found from
       the linker's output
   * - R + 78 + j
     - The reciprocal of the fraction (``ym_pu_recip_rom``), the cone test,
       and the lane's copy of the pT^2 mantissa and exponent
   * - R + 79 + j
     - Four 8 x 8 partial products, one for each half of the mantissa and
       each half of the reciprocal
   * - R + 80 + j
     - The 32-bit product, the sum of the partial products at their weights
   * - R + 81 + j
     - The term, the product shifted by the pT^2 and dR2 exponents, or 0
       for a track outside the vertex window or the cone
   * - R + 82 + j
     - The sum

Each lane keeps its own registered copy of the pT^2 mantissa and exponent,
so that the fan-out to the 40 lanes stays out of the multiplier stage. The
copy is zero outside the lane's cone. This changes no term, because such a
term is dropped, but it makes the copies differ, so that synthesis cannot
join them into one register that drives every multiplier. The square of pT
and the dR2 fraction are taken straight from the linker's registered
outputs, one cycle ahead of the rest of the track result, which leaves two
stages for the product and keeps the sum at R + 82 + j. The 52-bit
add of the sum is a carry-select adder: the upper 26 bits are added for both
carries in, and the carry out of the lower 26 bits picks one. A zero sum
gives a log of 0 and so index 0 without a special case (DR-03). A table byte
above 128 is clamped at the lookup (DR-14). Beat k pairs charged slot k with
neutral slot k or muon slot k - 40, so one table read per beat is enough
(DR-13). Muon slot m is on beat 40 + m in both configurations. A claimed
muon's ``vertex`` bit is decided at the capture, because the next event's
token and settings are loaded at R + 140, before the muon beats leave (DR-19).
A charged candidate's ``vertex`` bit is its weight test.

Every candidate carries ``em`` (bit 117). A charged candidate takes it from
its track result, which is the bit of the linked cluster or 0. A neutral
takes the bit of its cluster, also when its weighted pT is 0. A claimed
charged slot, a muon and an empty slot have ``em`` = 0.

The charged slots are written into one ``ym_ram_1r1w`` per buffer half (48
words of 62 bits, which the wrapper builds from flops). The neutrals and muons
of a half are flop arrays written in one cycle. The halves alternate by event,
so the beats of one event are read while the next event fills the other half
(DR-02).

Each weight table is a ``ym_ram_1p`` of 256 words of 32 bits, one per bank,
built from the 256 x 32 RAM macro. The pipeline and the APB port share each
table and the pipeline wins. The control unit keeps them apart. APB reaches
only the staging bank, and while a switch is pending (when an event in flight
may still read the old bank) APB accesses to the tables are refused.

A clear discards the first result and the results of its cycle, and returns
every flag of the unit to its reset value: the event count, the charged write
and emission sequencers, the buffer halves, the beat pipeline, the add and
first flags of the accumulators, the stage flags of the index units and the
read flags of the buffer. No beat or token of an earlier event leaves after
it. The neutrals are captured only at their phase of an event that was taken.
The sums and the buffer contents are data. The next first result restarts
every sum, and every event writes all the slots of its half before it reads
them.

The assertions check the event spacing, that neutrals come 48 cycles after the
first track result unless a clear came in between, that each emitted half
carries the event it was filled with, that the port does not reach the bank
being read, that no half of the buffer is written and read at once, that beats
leave in order with the token on beat 0, that only charged and neutral
candidates carry ``em``, and that the unit, its accumulators, index units and
buffer are idle in the cycle after a clear. Elaboration fails if the index is
not ready before the first beat.

ym_cordic_xy
------------

The rotation unit computes px and py of both candidates of a beat with two
``ym_cordic_rot`` lanes. A lane folds phi into -512 to 511 and notes the
quadrant as ((phi + 512) >> 10) & 3, runs 16 rotation stages with the
``CordicAtan`` constants of ``ym_pkg``, multiplies by the gain, rounds, and
maps the result back to its quadrant. The gain product takes two stages: the
first multiplies by the high and the low byte of ``CordicGain``, the second
adds the two partial products. That is 21 registers, padded to the 24-cycle
latency of the schedule, so beat k leaves at R + 160 + k.

Each candidate also travels beside its lane through 24 registers of 128 bits,
loaded only with a valid, and the lane then replaces px and py. That is about
6 kbit of flops for the two lanes. The token is held in one register, since
events are a slot apart and the lanes are shorter than a slot.

A watchdog clear (``pipe_clear_i``) resets the valid stages of both lanes, the
beat headers and the pending token, and discards the beat and the token of the
clear cycle. Beats are then taken only after the next token, so the rest of an
event that was cut by the clear is dropped when it arrives.

The assertions check the latency, that both lanes stay in step, that the token
comes with beat 0 and stays stable, and that no output exceeds the range of
pT.

ym_jet_cluster
--------------

The jet unit clusters the candidate slots of an event into up to eight
seeded-cone jets and hands them, with the event's local HT sums, eight
isolation sums and two hadronic taus, to the record packer and the sum tree as
one ``ym_jets_t`` at R + 248. Every jet is scaled by its calibration factor
before the jets are sorted and summed into HT. The unit takes the candidate
beats twice: from the weight unit, for pT, eta, phi and sat, and from the
rotation, 24 cycles later, for px and py. It is built from eight modules.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``ym_jet_capture``
     - The double-buffered entry store and the sequencers of both streams
   * - ``ym_jet_seed``
     - The pipelined max tree that selects a seed, with an input that loads
       an isolation or tau seed into its last register
   * - ``ym_jet_cone``
     - One distance unit per entry and the member sums, a datapath that takes
       a new jet seed, isolation request or tau request and a new mask in
       every cycle
   * - ``ym_jet_add_tree``
     - A masked adder tree of four stages, used for pT, px, py and the member
       count
   * - ``ym_jet_calib``
     - The two calibration table RAMs, their APB port, the lookup and the
       six-stage calibration pipeline
   * - ``ym_jet_ht``
     - The HT jet selection and a three-level adder tree of the HT sums, on
       the calibrated jets
   * - ``ym_jet_iso``
     - The isolation seed counters, the seed set, the request sequencers of
       the isolation seeds and the taus, and the isolation and tau results
   * - ``ym_jet_cluster``
     - The loop, the claim mask, the held masks, the sort, the HT, tau and
       calibration settings and the output

The store holds one entry for each slot that the configuration fills
(``jet_slots``, 96 in the full and 18 in the reduced configuration), in slot
order as ``jet_slot_of`` gives them. An entry holds pT, eta, phi, sat, px, py
and three flags. The seed flag is set at the write when the event is locked and
the pT is nonzero and at least ``JET_SEED_PT``. An unlocked event therefore has
no seed and gives eight zero jets. The prong flag marks a charged candidate
with ``vertex`` set and the photon flag a neutral with ``em`` set, so a muon
slot is never either. The half of an event is picked at its weight
token, and the rotation's token is taken only 24 cycles after it.

.. list-table:: Jet schedule
   :header-rows: 1
   :widths: 28 72

   * - Cycle
     - Step
   * - R + 136 + k
     - Write pT, eta, phi, sat and the seed, prong and photon flags of the
       slots of beat k
   * - R + 160 + k
     - Write px and py of the slots of beat k
   * - R + 136 + k
     - Test both candidates of beat k as isolation seeds and write the kept
       ones into the seed set
   * - R + 184 + 6j
     - Mask the claimed and non-seed entries to pT 0, first tree level
       (96 to 24)
   * - R + 185 + 6j
     - Second tree level (24 to 6)
   * - R + 186 + 6j
     - Third and fourth tree levels (6 to 2 to 1), register seed j
   * - R + 187 + 6j
     - Broadcast the seed, subtract eta and phi both ways, keep the positive
       difference and clamp it to 511
   * - R + 188 + 6j
     - Square both differences
   * - R + 189 + 6j
     - Add, compare with ``JET_CONE_DR2``, form the member mask, add it to the
       claim mask and hold it as jet j
   * - R + 187 to R + 191, R + 193 to R + 195
     - Load isolation seeds 0 to 7 from the set into the seed register, one
       per cycle
   * - R + 188 to R + 192, R + 194 to R + 196
     - Broadcast isolation seeds 0 to 7 through the distance stages, beside
       the jet seeds
   * - R + 190 to R + 194, R + 196 to R + 198
     - Test each isolation ring and register its mask
   * - R + 191 to R + 202
     - Add the pT of each isolation mask in the pT tree, four cycles each
   * - R + 195 to R + 199, R + 201 to R + 203
     - Saturate each isolation sum and store its entry
   * - R + 196, 197, 199, 200
     - Load tau seeds 0 and 1 for all members, then for photons, from set
       entries 6 and 7 into the seed register
   * - R + 198, 199, 201, 202
     - Square the differences, and pick each entry's tau kind filter
   * - R + 199, 200, 202, 203
     - Test the signal cone with the kind filter and register the pT and
       count masks
   * - R + 200, 201, 203, 204
     - Enter the tau masks into the pT and member-count trees
   * - R + 204, 205
     - Store the pT, prong count and prong sat of taus 0 and 1, and form
       the four partial products of ``TAU_ISO_REL`` and the pT
   * - R + 205, 206
     - Add the partial products in pairs
   * - R + 206, 207
     - Compare 128 times the exact isolation sum with the product
   * - R + 207, 208
     - Store the photon pT and photon sat of taus 0 and 1 and compare the
       photon pT with ``TAU_PI0_PT``
   * - R + 208 to R + 211
     - Sum the held masks of jets 0 to 3
   * - R + 190 + 6j, j = 4 to 7
     - Sum the mask of jet j in the cycle after it is held
   * - R + 212 to R + 241
     - Calibrate each jet in the cycle its sum leaves the trees and the five
       cycles after it. The sums leave at R + 212 + j for j = 0 to 3 and at
       R + 218 + 6(j - 4) for j = 4 to 7 (see Calibration)
   * - R + 242 to R + 244
     - Sort the eight jets on their calibrated pT, with the result at R + 245
   * - R + 242
     - Select the HT jets (``HT_JET_PT``, ``HT_JET_ETA``)
   * - R + 243 to R + 245
     - Add the HT sums in pairs, one level per cycle, with the result at
       R + 246
   * - R + 247
     - Saturate the record pT, zero the jets never formed, load the output
       with the isolation entries and the saturated taus
   * - R + 248
     - ``jets_o.valid`` for one cycle, with ``jets_o.ht``, ``jets_o.iso``
       and ``jets_o.tau``

The HT settings are taken from the event's bank at its weight token and
carried with the loop. Only the selection is registered, and the adders read
the calibrated jets again at R + 243, because they stay in place until the
next event's calibration. An assertion checks that they do. The HT sums are
``ym_ht_sums_t``, 26 bits for HT and 27 bits signed for px and py, which hold
eight chained instances, so no adder level can overflow.

The loop runs all eight iterations for every event. When no unclaimed entry
has its seed flag set, the tree returns pT 0, the iteration forms no jet and
its mask is empty, so an early stop only idles. The claim mask is the only
state carried from one iteration to the next. It is read by the masking in
the first cycle and by the member test in the sixth, and the member test
writes it at the end of that cycle, in time for the next seed.

A tree node compares four inputs pairwise (six compares at once), so one
level costs one 14-bit compare and a one-hot select. A tie goes to the lower
input, and because the leaves are in slot order that is the lower slot. The
compares use ``ym_pkg::compare_tree``, as ``ym_bitonic_sorter`` does. The node carries eta, phi and the candidate slot
number with the pT. The distance stages keep each square in a stage of its
own. The last stage adds the two 18-bit squares and compares the 19-bit sum
with the 18-bit bound. A member is an entry that is not claimed, has nonzero
pT and lies inside the cone, or is the seed itself.

The px and py of beat 47 are written at R + 207, so every mask is held and
no sum starts before R + 208. Summing earlier would read entries that still
hold the px and py of the event before. Each adder tree adds groups of four
per stage (two adder levels), four stages in both configurations, so a sum
comes out four cycles after its mask. The member count uses the same tree on
one-bit inputs, and sat is an OR carried beside it. The exact pT is 21 bits,
px and py are 23 bits signed.

The jets are sorted by ``ym_bitonic_sorter`` on a key of the 23-bit
calibrated pT and the inverted jet index, so equal pT puts the jet formed
first ahead. That holds for jets of calibrated pT 0 too, which stay jets and
sort after the others in the order they were formed (DR-31). The sorted index
then selects the seed, the member count and sat, and the calibrated values
and factor of each jet. A jet that was never formed has its seed flag clear
and is driven as zero in both ``jet`` and ``exact``, its factor field
included, whatever ``JET_CAL_ENABLE`` is. The record pT saturates at 65535
from the calibrated pT and sets ``pt_ovf``, and ``exact`` carries the
calibrated pT, px and py at full width. The output registers hold their value
until the next event.

Calibration
~~~~~~~~~~~

``ym_jet_calib`` takes the jet sums in the order they leave the trees, at
most one per cycle, together with the seed eta and seed flag of each jet. It
loads the calibrated pT, px and py of each jet and the factor it applied into
that jet's own registers at the end of the fifth cycle after its sum, so they
are in place six cycles after it. With S the cycle in which jet j's sum
leaves the trees, each stage registers its result at the end of the cycle
listed.

.. list-table:: Calibration stages of jet j
   :header-rows: 1
   :widths: 12 20 68

   * - Cycle
     - Stage
     - Step
   * - S
     - index
     - Form the eta bin from the seed \|eta\| and the pT bin with the loop
       copy of ``JET_CAL_SHIFT``. Register the word address 16e + (b >> 1),
       the half, pT, px and py, and a read flag that is set for a formed jet
       of an event with ``JET_CAL_ENABLE`` set
   * - S + 1
     - read
     - Enable the table RAM of the event's bank at that word if the read flag
       is set
   * - S + 2
     - factor
     - Take bits [11:0] of the RAM word for an even pT bin and [23:12] for an
       odd one, or 1024 when the table was not read, and form v, 3v, 5v and
       7v of each value v (pT, px and py)
   * - S + 3
     - half products
     - Multiply each value by each 6-bit half of the factor
   * - S + 4
     - product
     - Add the two half products of each value
   * - S + 5
     - round and load
     - Add 512 and shift right by 10, arithmetic for px and py, and load the
       results and the factor into the registers of jet j

The last lookup, of jet 7, reads its table at R + 237 and takes its factor at
R + 238, and its result is in place at R + 242. The sort and the HT selection
start in that cycle, so the output still loads at R + 247. Each calibrated jet
keeps its registers until the same jet of the next event loads them.

The product is not written as a multiply, because synthesis builds a product
operator as an array whose carries ripple through it, and even a 23 x 6
product missed the period. Each 3-bit digit of the factor selects 0, one of
the odd multiples v, 3v, 5v and 7v, or for an even digit a shift of v or 3v.
A half product is the sum of its two digit products, the upper one shifted by
3, and the product is the upper half product shifted by 6 plus the lower one.
Every stage from S + 2 on then holds one add level.

The calibrated values keep every bit, 23 for the pT and 24 signed for px and
py, so nothing wraps or saturates before the record. The 24 bits of px and py
are enough only because a candidate is in one jet at most and its \|px\| and
\|py\| stay within its pT + 2, as the rotation gives. The 23-bit exact px and
py of a jet could otherwise reach 2^22, which would need 25 bits at the
largest factor. Elaboration fails if 96 candidates of \|px\| 16385 at the
factor 4095 would not fit 24 bits, or if the largest exact pT at that factor
would not fit 23, and the assertion ``a_fits`` checks every calibrated value
against its width in simulation.

Each bank has its own table, a ``ym_ram_1p`` of 256 words of
``ym_jtab_word_t`` (24 bits, the even pT bin in bits [11:0] and the odd bin
in [23:12]). At 6,144 bits it is too large for flops, and the wrapper maps it
to the 256 x 32 RAM macro with the top 8 bits written as zero and ignored on
read. The control unit translates the APB word, whose factors sit in bits
[11:0] and [27:16], to and from this layout.

A lookup reads the RAM of its own event's bank, the loop copy of the token's
bank bit, and never the staging bank. The APB port (``jtab_req_i``,
``jtab_write_i``, ``jtab_bank_i``, ``jtab_addr_i``, ``jtab_wdata_i``) reaches
only the staging bank's RAM. The control unit raises ``jtab_req_i`` in the
setup phase of a ``JET_CAL`` access and in the access phase of a ``JET_CAL``
write, and never while a switch is pending (see ym_ctrl).
``jtab_rdata_o`` carries the word in the cycle after the request, as the
weight table's port does. At a switch to event E the active bank flips at E's
read-out, while event E - 1 still looks up the old active bank until
R_E + 173. The switch stays pending until E's record is released at
R_E + 284, so the APB port cannot enable that RAM before E - 1's lookups are
over. No RAM is ever enabled by both sides in one cycle, and the APB port
needs no wait state (DR-30). The RAM's address and write enable still give
the lookup priority, so that a broken rule costs an APB write and not a
factor. The lookup's RAM enable is gated by the read flag, so an event with
calibration off and a jet that was never formed read no table, and a table
left unwritten after reset is never read unless you enable calibration
(DR-33).

The loop copies the event's bank bit, ``JET_CAL_ENABLE`` and
``JET_CAL_SHIFT`` from the settings taken at the weight token when it starts
at R + 184, as it does the tau settings, and holds them until the next loop
starts. The calibration reads them from the first index stage at R + 212 to
the factor of jet 7. The settings taken at the weight token are reloaded by
the next event's token at R + 200, before that first index stage, so the
calibration reads only the loop copy.

Isolation sums
~~~~~~~~~~~~~~

``ym_jet_iso`` tests the candidates of each beat as the capture writes their
pT, and only in the slots that the configuration fills. Each seed kind has a
counter that is cleared at the weight token and stops at its quota, so the
first seeds of a kind in slot order are kept and the rest are ignored. The
thresholds are taken from the event's bank at its weight token, like
``JET_SEED_PT``, and an unlocked event has no seed.

.. list-table:: Isolation seeds
   :header-rows: 1
   :widths: 14 26 36 24

   * - Kind
     - Half of beat k
     - Candidate
     - Entries
   * - Electron
     - Lower (slot 2k)
     - ``CandCharged``, ``vertex`` and ``em`` set, pT >= ``ISO_E_PT``
     - 0 to 2
   * - Photon
     - Upper (slot 2k + 1)
     - ``CandNeutral``, ``em`` set, pT >= ``ISO_G_PT``
     - 3 to 5
   * - Tau
     - Lower (slot 2k)
     - ``CandCharged``, ``vertex`` set, ``em`` clear, pT >= ``ISO_TAU_PT``
     - 6 and 7

The seed set holds the slot, eta and phi of each entry and a valid flag. It
has one copy, because all eight isolation requests read it by R + 195 and the
tau requests by R + 200, while the next event's capture writes it from the end
of R + 200 (DR-23, DR-27).

The requests share the cone datapath with the jet seeds. Entry i is loaded
into the seed register at R + 187 + i for i = 0 to 4 and at R + 188 + i for
i = 5 to 7, and enters the distance stage in the cycle after. These are the
cycles in which the seed register holds no jet seed, because the tree loads
it only at R + 186 + 6j. All eight requests are issued for every event. A
request carries the seed's slot, its entry number and the two bounds of its
kind, ``ISO_EG_CONE_DR2`` and ``ISO_EG_INNER_DR2`` for electrons and photons
and ``ISO_TAU_CONE_DR2`` and ``ISO_TAU_INNER_DR2`` for taus. The bounds are
taken from the bank at the weight token and carried with the loop. A missing
seed is sent as a request with its found flag clear.

The last distance stage tests every entry against both bounds with the same
dR2 as the jets. An entry is in the ring of an isolation seed when its pT is
nonzero, it is not the seed's own slot, and ``INNER`` <= dR2 < ``CONE``. The
claims play no part, and an isolation mask never reaches the claim mask or
the held masks. The mask is registered and then summed in the pT tree only,
which holds the pT of the event from R + 184. The px, py and member-count
trees sum jet masks only, from R + 208 as before (DR-22). The last isolation
mask enters the pT tree at R + 199, before the first jet mask.

The sum is 21 bits. The entry (``ym_iso_t``) takes the seed's kind and slot
and the sum saturated at 65535, with ``ovf`` set when the sum was larger. A
missing seed gives an all-zero entry. The entries are loaded into the output
with the jets at R + 247, so ``jets_o.iso`` is zero for an unlocked event and
is never driven for an event that a clear has lost.

Hadronic taus
~~~~~~~~~~~~~

The two taus are built on the same datapath from the tau seeds of the
isolation, set entries 6 and 7. Each tau takes two requests, which
``ym_jet_iso`` loads into the seed register after the isolation requests, in
the last free cycles before the next event's capture writes the seed set.

.. list-table:: Tau requests
   :header-rows: 1
   :widths: 14 8 12 33 33

   * - Load
     - Tau
     - Request
     - pT tree sums
     - Member-count tree sums
   * - R + 196
     - 0
     - all
     - prong and photon members (tau pT)
     - prong members (prong count and prong sat)
   * - R + 197
     - 1
     - all
     - prong and photon members (tau pT)
     - prong members (prong count and prong sat)
   * - R + 199
     - 0
     - photon
     - photon members (photon pT)
     - photon members (photon sat)
   * - R + 200
     - 1
     - photon
     - photon members (photon pT)
     - photon members (photon sat)

A request carries the seed's found flag, the signal bound
``TAU_SIGNAL_DR2``, the request type and the tau number. The seed's eta and
phi go into the seed register and its slot, eta and phi are kept for the
result at the request for all members. Every request is issued for every
event, and a missing seed is sent with its found flag clear, so its masks are
empty. The read at R + 200 shares its cycle with the next event's first write
to the seed set, which lands at the end of that cycle, so it still sees event
s (DR-27).

The kind filter of each entry is picked in the square stage from its prong
and photon flags and the request type, so the member stage adds one gate to
the isolation ring's path. A member of the signal cone has nonzero pT and
dR2 < ``TAU_SIGNAL_DR2``, with the same clamped dR2 as the jets. The seed is
not set apart, because it is a prong at dR2 0, and the claims play no part.
The member stage registers a pT mask and a count mask, which enter the pT
tree and the member-count tree four cycles after the load. The sat OR of the
count mask is carried beside the count. A tau mask never reaches the claim
mask, the held masks or the px and py trees, and the jet masks use the trees
only from R + 208.

``ym_jet_iso`` keeps the exact 21-bit isolation sums of entries 6 and 7
beside their saturated entries. When the sum of an all request comes out of
the trees, the tau's exact pT, prong count and prong sat are stored and the
product ``TAU_ISO_REL`` x pT (8 x 21 bits) is formed in two stages of its
own, fed straight from the pT tree's output register. The first stage forms
four partial products, each of two bits of ``TAU_ISO_REL`` and the pT, and
the second adds them in pairs. In the third cycle 128 x iso is compared with
the product, which sets ``isolated``. When the photon
sum comes out, the photon pT and photon sat are stored and the photon pT is
compared with ``TAU_PI0_PT``. The taus are final at R + 209. The decay mode
is decoded from the exact prong count and that compare, and the pT, photon pT
and prong count are saturated as the output is loaded at R + 247. A tau whose
seed is missing is driven as zero.

The three tau settings are taken from the event's bank at its weight token
like the other jet settings, copied into the loop's copy when the loop starts
at R + 184, and held there until the next loop starts. The next event's
settings reach the unit with its weight token at R + 200, so event s's taus
never see them (DR-26).

Timing and checks
~~~~~~~~~~~~~~~~~

Every stage fits the 2604 ps period at the slow corner with at most two
compare or add levels. The first tree level also takes the half select of the
store and the claim mask, and the fan-out of the seed to 96 distance units
sits in the subtract stage, which has one add level. The select between a jet
seed and an isolation seed is placed at the input of the seed register, after
the last tree level, so the fan-out is driven straight from the register. The
other request fields are selected at the input of the first distance-stage
register. The ring test adds a second 19-bit compare beside the cone compare,
and the select between a jet mask, an isolation mask and a tau mask adds two
gate levels in front of the first stage of the pT tree and one in front of the
member-count tree. The tau product takes two stages of its own and the
isolation compare follows in a third. The adders that synthesis builds
ripple, and a product formed in one stage missed the period by 124 ps before
buffering in ``make synth``. The calibration product is taken apart into
digit products for the same reason (see Calibration).

.. list-table:: Resources and their hold
   :header-rows: 1
   :widths: 40 30 30

   * - Resource
     - Holds event s (after R)
     - Reuse interval
   * - Entry store (two halves)
     - 136 to 232
     - 128
   * - Isolation seed set
     - 136 to 200
     - 64
   * - Isolation results
     - 187 to 247
     - 64
   * - Tau settings (loop copy)
     - 184 to 247
     - 64
   * - Calibration bank, enable and shift (loop copy)
     - 184 to 247
     - 64
   * - Tau results
     - 196 to 247
     - 64
   * - Claim mask, seed tree, distance units
     - 184 to 231
     - 64
   * - Held masks and seeds of the eight jets
     - 187 to 247
     - 64
   * - pT tree
     - 191 to 235
     - 64
   * - Member-count tree
     - 200 to 235
     - 64
   * - px and py trees
     - 208 to 235
     - 64
   * - Calibration pipeline
     - 212 to 241
     - 64
   * - Calibrated jets
     - 218 to 247
     - 64
   * - Sorter, HT adders and output registers
     - 242 to 248
     - 64

Before the calibration the unit held about 28,000 flops (27,905 in ``make
synth``). Over half of them are the store (2 x 96 x 74 bits), and the
distance units take about 5,200. The isolation logic adds about 1,100, most
of them in the seed set, the results and their output register. The taus add
about 1,400: the prong and photon flags of the store, the kind filters and
masks of the distance units, the results and the output register. The
calibration adds its pipeline, the eight calibrated jets and the wider
output, and the two table RAMs are the only RAMs of the unit.

A watchdog clear (``pipe_clear_i``) discards the weight token of its cycle and
returns the stream sequencers, the half select, the loop counters, the claim
mask, the held flags, the sum and output sequencers, the isolation seed
counters, the seed set's valid flags, the request sequencers of the isolation
seeds and the taus and the valid stages of the tree, the distance units, the
isolation and tau masks, the adder trees, the tau product, the calibration
pipeline, the sorter and the HT adders to their reset values. The rotation's
token is then ignored until 24 cycles after the next weight token, so the
rest of a lost event never reaches the store. The valid output is gated by the clear, so jets
due in the cycle of the clear are lost with their event. The store, the held
masks, the jet records and the calibrated jets are data and are rewritten by
every event before they are read. The calibration tables are kept.

The assertions check the following:

* beats arrive on the schedule of their tokens, and the rotation's token
  comes 24 cycles after the weight token with the same slot;
* a seed and a member mask come at their step of the loop, and no jet is
  formed after an iteration that found no seed;
* within an event the claim mask only grows, no member was claimed before,
  the held masks are disjoint, and every seed is a member of its own jet;
* no mask is summed before the last px and py write of its event, and no
  px or py is written into the half being summed;
* the seed tree returns the highest unclaimed seed, and the sums count the
  members of their mask;
* ``jets_o.valid`` comes exactly 112 cycles after every weight token that no
  clear discarded, and never otherwise, with the missing jets last and zero.
  A missing jet is told by its member count of 0, because a formed jet has at
  least one member even when its calibrated values are 0;
* the jets leave in descending calibrated pT, with the record pT and
  ``pt_ovf`` taken from it, and the HT is at most the calibrated pT of all
  jets together;
* the unit is idle in the cycle after a clear;
* no stage of the cone datapath takes two of a jet seed, an isolation request
  and a tau request in one cycle, the seed register never loads two, and
  neither the pT tree nor the member-count tree takes two masks in one cycle;
* an isolation or tau request forms no jet member, and only jet members
  change the claim mask and the held flags;
* an isolation ring leaves out its seed, and the pT tree returns the sum of
  the isolation mask;
* each tau mask holds the entries of the signal cone of its kind, and the
  trees return its pT sum, its member count and its sat OR;
* each seed counter matches the valid flags of its kind and never passes its
  quota, the seed set is written during the requests only in the cycle of
  the last tau read, and all eight isolation requests have entered the
  distance stage by R + 196;
* each tau request comes in its cycle of the schedule, and the tau settings
  stay in place from the loop start to the output;
* a missing seed gives a zero sum and an all-zero tau, a tau with a seed
  counts at least one prong, and it carries the slot and sum of its
  isolation entry;
* no calibration table RAM is enabled by a lookup and by the APB port in the
  same cycle (DR-30);
* no lookup enables a table while its event's ``JET_CAL_ENABLE`` is clear,
  and the factor taken from a word has no unknown bits and is 1024 when the
  table was not read (DR-33);
* the loop copy of the calibration bank, enable and shift stays in place
  from the loop start to the output, and each jet's calibrated values load in
  their cycle of the schedule and in no other;
* no calibrated pT, px or py loses a bit to its width (``a_fits``);
* the calibrated jets stay unchanged while the HT adders read them, and the
  HT sums take one event at a time.

Elaboration fails if the loop start is not the cycle after the last pT, if
seed select and cone test do not fill six cycles, or if the calibration, the
sort and the HT sums cannot end before R + 248. It also fails if an isolation
or tau request meets a jet seed in the distance stage, if the seed set is read
after R + 200, if an isolation or tau mask meets a jet mask in the trees, if
the isolation sums are not ready for the output at R + 247 or if the taus are
not final by then. Every request has its own load cycle and the same latency,
so no two requests meet in a tree. ``ym_jet_calib`` also stops elaboration if
its table does not hold a factor for every bin or if the calibrated values
could outgrow the widths given under Calibration, and ``ym_jet_ht`` if eight
calibrated jets could overflow the HT sums.

ym_sum_tree
-----------

The sum tree adds the candidates of an event and merges the partial sums of
the instance upstream. It holds an accumulator, the candidate sums of the
event waiting for its jets, one event context and one held partial.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - R + 161 + k
     - Add the two candidates of beat k, and apart from them the two whose
       ``vertex`` bit is set
   * - R + 162 + k
     - Accumulate, restarting at beat 0
   * - R + 212
     - Keep the candidate and track sums, with the event's number, slot, lock
       and ``vtx_missing``
   * - R + 248
     - Take the HT sums from the jets of the waiting event's slot, or zero
       and mark the event incomplete when they did not come
   * - C = R + 250
     - Load the three sets into the context, then count its age
   * - C to close
     - Merge a partial whose number matches and that arrives inside the
       window, saturating each candidate and track sum. Forward the merged
       sums and report the event to ``ym_met_mag`` two cycles after the
       partial
   * - close + 2
     - Forward the local sums with ``incomplete`` and report the event if
       nothing merged

The window closes at C + W + 3k, and at C for the head. An unlocked event has
no window. It neither merges nor forwards and is reported at C + 2. W + 3k
is at most 56, so the context closes before the next event's C and one
context is enough. The candidate sums must wait from R + 212 to the load,
because the next event's first beat restarts the accumulator at R + 224. The
load is timed from the candidate sums and not from the jets, so a jets token
that an upset removed or moved cannot delay the partial or lend the event
another event's HT. Every partial on ``cascade_i`` is registered on arrival
and judged in the next cycle against ``CHAIN_POS`` as its register holds it
then, so a write applies to the partials of its own access cycle. The head
drops every partial there. A partial that no open window takes is held if the
hold register is free. At the next C of a locked event the held partial is
merged as if it arrived then when its number matches, and discarded otherwise.
A head never matches, so a partial held from before the instance became the
head is discarded at that C. The match against the opening context is
registered a cycle ahead, from the next state of the hold register and the
context, so the choice between the held and the incoming partial leaves a flop
and not a compare.
The three sets merge as one transfer. Each of the six candidate and track
sums saturates on its own, setting ``saturated`` or ``trk_saturated``. The HT
sums are added at their full width, 26 bits for HT and 27 bits signed for px
and py, and have no saturation and no flag, because eight instances of
calibrated jets at the largest factor fit these widths (DR-29). The record's
narrower HT fields saturate in the record packer. The discard pulse for
``CASCADE_DISCARDS`` is a held partial that the opening context does not
take, or an unmatched partial that finds the hold register full.

The transfer and the report also carry ``vtx_missing``, which tells you that
this instance or one before it in the chain had no vertex and used
``DEFAULT_Z0``. The table gives the value that an instance sends.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - ``vtx_missing`` of the transfer and the report
   * - Head instance
     - The flag of its own event token
   * - A partial is merged
     - The OR of its own flag and the partial's flag
   * - No partial is merged (late, missing or mismatched)
     - Its own flag only
   * - Unlocked event
     - Its own flag, in the report only, because nothing is forwarded

A watchdog clear (``pipe_clear_i``) stops the load timer, frees the waiting
candidate sums and the context, and suppresses ``cascade_o`` and the
report of the next cycle, and discards the beats and token of cycle T. Beats
are taken only from a token on, so the rest of a lost event never reaches
the accumulator. A partial registered in cycle T arrived before it and still
meets the windows as they were. It is lost with the event it merges into, or
else held or discarded as at any other time. The held partial stays held, so
the hold rule settles it at the next C.

Storage is flops only. The assertions check that the context is free when
loaded, that the jets come in their cycle with the waiting event's slot, that each locked event forwards
once and is reported once by its close, that the held match registered a
cycle ahead agrees with the current state, that a candidate or track merge
equals local plus partial when nothing overflows and sets its flag when
something does, that a local HT sum and the magnitudes of its px and py
stay below 2^23, that a merged HT sum always equals local plus partial,
that the head instance merges and holds no partial, that a forward carries the
``vtx_missing`` of its report and keeps the event's own flag, and that nothing
leaves in the cycle after a clear.

ym_met_mag
----------

The MET unit takes the merge report and computes the magnitude and angle of
the MET, MHT and track MET vectors through one 22-cycle pipeline. The MET
vector enters in the report's cycle, the MHT vector one cycle later and the
track MET vector two cycles later, so the three results leave together 24
cycles after the report. The pipeline is sized for the widest input, the
27-bit MHT components, and the candidate and track sums enter it
sign-extended. The magnitude path takes the magnitudes of px and py, orders
them, forms the shifted terms of 127a + 24b and 106a + 74b in 34 bits
(180 x 2^26 < 2^34), adds them over three stages, takes the larger, rounds
and saturates at 65535. The angle path is ``ym_cordic_vec``, which shifts the
major component so that its leading one sits at bit 27, runs 16 vectoring
stages, rounds and unfolds the octant. Each stage adds x and y both ways and
the sign of y picks the results, which keeps the sign out of the adder
operands. The two paths run side by side and the
magnitude is padded to the angle's length. The MET and MHT results wait for
the track MET behind them. The other fields of the report, ``vtx_missing``
among them, are held beside the pipeline and leave unchanged with the results
of their event. The reports of two events are at least eight cycles apart. A
watchdog clear drops every result in flight. There is no storage.

The assertions check that reports are at least three cycles apart, that both
paths finish together, that the latency is 24 and that the result has no
unknown bits.

ym_out_pack
-----------

The record packer stores each event's record and sends it on the record port.
It keeps four storage slots, selected by the slot count modulo 4. Because 2^16
is a multiple of four, the label needs no care at the wrap. Each storage slot
holds the event fields of the token, the sums beat, the event-sums beat, the
candidate beats, the two jet beats, the isolation beat and the tau beat.

``ym_out_pack`` only connects two modules by name, and its ports are those of
the packer.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ym_out_store``
     - The four storage slots: event registers, sums and
       event-sums registers, the arrival flags, the candidate, jet, isolation
       and tau writes, and one RAM per label. It also builds the sums beat
       of the record on the bus and returns the RAM word that the egress reads.
   * - ``ym_out_egress``
     - The header, status, sums and event-sums beats, the read-ahead of the
       RAM, the sync flag, and the free pulse that tells the store when a
       storage slot is no longer read
   * - ``ym_stream_egress``
     - Shared with the top-N packer: the open counts, age counters and queue
       of released records, drop and cut, the output register, the CRC and the
       trailer

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - R + 160 + k
     - Write candidate beat k into the storage slot of the token's label, and
       the token's fields into its registers
   * - R + 208
     - Read candidate beat 0 ahead, so the RAM output holds it
   * - R + 248
     - Write jet beat 0 (jets 0 to 3) into word 50 of the storage slot of the
       jets' label, hold jet beat 1, the isolation entries and the two taus,
       and mark the jets arrived
   * - R + 249
     - Write jet beat 1 (jets 4 to 7) into word 51
   * - R + 250
     - Write the isolation beat into word 53
   * - R + 251
     - Write the tau beat into word 54
   * - R + 252
     - Read candidate beat 0 ahead again
   * - Sum tree report + 24
     - Store the MET, MHT and track MET fields as the sums and event-sums
       beats, saturating the merged HT sums to their record fields, and mark
       the sums arrived
   * - R + 284 (release)
     - Offer the header, built from the event registers, on an idle bus, or
       queue the record behind the one being sent
   * - Each accepted beat
     - Drive the next beat (candidate, jet, isolation or tau beat from the
       RAM, sums, status, event sums, trailer) and read the stored beat after
       it

The header is driven combinationally from the event registers in the release
cycle, which is how a record released onto an idle bus is offered at slot
start + L. The RAM read is always one beat ahead and is issued only when a
beat is accepted, so a stall leaves the RAM output unchanged. Word w of the
RAM holds record beat w + 1, so the read address is always the accepted beat
plus one. Words 48, 49 and 52 (the places of the sums, status and event-sums
beats) are not used. If the sums beat is needed in the cycle its MET arrives,
the MET bypasses the sums register. The record CRC is a 256-bit ``ym_crc32``
over each accepted beat, and the header's version field is ``RecordVersion``
(0x17).

The merged HT sums arrive at 26 and 27 bits. The store clamps each of them to
its record field (24 bits unsigned for HT, 25 bits signed for px and py) and
sets ``ht_saturated`` when any of the three was clamped. The local HT stays
under 2^23 and is written to its 24-bit field unchanged. An assertion checks
that it fits.

The jets, the isolation entries and the taus are kept in the free words of
the candidate RAM rather than in flops, which would cost 3488 flops for
the four storage slots. The isolation entries and the taus ride with the jets
(``jets_i.iso``, ``jets_i.tau``) and need no token of their own. The RAM has
one port, so jet beat 1 waits one cycle in a register of 244 field bits,
the isolation beat two cycles in a 208-bit register and the tau beat three
cycles in a register of 176 field bits. The read-ahead of candidate beat 0 is
repeated after the fourth write, because these writes come after the first
read-ahead. The jet fields, the isolation entries and the taus are copied
with their reserved bits cleared. Isolation entry i is placed in bits 32i + 31
to 32i of beat 54, and tau t in bits 128t + 127 to 128t of beat 55.

Beats are written only after the token of their event, so a lost token cannot
overwrite the storage of a record still waiting for release. In the same way a
MET is taken only in the cycle that the watchdog predicts from the sum tree's
report (``met_due_i``), so a spurious MET valid cannot write the sums of a
record that is released and waiting for them. The sums beat carries the sum
tree's merged ``vtx_missing`` flag as ``chain_vtx_missing`` (bit 182). When
the sums beat is due and the label's sums never arrived, the beat is sent all
zero with ``sums_lost``, so ``chain_vtx_missing`` is zero as well. The
event-sums beat is sent as zero unless the sums beat carried sums, even when a
late MET arrives between the two beats. The sums, status and event-sums beats
are built only from the storage slot of the record on the bus, which keeps the
queue off the path to the output register.

Jets are taken only when ``jets_i.valid`` and the watchdog's ``jet_due_i`` are
both high, outside the clear cycle, and only for a storage slot whose record
is not yet released and whose event has the jets' slot. Jets always arrive
before the release, so a record whose jets were never taken sends both jet
beats, the isolation beat and the tau beat as zero and reads none of their
words. The zero comes from the jets-arrived flag and not from the RAM, which
still holds the words of the event four slots earlier. This matters for a
record kept by a clear in its own release cycle after an upset removed its
jets (DR-25). An unlocked event gets zero isolation entries and zero taus from
the jet unit, and an empty record sends zero isolation and tau beats. A
watchdog clear
frees every storage slot whose record has not been released by T, so its
release sends an empty record, and keeps the records on the bus, in the queue
and released in cycle T. ``release_full_o`` is the packer's watchdog token: a
release, at slot start + L, of a record that is not empty.

Each record has an age counter from its release. From 124 cycles after the
release on, once a later active slot owns its label, a record on the bus is
cut and a waiting record is dropped, at most one per cycle, oldest first.
The egress learns that a later slot owns the label from an open count per
label, as the top-N packer does, and does not compare slot counts, which
repeat after 65,536 slots and restart at 0 when the timer starts again. The
count rises at the start of each active slot and falls at each release.
Records wait in a four-entry queue in release order. A record of 57 beats
therefore allows 124 - 57 = 67 stall cycles in a burst and 64 - 57 = 7 per
slot in the long run. A burst of 68 cycles still ends whole, because the
trailer is on the bus at the deadline, and a burst of 69 cuts the record on
its tau beat. A storage slot stays in use until the last beat before the
trailer is accepted, because the tau beat comes from the RAM. The trailer's
``beats_sent`` is 56 for a whole record. The send-time fields
(``sync_error``, ``dropped_records``, ``prev_truncated``) are latched when a
record starts, and a drop or cut in that cycle is counted toward the next
record. The timer reports an off-phase sync one cycle after its pulse, so a
report in the start cycle is placed in the record that starts and only later
reports are held for the next one. ``busy_o`` is high while any storage slot
is live, a record is on the bus or one is queued, and the control unit folds
it into ``STATUS.busy``.

The candidate beats of each storage slot are a ``ym_ram_1p`` of 64 words of
256 bits, built from the 64 x 256 RAM macro (52 words are used). The event
fields, the four sums and event-sums beats (DR-05, DR-15) and the held jet,
isolation and tau beats are flops. The assertions of ``ym_out_store`` check that a
token finds its storage free, that beats arrive in order, that no RAM is
written and read in one cycle or written by the candidate beats and the jets
at once, that the four jet, isolation and tau writes of one event are not
overlapped by another event's, and that a clear frees every storage slot not
yet released. Those of ``ym_out_egress`` check that a record frees or drops
only its own storage.

``ym_stream_egress`` is shared by the record packer and the top-N packer. It
is set by the beat width, the number of labels (storage slots or buffers), the
number of beats, the deadline and the trailer type. The packer that uses it
drives the header of the record about to start and the content of the next
beat, and the egress adds the trailer. To keep the age compare and the open
count out of the drop, start and cut decisions, the egress registers one due
flag per label a cycle ahead. Its assertions check that a beat is stable until
accepted, that ``tvalid`` stays high within a record, that each release leaves
as one record or one drop, that records do not interleave, that the trailer's
``beats_sent`` matches the beats accepted, that a due record never starts,
that a release never lands on a label whose record still waits, and that an
open count stays in range and is nonzero at each release of its label. Two
more groups check the queue without slot counts, which would alias. The
owner checks (``a_send_needed_as_owner``, ``a_queue_needed_as_owner``) count
the opens and the releases of each label in as many bits as the open count
has, and check that wherever the open count decides a cut or a drop, the
storage is needed back exactly when the two counts differ. The order checks
(``a_start_in_release_order``, ``a_drop_in_release_order``) number the
releases in a counter that holds more values than the queue holds records,
and check that records start or are dropped in release order, each exactly
once. Both hold
for a record held over any number of slots, and across a stop and a start
of the timer.

ym_topn
-------

The top-N unit sends a short record for each event with the 16 candidates of
highest weighted pt. It takes the rotation's output, the same candidate beats
and token that the record packer and the sum tree take, and drives a 64-bit
AXI4-Stream master of its own. The number of entries is ``Cfg.topn`` (16 in
both builds), and a record is ``topn_beats(Cfg)`` = 18 beats long: a header,
16 entry beats and a trailer.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``ym_topn_sort``
     - The streaming sorter: a list of 16 entries, the token's event fields and
       the copy pulse
   * - ``ym_topn_pack``
     - The two output buffers, the header and the entry beats, with the
       release queue, cut, drop, output register, trailer and CRC in a
       ``ym_stream_egress``

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - R + 160
     - Clear the list, take the event fields from the token and insert the two
       candidates of beat 0
   * - R + 160 + k
     - Insert both candidates of beat k into the list
   * - R + 208
     - Copy the list, the event fields and the number of entries into buffer
       slot count mod 2
   * - R + 210 (release)
     - Offer the header on an idle bus, or keep the record waiting behind the
       one being sent
   * - Each accepted beat
     - Drive the next entry from the buffer, or the trailer after entry 16 or
       after a cut

The sorter compares each candidate's pt with all 16 entries in parallel. An
entry at or above the candidate stays ahead of it, so the compare results form
a thermometer code and a candidate's position is the number of ones. The upper
candidate also counts the lower one when the lower enters with a pt at or
above its own. Each new entry is then selected from five sources: the lower
candidate, the upper candidate, or the old entry at the same position, one
above or two above. Ties keep the lower slot ahead, because an entry already in
the list always comes from a lower slot and the lower half of a beat is
inserted first. A candidate with pt 0 never enters, and an unlocked event
keeps an empty list. The insertion is one cycle of logic (a 14-bit compare
tree, a small decode and a five-way select), so the compare results are not
registered. The entries are compared as registered, and a token clears the
results afterwards, which keeps the token and the clear off the compare
inputs.

The list of beat 47 is complete at R + 208 and is copied in that cycle into
buffer slot count mod 2, together with the slot, event number (zero when
unlocked), locked, bank and the number of entries. The sorter is therefore
free 16 cycles before the next event's first beat. The two buffers are flops
(2 x 16 x 64 bits) and the entries are kept in the record's own format, so
an entry beat is read straight from the buffer.

At ``sched_i.topn_emit`` the record of ``topn_emit_slot`` is released. The
record is empty unless its buffer holds a list that is not yet released and
is tagged with that slot count. A list is missing when the event was lost to a
clear or an upset removed its token, and then the buffer may still hold the
list of slot s - 2. That list was released already and carries another tag, so
it is never sent under the header of slot s. A record released onto an idle bus
is offered in its release cycle with the header driven from the buffer
registers. Otherwise it waits in the release queue and starts in the cycle the
trailer of the record before it is accepted. The header's
``dropped_records`` and ``prev_truncated`` are latched when a record starts,
and a drop or cut in that same cycle is counted toward the next record. The
trailer holds the CRC-32 of the beats sent (``ym_crc32`` at 64 bits, so you
can check it with zlib's ``crc32`` over the beats taken as 8 bytes each, least
significant byte first) and ``beats_sent``, which is 17 for a whole record.
``tlast`` marks the trailer, and the version field is ``RecordVersion``
(0x17).

The buffer of slot s is written again by the copy of slot s + 2, 126 cycles
after slot s's release. A record that finishes within those 126 cycles is
never cut, which allows 108 stall cycles in a burst and 46 per slot in the
long run. The cut and the drop do not wait for the copy, because a clear may
lose the event of slot s + 2 and leave nothing to copy. Each buffer has an age
counter, started at its release and held at 126, and an open count of the
active slots of its parity that have started and are not yet released. The
open count rises at ``sched_i.slot_start`` when ``sched_i.accept`` is set and
falls at the buffer's release. Records are released in slot order, so after
the release of slot s the count is nonzero exactly when a later active slot of
the same parity has started. A record is due once its buffer's age is 126 and
its open count is nonzero. The count never exceeds 4, because a release comes
at most 434 cycles after its slot start, and it is 3 bits wide.

Slot counts are not compared to find a due record. A count repeats after
65,536 slots, so a record that waits that long behind a stalled one would match
the later slot and never be due, and that slot's release would overwrite it.
Slot s + 2 starts at least 276 cycles before the deadline, so in every cycle
from 126 cycles after the release a record is due exactly when a later active
slot shares its buffer, whether that slot's event is locked, unlocked or lost.

A due record on the bus is cut unless its trailer is already offered. The beat
on the bus is held in the output register until it is accepted, and a trailer
with ``truncated`` set follows, so the list can be overwritten under it. A due
record that has not started is dropped, at most one per cycle and the older
first, and a due record is never started. A burst of 109 stall cycles starting
within the record still ends whole, because the trailer is on the bus at the
deadline, and a burst of 110 is the first to cut. When the block is disabled
after slot s + 1, no slot takes the buffer, and the record waits for the
consumer however long it stalls. Note that a slot s + 4 that is active with
slot s + 2 inactive also makes the record of slot s due, because that slot
would overwrite the list.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Meaning
   * - ``release_token_o``
     - One-cycle pulse at the release of a record that is not empty, checked
       by the watchdog
   * - ``cut_o``
     - One pulse per cut record, counted in ``TOPN_CUTS``
   * - ``drop_o``
     - One pulse per dropped record, counted in ``TOPN_DROPS``
   * - ``busy_o``
     - High while an event is in the sorter, a buffer holds a record not yet
       released, a record waits or a record is on the bus

A watchdog clear in cycle T resets the sorter, which ignores the rotation's
beats until the next token (a token in cycle T is discarded), and suppresses
the copy if it falls in T. It also frees every buffer whose record is released
after T, so that release sends an empty record. Records released at or before
T are kept, whether they wait or are on the bus, and ``tvalid`` never drops
within a record. The clear leaves the age counters and the open counts,
because they follow the slot timer, which the clear keeps. While ``rst_ni`` is low, ``tvalid`` is low. The list and the
buffers are not reset, because the control state decides when they are read.

The assertions of ``ym_topn_sort`` check that the list stays sorted with ties
by the lower slot, that every unused entry is zero, and that each insertion
gives the same list as two inserts done one after the other. Those of
``ym_topn_pack`` check that an empty record sends zero fields and entries,
that a buffer is never written under a record on the bus without cutting it
or under a waiting record without dropping it, and that a started record's
list carries its slot. The stream checks of the shared egress apply as
well. ``ym_topn`` checks that the unit is idle
after a clear when nothing was on the bus or waiting. At elaboration it checks
that the copy at R + 208 lands before the release at R + 210 and that the
budgets of 108 and 46 stall cycles follow from the package constants. The
proof in ``formal/topn`` shows that exactly one record or drop leaves per
release, with the clear and the consumer's ready left free.

ym_ctrl
-------

The control unit holds the APB registers, the static settings, the two
settings banks, the bank switch state and the interrupt status. It
instantiates ``ym_ctrl_regs`` (the static settings and both banks, with their
decode, read-back and range check), ``ym_ctrl_timer`` (slot timer, schedule,
``STATUS.busy`` and the sync check) and ``ym_ctrl_counters`` (the 96 drop
counters and the event counters).

The timer forms three pulses for every active slot, each with the slot count
of that slot.

.. list-table::
   :header-rows: 1

   * - Pulse
     - Cycle
   * - ``sched.readout``
     - slot start + L - 284
   * - ``sched.topn_emit``
     - slot start + L - 74
   * - ``sched.emit``
     - slot start + L

Each offset is split into whole slots and a phase. A pulse is decided one
cycle ahead from the phase and from a shift register that holds, for the last
eight slot starts, whether the slot was active. The top-N offset is at least
278 cycles and never reaches the slot that is starting, whose bit is not yet
known a cycle ahead. ``STATUS.busy`` is set while an active slot waits for its
release and while either output stream reports busy (``out_busy_i`` from the
record packer, ``topn_busy_i`` from ``ym_topn``). The timer stops only when
the block is disabled and not busy. It therefore also waits for the top-N
record of the last active slot to be sent, cut or dropped.

APB has no wait states out of reset (see Clock and reset). The decode, the
range check of the merged value, the old register word and the switch-pending
flag are all registered in the setup phase, so ``pslverr_o`` and the register
writes of the access phase start from flops. The range check covers
``LATENCY``, ``RELOCK``, ``TIMEOUT`` and ``CASCADE_WINDOW``, and the banked
registers with a range: ``JET_SEED_PT``, ``JET_CONE_DR2``, the seven
isolation settings from ``ISO_E_PT`` to ``ISO_TAU_INNER_DR2``,
``TAU_SIGNAL_DR2`` and ``TAU_PI0_PT``. ``TAU_ISO_REL`` takes every value of
its eight bits, and ``JET_CAL_CTRL`` every value of its enable and shift. The
check compares only the field bits of the merged word, so reserved bits
written as ones never cause a refusal. Every ranged setting is checked in
parallel, each on the write data merged with its current value, and the
decoded address only selects one result in front of the flop. This keeps the
address decode and the read mux off the path into the comparators, because
``paddr_i`` arrives late in the setup cycle.

The read data is built in the same way (DR-32). Every word that a read can
return, from the registers, the counters, the status and both banks, is
formed in parallel from the current state. A one-hot decode of ``paddr_i``
selects one of them through a balanced OR tree in front of the read flop at
the end of the setup phase. A chain of priority muxes behind the decode
missed timing from ``paddr_i``. A read therefore still returns the value of
its setup cycle, and the late ``paddr_i`` drives only the select. A select
registered in the setup phase with the data chosen in the access phase would
also shorten the path, but it would return each register one cycle late, for
example ``SLOT_COUNT`` n + 1 for a read whose setup phase falls at phase 63 of
slot n.

Only the two table words join in the access phase. The weight table and the
calibration table are read from their RAMs in the setup phase, and their read
data, valid in the access phase, is ORed into ``prdata_o``, where the read
flop holds zero. The same read gives a partial-strobe write the old word to
merge with, and the merged word is written in the access phase. The control
unit enables a table RAM only in a setup phase with no switch pending, or in
the access phase of a write with no switch pending in either phase, and only
the staging bank's RAM. A banked write, a table write and a table read are
all refused when a switch is pending in either phase, because the staging
bank can flip between them. A table write whose switch is pending only in
its setup phase must be refused too, because that setup phase read no old
word to merge with.

The calibration table is reached through the ``jtab`` port of the jet unit
in the same way as the weight table through the weight unit's port. The
control unit raises ``jtab_req_o`` under these rules for a ``JET_CAL`` word,
with ``jtab_bank_o`` naming the staging bank and ``jtab_addr_o`` the word
(``paddr_i[9:2]``). ``jtab_wdata_o`` carries the merged APB word with its
factors moved from bits [11:0] and [27:16] to the RAM's bits [11:0] and
[23:12], and ``jtab_rdata_i`` is moved back on a read, with the other bits
read as zero.

The bank switch has four flags. ``COMMIT`` sets the switch pending. The
aligner takes it at the read-out of the first locked event at or after the
named number, and the control unit flips the active bank at once. The switch
stays pending until that event's record is released, or until the block goes
idle if no event takes it. A ``COMMIT`` accepted in a cycle in which
``STATUS.busy`` is clear also sets the fourth flag, which completes the switch
in the next cycle. Busy itself cannot be used there, because a
``slot_sync_i`` pulse that starts the timer in the commit's cycle sets busy in
the next one. Every unit reads its settings from the bank named
by the event's token, latched when the token arrives.

The drop counters register each report with its link and reason decoded, add
the reports of one counter in groups of four, and then add the groups into the
saturating 16-bit counter. Each counter adds only the ports of the unit that
decides its reason, which keeps the adders small. A ``COUNTER_CLEAR`` loads
each drop counter with the increment that it adds in the clear cycle, and the
reports still in the two stages are counted after the clear. The single-event counters
(``SYNC_ERRORS``, ``RECORD_DROPS``, ``RECORD_CUTS``, ``CASCADE_DISCARDS``,
``WATCHDOG_COUNT``, ``TOPN_CUTS`` and ``TOPN_DROPS``) add one per pulse, and a
pulse in the cycle of ``COUNTER_CLEAR`` is kept. ``TOPN_CUTS`` (0x068) and
``TOPN_DROPS`` (0x06C) count the ``cut_o`` and ``drop_o`` pulses of
``ym_topn``, which also set ``IRQ_STATUS`` bits 6 and 7 in the next cycle.
Interrupt status bits are sticky, and a bit set in the cycle of its clear
stays set.

The watchdog is ``ym_ctrl_watchdog``. It tracks the last five read-outs with
their age and slot, which predicts the fixed-offset tokens (aligner, decode,
store, linker, weights, rotation, top-N release at R + 210, jets and release)
and opens the sum tree window of each event from C + 2 to close + 2. The prediction of the jet token
at R + 248 also leaves as ``jet_due_o`` and tells the record packer in which
cycle to take jets. It is held low in the clear cycle, in which the read-outs
that could be due are forgotten. The MET token is checked against a 24-cycle
delay line fed by every sum tree token, and the end of that line
(``met_due_o``) also tells the record packer in which cycle to take a MET. Any
mismatch sets a pending flag, and the clear is a one-cycle pulse from a flop
at the next phase 0, or in the next cycle when the timer is stopped. The timer
reports ahead of time whether the next cycle is phase 0 or stopped, so the
pulse needs no decode of its own. At the clear, every read-out older than one
cycle is forgotten, so the tokens of lost events are never predicted again.
The top-N token comes 74 cycles before the release, and a clear can lose an
event whose top-N record has already left. That record stands, and its token
was predicted and checked as usual.
The isolation sums travel with the jets, so the jet token at R + 248 covers
them and the watchdog has no token of its own for them.

The accounting keeps eight entries, indexed by slot modulo 8, from the
aligner's token to the release, because up to five events are in flight from
R + 2 to the release at R + 284. Each holds the received count of every link and the
objects not yet dropped, which start as received minus the token's dropped
count and fall with every decode and cap report while the event is the newest
one. At the clear the received counts of the lost events are added to the
carry, which the aligner adds to the token it forms at its next cut. The
carry takes the lost count as one sum of the carry, the running sum, the
release, the align and the replaced entry, so no add waits on another. The
aligner's token is predicted into a flop one cycle ahead, because it gates the
align terms of the sum. The released and the replaced entries are picked by
their slot bits and gated after the pick, so no decoded select drives the 72
bits of the entries. The one sum equals the carry plus the next running sum
only while the running sum holds the received counts of the entries in
flight. An assertion checks that in every cycle for the first and the last
link, and another checks that each clear adds the carry and the next running
sum. The stale
counts are summed three cycles later, once the reports of cycle T are in, and
go to the counters as one report per link. A ``COUNTER_CLEAR`` after T keeps
them like any other report still on its way to a counter.

The storage is flops: the static register set, two ``ym_bank_t`` banks and 96
counters of 16 bits. The assertions check the APB phases and address
stability, that static settings change only while disabled and idle, that the
registers of the active bank do not change, that a take comes only while a
switch is pending, that a pending switch refuses bank writes, and that every
accepted settings write is in range. They also check that the read decode is
one-hot, that the parallel range check of the addressed setting equals the
check of its selected word, that a table RAM is enabled only in the phases
given above and never for both tables at once, and that a table access whose
setup phase saw a switch pending is refused and reads zero. The timer checks
the latency range, the pending count and single-cycle read-out, top-N release
and release pulses.

Storage
=======

``ym_ram_1p`` and ``ym_ram_1r1w`` are the only RAM wrappers. An array of up to
4096 bits is built from flops inside the wrapper. A larger array maps to the
one macro of that shape, and any other shape stops elaboration with an error.
The one exception is the 256 x 24 calibration table, which ``ym_ram_1p`` places
in the 256 x 32 macro with the top 8 bits unused.
The simulation models of the macros are in ``rtl/macros``.

.. list-table:: Storage, full configuration
   :header-rows: 1
   :widths: 26 18 22 12 22

   * - Array
     - Unit
     - Size
     - Wrapper
     - Built from
   * - Link buffers, links 0 to 3
     - ``ym_align_link``
     - 4 x 128 x 64
     - ``ym_ram_1r1w``
     - ``fakeregfile_128x64``
   * - Link buffer, link 4
     - ``ym_align_link``
     - 64 x 64
     - ``ym_ram_1r1w``
     - flops
   * - Link buffer, link 5
     - ``ym_align_link``
     - 4 x 64
     - ``ym_ram_1r1w``
     - flops
   * - Collection banks
     - ``ym_obj_store``
     - 2 x (64 + 64 + 16) x 53
     - none
     - flops
   * - Cluster and muon units
     - ``ym_pf_link``
     - 2 x (40 + 8) x 61
     - none
     - flops
   * - Charged slots
     - ``ym_pu_cand_buf``
     - 2 x 48 x 61
     - ``ym_ram_1r1w``
     - flops
   * - Neutral and muon slots
     - ``ym_pu_cand_buf``
     - 2 x (40 x 51 + 8 x 60)
     - none
     - flops
   * - Weight tables
     - ``ym_pu_weight``
     - 2 x 256 x 32
     - ``ym_ram_1p``
     - ``fakeram7_256x32``
   * - Jet calibration tables
     - ``ym_jet_calib``
     - 2 x 256 x 24
     - ``ym_ram_1p``
     - ``fakeram7_256x32``
   * - Record candidate and jet beats
     - ``ym_out_pack``
     - 4 x 64 x 256
     - ``ym_ram_1p``
     - ``fakeram7_64x256``
   * - Record event fields, sums and event sums
     - ``ym_out_pack``
     - 4 x (238 + 183 + 256)
     - none
     - flops
   * - Held jet, isolation and tau beats
     - ``ym_out_pack``
     - 244 + 208 + 176
     - none
     - flops
   * - Drop counters
     - ``ym_ctrl_counters``
     - 96 x 16
     - none
     - flops

The full configuration therefore uses twelve macros and the reduced one eight
(the link buffers of the reduced configuration fit in flops).

Build configurations
====================

The sizes are one ``ym_cfg_t`` parameter, ``Cfg``, of ``ym_top``, and the
units that depend on them take it too. The schedule, the record layout and the
register map are the same in both configurations. Slots beyond a collection's
cap are sent as empty candidates, and muon slot m is always on beat 40 + m.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - ``YmCfgFull``
     - ``YmCfgReduced``
   * - Collection caps (tracks, clusters, muons)
     - 48, 40, 8
     - 8, 8, 2
   * - Link caps (track, cluster, muon links)
     - 32, 32, 16
     - 8, 8, 4
   * - Sort sizes (tracks, clusters, muons)
     - 64, 64, 16
     - 16, 16, 4

The full configuration is the one the interface specification describes. It is
the default of ``ym_top`` and is read through ``rtl/ym_sim.f`` for simulation
(with the macro models) and ``rtl/ym_syn.f`` for synthesis. The reduced
configuration is the layout build. ``ym_top_pnr`` instantiates ``ym_top`` with
``YmCfgReduced`` and is read through ``rtl/ym_pnr.f``. The unit tests of
``ym_obj_store``, ``ym_pf_link`` and ``ym_pu_weight`` run both configurations.
Each sort size must match the links of its collection and the cluster cap must
be even, and elaboration stops if a configuration breaks either rule.

All three lists contain ``ym_clear_track``, the checker that follows a clear
for the assertions of ``ym_unpack``, ``ym_pf_link`` and ``ym_pu_weight``. It is
instantiated only when ``SYNTHESIS`` is not defined, so synthesis reads the
file but builds no logic from it.
