==========================
yurt-met verification plan
==========================

yurt-met is verified bottom up against references written from the interface
specification rather than from the RTL. Every unit has its own testbench in
``dv/units``, which drives the unit's ports cycle by cycle, compares its
outputs in each cycle with a reference (a Python script that uses plain
integers, zlib and numpy, or a model inside the testbench), and runs with the
RTL's concurrent assertions enabled. Each unit test runs once in Verilator and
once in the four-state simulator. The top-level testbench drives the whole
block through its ports with link transmitters, an upstream neighbour, a
record consumer and an APB master. It compares each record beat, cascade
transfer and APB response with a cycle-stepped model of the specification, and
a separate script checks the records again with floating point and zlib.
Formal proofs, planted faults (mutants) and code coverage measure how much the
tests see. Every test prints its progress and ends with a ``PASS`` line, and a
test that cannot run is a failure.

Unit tests
==========

``make test`` runs each folder of ``dv/units`` through ``dv/run_unit.sh``,
once in each simulator with seed 1, and once more in the four-state simulator
with seed 2. The seed is passed as the simulator's own seed, as ``+seed`` to
the testbench and as the second argument of ``gen.py``. A testbench that seeds
its own generator mixes ``+seed`` into its fixed seed through
``dv/units/ym_unit_seed.svh``, which keeps the stream of seed 1 unchanged. If
the folder has a ``gen.py``, the script writes the stimulus and expected values
first and passes their folder to the testbench as ``+cases``. A test passes
only if it prints ``PASS tb_<unit>``. The log of each run is
``build/units/<unit>/<simulator>.log``, or ``<simulator>.s2.log`` for seed 2.
You can run seed 2 in Verilator by hand with
``make build/results/unit.<unit>.verilator.s2``. The Verilator model of a
unit test is compiled at ``-O0``, because its build takes minutes and its run
only seconds. The testbenches of
``ym_obj_store``, ``ym_pf_link`` and ``ym_pu_weight`` run the full and the
reduced configuration side by side. The testbenches of ``ym_obj_store``,
``ym_cordic_xy``, ``ym_sum_tree``, ``ym_met_mag`` and ``ym_out_pack`` also
apply pipeline clears at chosen points of an event and at random, and check
that nothing of a lost event leaves after the clear.

.. list-table::
   :header-rows: 1
   :widths: 14 20 28 24 14

   * - Folder
     - Unit under test
     - Stimulus
     - Checks
     - Reference
   * - ``ym_link_rx``
     - ``ym_link_rx`` with link caps 32 and 1
     - 14 phases of port words: good frames back to back and with gaps, empty
       frames, short, long and lost trailers, CRC errors, timeouts at
       ``TIMEOUT`` 16, 3, 1 and 255, garbage, headers that are not valid,
       over-cap counts up to 4095, a disabled link, 300 random frames
     - Each field of the receiver report in each cycle, and that each
       outcome occurred
     - ``gen.py``, a parser written from the Frame reception section, with
       zlib's CRC
   * - ``ym_crc32``
     - ``ym_crc32`` at 64 and 256 bits
     - 2000 single steps from random states and 200 whole messages per width
     - The next state and the final CRC
     - zlib, through ``gen.py``
   * - ``ym_event_align``
     - ``ym_event_align`` with its link buffers
     - Receiver reports and the schedule. A directed run at D = 128 (majority
       lock, header phase sweep, completion one cycle before and at the
       read-out, a link that resumes mid-frame, duplicates, out-of-window
       headers, every frame fault, frames that outlast the read-out), then
       random runs at D = 68, 170, 190, 191 and 224, with bank commits before,
       in and after the named slot. Pipeline clears at phase 0 of every ninth
       slot, so that read-outs start with the clear, one cycle and two cycles
       before it and in the middle of their lanes, and one clear while the
       timer is stopped. A clear carry at every cut, some near 4095
     - Token fields, raw lanes, drop reports, the switch and
       late commit, and that the counters and carries balance the records per
       link
     - A model of the Alignment section in the testbench
   * - ``ym_unpack``
     - ``ym_unpack``
     - 400 events with random settings in both banks, fields near every cut
       edge, junk in the unused bits, dropped counts near 4095. A clear in
       every eighth event: with the token, 1, 2, 16, 33, 34 and 50 cycles
       after it or at random, followed by the next event at once or a slot
       later with the cleared event's words still arriving
     - Object lanes, drop reports, the outgoing token with its vertex and
       dropped counts, and that nothing of a cleared event leaves after the
       clear
     - A model of the Object decode section in the testbench
   * - ``ym_bitonic_sorter``
     - ``ym_bitonic_sorter``, N = 64, 16 and 4
     - 300 to 400 sets per size, with the store's key and with keys that
       mostly tie
     - Output order and latency
     - A stable insertion sort
   * - ``ym_obj_store``
     - ``ym_obj_store``, both configurations
     - 300 events each
     - Cluster, muon and track streams in rank order, cap drops, token
     - A model of the Collections section in the testbench
   * - ``ym_pf_link``
     - ``ym_pf_link``, both configurations
     - Phases: phi seam, clamp edges, distance ties, energy test, residuals,
       muon claims, sparse events, gaps, back-to-back full events, 50 random
       events, 16 clears at the load start, during the load, at the first
       track, early and in the middle of the stream, at the last result, at
       the neutrals and at random, followed by the next event at once or a
       slot later, with or without the cleared events' words
     - Track results and their distances, neutrals and muons, token, and that
       nothing of a cleared event leaves after the clear
     - A model of the Linking section, itself checked against distances
       worked by hand
   * - ``ym_pu_weight``
     - ``ym_pu_weight`` with its buffer, accumulators and tables, both
       configurations
     - 172 events (full) and 178 (reduced): vertex and cone edges in both
       banks, claimed muons at the vertex window edges in events that switch
       bank one slot apart, zones, sums
       aimed at index 0 and 255, clamped table bytes, claimed and standalone
       muons, an unlocked event, back-to-back events, APB traffic to the other
       bank throughout. 18 clears: with the first result, early, among the
       tracks, with the neutrals, at the table read, at the first beat, with
       the next event's first result, among the beats, at the last beat and
       at random, followed by the next event at once or later, with or
       without the cleared events' inputs
     - Every candidate beat bit for bit (the ``vertex`` bit included), token,
       weight table read-back, and
       that nothing of a cleared event leaves after the clear
     - ``gen.py``, the Weights section in Python integers
   * - ``ym_cordic_xy``
     - ``ym_cordic_xy``
     - 10528 beats back to back: pT 0, 1 and 16383 at the seam and quadrant
       angles, sweeps, 8000 random
     - px and py exact, the other fields unchanged, the ``vertex`` bit set and
       clear among them, tokens
     - ``gen.py``, the Candidate momentum algorithm in numpy, checked within
       2 LSB of cos and sin
   * - ``ym_sum_tree``
     - Eight ``ym_sum_tree`` instances wired as a chain
     - Phases: random and full-scale events, a partial with a wrong number,
       early, second early, late and repeated partials, windows of 0 and 35,
       merged sums past their width, HT sums saturating alone and arriving
       saturated from upstream, a held partial carrying HT sums, unlocked
       events, jets dropped, sent with another slot, early and late. Event
       numbers start at 0xFFFA to cross the wrap
     - Merge reports, ``cascade_o`` transfers and discards,
       and the required number of merges, incomplete, saturated and HT
       saturated events per phase
     - A cycle model of the Sums and cascade section in the testbench
   * - ``ym_met_mag``
     - ``ym_met_mag``
     - 9795 reports, each a MET and an MHT vector: zero and small sums, axes
       and diagonals, random sums over the full range, the saturation edge,
       angles within one step of a rounding edge
     - Magnitude, overflow and angle exact, and within the error bounds of
       the specification
     - ``gen.py``, the Missing transverse energy algorithms in numpy
   * - ``ym_out_pack``
     - ``ym_out_pack`` with its RAMs
     - Random stalls at L = 384, L = 352 and L = 508, bursts of 69, 70 and 71
       stall cycles, 9 and 10 stall cycles per slot, a MET between the sums
       and event-sums beats, slot counts that wrap, a long stall with cuts and
       drops
     - Every beat, the cycle of each first offer, each cut and drop, the CRC
       step
     - A model of the Record format section in the testbench, zlib vectors
       from ``gen.py``
   * - ``ym_ctrl``
     - ``ym_ctrl`` with stand-ins for the aligner and the record packer
     - Every register and access type, byte strobes, range limits, the
       schedule at L = 352, 384 and 508, the HT settings in both banks,
       commits before and after the
       read-out and at idle, counter saturation and clear, interrupts. For
       the watchdog, a missing and a spurious token at every step, sum tree
       tokens inside and outside the merge windows, misses at phase 63 and
       phase 0, several misses before one clear, two clears one slot apart
       whose events hold objects on every link (a directed count per link and
       slot), a clear of events with over 1500 objects per link, clears while
       disabled and while stopped, and a switch whose event is lost
     - Read data, ``pslverr_o``, read-out and release cycles, counters,
       ``irq_o``, the cycle of each clear, ``WATCHDOG_COUNT``, the carry of
       every link in every cycle and after each of the two clears, the carry
       saturated at 4095, and the ``STALE`` counts
     - Expected values in the testbench
   * - ``ym_top_regs``
     - ``ym_top``
     - Register map at reset, static writes while enabled and busy, timer
       start, syncs at other phases, disable in mid-slot, a commit while
       running, a realign on a shifted sync grid, L at both limits, a reset in
       the middle of a record
     - Outputs in reset, read data and errors, the slot, version and
       ``sync_error`` of every record header, its first offer at slot start +
       L
     - Expected values in the testbench
   * - ``ym_ram_1p``
     - Four ``ym_ram_1p`` (flops and both macros)
     - 20000 cycles of random traffic
     - Every read
     - An array in the testbench
   * - ``ym_ram_1r1w``
     - Three ``ym_ram_1r1w`` (flops and the macro)
     - 20000 cycles of random traffic, one read in four at the written address
     - Every read, including the old word on a same-address write
     - An array in the testbench
   * - ``ym_reset_sync``
     - ``ym_reset_sync``
     - 50 resets at random points of the clock period
     - Assertion at once and release after two edges
     - The testbench

Top-level environment
=====================

``dv/top/tb_top.sv`` instantiates ``ym_top`` in the full configuration. Once
per clock edge it samples the input ports, steps the model with the sample,
checks the outputs, and drives the next cycle's inputs. The test is chosen
with ``+test=NAME``. ``+dump=FILE`` writes the records for the independent
check.

The testbench is split into a harness and the test sequences. ``tb_top.sv``
holds the harness: the clock and reset, the DUT, the per-edge sampling with
the link transmitters, the APB master, the two consumers and the upstream
neighbour, the token checks, the end-of-test counter checks and the test
body. The classes it uses (transmitters, case files, the upstream source and
both scoreboards) are in ``dv/top/ym_env_pkg.sv``, with the top-N scoreboard
in ``dv/top/ym_topn_board.svh``. The other parts are included into the module,
so they share its signals and state.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Contents
   * - ``tb_top_checks.svh``
     - Jet, HT and vertex checks formed again from each record's own
       candidates
   * - ``tb_top_cover.svh``
     - The cover properties
   * - ``tb_top_stimulus.svh``
     - APB helpers, bank settings, configuration, frame plans, slots and the
       per-slot actions of every test
   * - ``tb_top_settings.svh``
     - Defaults and case file of each test
   * - ``tb_top_watchdog_tests.svh``
     - Token upsets, watchdog and commit sequences
   * - ``tb_top_jets_tests.svh``
     - Jet and HT setting switches, range probes and their checks
   * - ``tb_top_trkmet_tests.svh``
     - ``PV_DZ`` switches and the ``DEFAULT_Z0`` runs
   * - ``tb_top_iso_tests.svh``
     - Isolation settings, switches, probes and clears
   * - ``tb_top_tau_tests.svh``
     - Tau settings, switches and clears, and the tau beat formed again from
       each record's own candidates
   * - ``tb_top_backpressure_tests.svh``
     - Planned outcome of the record stall bursts
   * - ``tb_top_regs_tests.svh``
     - Static writes and commits around the cycle ``STATUS.busy`` clears, and
       the reset values and range probes of the tau settings
   * - ``tb_top_topn_tests.svh``
     - Top-N stall bursts, clears around top-N records, and the top-N
       latency and case checks

Every part is included with its path from the top of the repository, so both
simulators must run from there. The parts are listed in ``TOP_DV_INCLUDES`` of
``dv/top/tests.mk`` for the build dependencies only, because they are never
compiled on their own.

Link transmitters
-----------------

Each link has a ``ym_link_tx`` (``dv/top/ym_env_pkg.sv``) that queues the
words of one frame per slot, with the header at a chosen phase (the skew) and
a correct CRC. A frame plan adds one fault.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Fault hook
     - Effect
   * - ``FrameCrc``
     - One CRC bit flipped
   * - ``FrameShort``
     - ``tlast`` on an object word
   * - ``FrameLostTrailer``
     - The trailer left out, sent without ``tlast``, or left out with the
       whole frame sent again
   * - ``FrameTimeout``
     - A 40-cycle gap inside the frame
   * - ``FrameSlow``
     - A 6-cycle gap before every object, so the frame outlasts its read-out
   * - ``FrameOvercap``
     - Objects added past the link cap
   * - ``FrameSilent``
     - No frame
   * - ``FrameResumeMid``
     - No header, and the first objects left out, as if the link came back in
       the middle of a frame
   * - ``FrameDuplicate``
     - The frame sent twice in one window
   * - ``FrameEventOffset``
     - The event number moved by the given amount
   * - ``FrameGarbage``
     - Random words ahead of the header
   * - ``FrameWindow``
     - A skew that puts the header after phase 31

The objects come from the case files of ``dv/tests/cases``, made by
``dv/tests/gen_events.py`` (``full``, ``random``, ``seam``, ``saturated`` and
the jet and isolation files below). Each pass through a case file rotates the
objects by 409 phi counts, so a long test keeps finding new angles. About a
third of the clusters carry the em bit. The bits are drawn from a generator of
their own, so the other fields of the older case files did not change when the
bit was added.

The jet files are shaped so that the cases happen among the candidates, which
is what the jets see, and not only among the objects sent.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case file
     - Events
   * - ``jets``
     - 60 events, most with every link at its cap, of 6 to 14 narrow jets,
       each with a hard object on most links and soft members within about
       70 counts, 15% of the objects scattered and 15% of the tracks from
       pile-up
   * - ``jets_seam``
     - 60 events, each with a seed within 50 counts of the seam (below 4096
       in even events and above 0 in odd ones), soft members up to 220 counts
       away on both sides, tracks at phi 0 and 4095, tracks 255 and 256 phi
       counts from the seed across the seam, and a second jet seeded on the
       far side of the seam
   * - ``jets_ties``
     - 24 events in four patterns, built for ``JET_SEED_PT`` 50 and
       ``JET_CONE_DR2`` 10001: seed ties between neutral slot 1 and charged
       slot 2 and between a charged slot and muon slot 81, jets of equal pT,
       members at dR2 10000 and non-members at dR2 10001, tied seeds on both
       track links, overlapping cones, twelve isolated seeds, seeds at pT 50
       and 49, and pile-up tracks of zero weight inside a cone
   * - ``jets_saturated``
     - 30 events of 2 to 5 bunched jets with every object at pT 0x3FFF, half
       of them with every link at its cap

In ``jets_ties``, tracks lie at \|eta\| 1100 or below with z0 at the vertex,
clusters at eta 1600 to 1700 and muons at eta 1300, so no track links to a
cluster, adds to its pile-up sum or claims a muon. Each track's weighted pT is
then its own pT, each muon's too, and each cluster's is its pT times 111/128
(the zone 3 byte of weight table word 0), which the generator solves for.

The isolation files place the seeds and their neighbours in the same way.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case file
     - Events
   * - ``iso``
     - 60 light events with up to five electrons (a track on the vertex with
       an em cluster of about its pT on top of it), up to five photons (em
       clusters at \|eta\| 1000 or above), up to four hard tracks for taus,
       two to eight soft objects within 200 counts of each seed, and in one
       event in eight a bunch of five to seven saturated tracks
   * - ``iso_edges``
     - 30 events in five patterns, built for the settings of ``iso_edges``:
       seeds at each threshold and a count below it, neighbours at the inner
       bound, below it, inside the cone and at the cone for every kind, five
       electrons, five photons and four taus, events without a seed, and six
       saturated electrons and six saturated taus close together
   * - ``iso_seam``
     - 24 events in four patterns: a tau and an electron within 10 counts of
       the seam and a photon at phi 4093, each with neighbours across it at
       the bounds of the reset settings, and taus at eta 2047 and -2047 with
       objects at -2048 beside them

In ``iso_edges`` the tracks sit on the vertex, so a track's weighted pT is its
pT. An electron's cluster has exactly the pT of its track, so its residual is 0
and it adds nothing to any sum. Photons sit at eta 1600 with no track within
256 counts, so their weight is 111 as in ``jets_ties``, and their neighbours
are muons, which neither enter a pile-up sum nor get claimed.

The tau files are made by ``dv/top/gen_tau_events.py`` into ``dv/top/cases``.
A tau needs photons within a few tens of counts of its seed track, so the
events of ``tau_edges``, ``tau_seam`` and ``tau_switch`` run with
``LINK_DR2`` 0 and ``CONE_DR2`` 0 in both banks. A track then links only to a
cluster that sits exactly on it, and every cluster has an empty pile-up sum and
the weight of its zone at table index 0. Their photons and neutral hadrons sit
at \|eta\| 1500 or above (zone 3, weight 111), their tracks on the vertex and
their muons more than 16 counts from every track, so the generator knows every
weighted pT and isolation sum.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case file
     - Events
   * - ``tau``
     - 60 light events with one to four tau seeds of pT 60 to 900 (one in
       twenty saturated), each with up to nine soft tracks within 60 counts,
       up to three clusters 33 to 80 counts away in eta (70% of them em),
       and pile-up tracks, muons and neutral hadrons within 120 counts. The
       clusters keep clear of the seed's link distance, so the seed stays a
       tau seed
   * - ``tau_edges``
     - 36 events in nine patterns, built for ``TAU_SIGNAL_DR2`` 2501,
       ``TAU_PI0_PT`` 40, ``TAU_ISO_REL`` 128 and the reset isolation
       settings: a prong and a photon at dR2 2500 and of each kind at 2501,
       with a neutral hadron, a pile-up track and a muon inside the cone,
       photon pT 40 on one tau and 39 on the other, isolation sums equal to
       the tau pT and equal to 255/128 of it, three and four prongs, nine
       prongs, five saturated prongs and five saturated photons, an event
       with no tau seed, a seed at ``ISO_TAU_PT`` 60, and two seeds 30 counts
       apart that share members
   * - ``tau_seam``
     - 24 events with a seed within 20 counts of the seam (below 4096 in even
       events and above 0 in odd ones), prongs, photons and a neutral hadron
       across it, and a second seed near phi 2048
   * - ``tau_switch``
     - 24 events, each with a tau of pT 400 whose only neighbour is a track
       of pT 100 at dR2 10000 (isolation sum 100), and up to two more taus
       with soft prongs and photons

Upstream neighbour, consumer and APB master
-------------------------------------------

When the chain position is above 0, ``ym_cascade_src`` sends one partial per
slot inside the window. One partial in twenty has ``incomplete`` set, one
in twenty ``saturated`` and one in five ``vtx_missing``, and each of its sums
is pushed close to its limit one time in twenty so that the merge saturates. Each partial also carries track
sums, and one in twenty arrives with its track pT sum at full scale and
``trk_saturated`` set. The ``cascade_chain`` test also
sends partials that are early, late, wrongly numbered, doubled, or that land
on the close. The record consumer holds ``rec_tready_i`` low at random, 10% of
cycles by default, and for fixed stretches in ``backpressure_cut``. A second
consumer on the top-N port holds ``topn_tready_i`` low 10% of cycles by
default and not at all in the tests without random record stalls. It draws
from a generator of its own, seeded with ``+topn_seed`` (the test's seed plus
1000 in ``run_top.sh``), so its pattern does not move the other stimulus. Both
consumers can also stall one record for a planned number of cycles from its
first offer. The APB master runs the configuration, range probes, commits and
counter reads.

Reference model
---------------

``ym_model`` (``dv/tlm/ym_model_pkg.sv``) is a transaction-level model of the
specification. The package includes its parts from ``dv/tlm``, one for each
unit of the block.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File
     - Contents
   * - ``ym_model_types.svh``
     - Types, cover points, token stages and register addresses
   * - ``ym_model_math.svh``
     - CRC, rotation, magnitude and angle, pile-up terms, candidate packing
   * - ``ym_model_jets.svh``
     - Seeded-cone jets, their calibration and sort, HT sums, sum merges and
       the top-N entry of a slot
   * - ``ym_model_bank.svh``
     - Settings banks and received frames
   * - ``ym_model_record.svh``
     - The expected record and top-N record
   * - ``ym_model_control.svh``
     - Reset, the per-edge step, the slot timer, the ``STATUS`` bits and release
   * - ``ym_model_watchdog.svh``
     - Token prediction, upsets, clears and the interrupt status
   * - ``ym_model_link.svh``
     - Frame reception, alignment and the read-out
   * - ``ym_model_decode.svh``
     - Decode, cuts, collections and caps
   * - ``ym_model_candidates.svh``
     - Linking, weights, momenta and the local and track sums
   * - ``ym_model_event.svh``
     - Settings bank of an event, record beats, jets and isolation
   * - ``ym_model_cascade.svh``
     - Cascade windows, merges, MET and forwarding
   * - ``ym_model_regs.svh``
     - Register access
   * - ``ym_model_topn.svh``
     - Top-N records and their clears

The isolation sums stay in their own package, ``ym_model_iso_pkg.sv``.
It steps once per clock edge with the sampled inputs and models
the timer, the six receivers, the aligner with its lock and accounting, the
register file with both banks, and the cascade windows. At each read-out it
computes the event in one call (decode, cuts, collections, linking, weights,
momenta, vertex and em bits, local and track sums, jets and isolation sums) and
files the expected record. The record takes
its merged sums and MET when the event's cascade window settles, and its
send-time fields when the port sends it. The jets are formed from the record's
own candidate beats with the settings of the event's bank, by
``cluster_jets``, which the tests can also call. ``calibrate_jets`` then
scales them with the factors of the calibration table that the event's bank
held at its read-out, and ``sort_jets`` orders them by calibrated pT. The
table and ``JET_CAL_CTRL`` of an event are kept with its record. The model
adds the HT sums of the cascade at their full 26 and 27 bits and saturates
only the merged HT fields of the record. The isolation beat is formed
in the same way by ``iso_beat`` in ``dv/tlm/ym_model_iso_pkg.sv``, which the
isolation switch checks call with the testbench's own settings. ``jets_of_slot`` returns the
expected jets of a recent slot, and the scoreboard's ``check_jets`` compares
the jet unit's output with them in a cycle where its token is set. It returns
the expected response of each APB access phase, and predicts ``IRQ_STATUS``
and ``irq_o``. The value a read is expected to return is taken in its setup
phase, and a write is checked in its access phase. Every bit of ``STATUS`` is
predicted in every cycle, and every ``STATUS`` read is compared with the
model, with ``locked`` set from the third cycle of the read-out that locks
the aligner and ``active_bank`` changed from the fourth cycle of the read-out
that takes a switch. For the counters it counts
itself, the model gives its setup-phase value to the test, which compares it
where it reads them. A test can file a token upset with the model (the token,
the cycle, removed or spurious). The model then predicts the miss,
the clear, the lost slots and their empty records, the records whose sums are
lost, the records whose jet token was removed and whose jet beats are
therefore zero, the objects carried into the next event, the ``STALE`` counts
and ``WATCHDOG_COUNT``.

At each read-out the model also files the top-N record of the event, released
74 cycles before its record. It lists the 16 candidate slots of the record
with the highest ``pt`` (ties to the lower slot, ``pt`` 0 left out), with the
header fields taken from the record's header. A clear empties the top-N record
of every lost event whose top-N release comes after the clear and leaves the
others as they are. ``STATUS.busy`` counts both streams, and a top-N record
that the port sends or drops settles its slot as the record does. When the
rotation token of an event is removed and the clear comes after the event's
top-N release, the interface does not say what that top-N record lists, so
the scoreboard checks only its header slot, version and trailer and counts it
apart.

Scoreboard
----------

The testbench and its scoreboard (``ym_scoreboard``) check the following in
every test.

* Outputs are low in reset, ``link_tready_o`` is high out of reset, and
  ``pready_o`` is high in every access phase.
* ``prdata_o`` and ``pslverr_o`` match the model in each access phase, the
  read data as the register stood in the setup phase.
* A record beat stays on the bus, unchanged, until it is accepted.
* Each record belongs to the next expected slot. Records left out before it
  must have been due for a drop.
* A record is first offered at its release, or in the cycle after the
  previous record's trailer.
* A cut comes no earlier than 124 cycles after the release, and a record whose
  storage was needed is not left uncut.
* The cut or drop of a record is decided 124 cycles after its release, and
  that of a top-N record 126 cycles after its release. The model expects its
  ``IRQ_STATUS`` bit (``record_cut``, ``record_drop``, ``topn_cut`` or
  ``topn_drop``) set from the third cycle after the decision until it is
  cleared, and never set by that cause before the decision. Every
  ``IRQ_STATUS`` read and every sample of ``irq_o`` is compared with it.
* Every beat, including the trailer's CRC, equals the model's record.
* In each whole, locked record that passed, the jet beats equal the jets that
  the testbench forms again from the record's own candidate slots with the
  event's settings and calibrates with the event's table and
  ``JET_CAL_CTRL``, and the jet cover points are set on the way. In the
  cycle of each jet token that the model expects, the jet unit's output,
  isolation entries and taus included, equals the model's jets.
* In each whole, locked record that passed and whose jets reached the packer,
  the tau beat equals the taus that the testbench forms again from the
  record's own candidates and isolation entries 6 and 7, with the tau
  settings it wrote for that event and the exact isolation sum of each seed.
* In each whole record, received equals used plus dropped for each link,
  and the local sums equal the sums of the candidates' px and py.
* In each whole record, the ``vertex`` bit and weight of every charged
  candidate and claimed muon follow \|z0 - ``vtx_z0``\| <= ``PV_DZ``, and the
  local ``trk.sum`` of the event-sums beat equals the pT sum of the
  candidates with ``vertex`` set.
* Every ``cascade_o`` transfer comes in the expected cycle with the expected
  value.
* A top-N beat stays on the bus, unchanged, until it is accepted, and
  ``topn_tvalid_o`` never drops inside a top-N record.
* Each top-N record belongs to the next expected slot, and one left out before
  it must have been due for a drop 126 cycles after its release while slot
  s + 2 was active. It is first offered at its release (slot start + L - 74)
  or in the cycle after the previous top-N trailer, and every one offered on
  an idle bus shows exactly that latency.
* A top-N record is cut no earlier than 126 cycles after its release, and
  every beat, including ``dropped_records``, ``prev_truncated`` and the
  trailer, equals the model's record.
* The entries of each whole top-N record equal the list formed again from the
  candidate slots of its main record, when that record is whole and not empty.
* At the end, no record or transfer is owed, ``STATUS`` shows the block idle,
  ``WATCHDOG_COUNT``, ``SYNC_ERRORS``, ``RECORD_CUTS``, ``RECORD_DROPS``,
  ``TOPN_CUTS``, ``TOPN_DROPS`` and ``CASCADE_DISCARDS`` equal the counts of
  the model and the scoreboards, and without cuts or drops
  the ``DROPS`` counters of each link (except ``GARBAGE`` and ``SILENT``) add
  up to the dropped fields of its records.

``dv/tests/check_records.py`` then reads the dump and checks, without the
model, the CRC of each record against zlib over the beats before the trailer,
the record length of at most 57 beats, the version 0x17, the trailer's count
(56 for a whole record) and truncated flag, each candidate's px and py within
2 LSB of pT cos(phi) and pT sin(phi), and the MET, MHT and track MET within
2 LSB of atan2 and within 1.27% + 1 of the hypot. It also forms the jets of
every whole, locked record again with NumPy from that record's candidate beats,
calibrates them with the factors of the event's table and ``JET_CAL_SHIFT``
(1024 when ``JET_CAL_ENABLE`` is clear), orders them by calibrated pT, and
compares every field of the eight jet entries with the jet beats, the factor
field included. From those jets it forms the HT sums for the event's HT
settings and compares them with the local HT of the event-sums beat, and,
where no partial was merged, with the merged HT sums. ``ht_saturated`` must
come with a merged HT field at its limit. Where a merged HT px or py field
saturated, the MHT was formed from the full sums that the record does not
show, so only its overflow is checked. In the same record it finds the vertex candidates
again: the charged candidates with weight 128 and the claimed muons whose z0
lies within ``PV_DZ`` of the header's ``vtx_z0``. Every candidate's ``vertex``
bit must match, every charged candidate's weight must follow the same window,
and the pT, px and py of the vertex candidates must add up to the local track
pT sum of the event-sums beat and, where no partial was merged, to the merged
track sums, with ``trk_saturated`` clear.

The script picks the isolation seeds of each whole, locked record from its
candidate slots in slot order, by ``ctype``, ``vertex``, ``em`` and the
event's seed thresholds, up to three electrons, three photons and two taus.
For each seed it adds the ``pt`` of every other slot with ``pt`` > 0 and
INNER <= dR2 < CONE, with dR2 formed as for the jets, and compares the sum
(saturated at 65535 with ``ovf``), the seed slot and the kind of every entry
of the isolation beat, unused entries included. The isolation beat must be
zero in an empty or unlocked record and in a record whose jets were lost. The
``em`` bit may be set only on charged and neutral candidates, and a charged
candidate with ``em`` set needs a neutral candidate with ``em`` set in the
same record, because the cluster it linked to is in the record. The script
prints the number of isolation entries it checked by kind and how many had
``ovf`` set. It forms both taus of each whole, locked record in the same way
from the record's own candidates, the tau seeds it picked and the event's tau
settings, and compares them with the tau beat, which must be zero where the
isolation beat is.

Ahead of each record the scoreboard writes a line with the event's settings:

.. code-block:: text

   J <jet_seed_pt> <jet_cone_dr2> <jets_lost> <ht_jet_pt> <ht_jet_eta> <pv_dz> <iso_e_pt> <iso_g_pt> <iso_tau_pt> <iso_eg_cone_dr2> <iso_eg_inner_dr2> <iso_tau_cone_dr2> <iso_tau_inner_dr2> <tau_signal_dr2> <tau_pi0_pt> <tau_iso_rel> <jet_cal_enable> <jet_cal_shift> <table>

``jets_lost`` is 1 for a record whose jet token
was removed, whose jet, isolation and tau beats must then be zero. ``table``
is the number of the event's calibration table, which the scoreboard writes
once, before the first record that uses it, as a line ``K <table>`` followed by
the 256 words of ``JET_CAL`` in hexadecimal, as a read returns them. The
numbers run across the scoreboards of the chain bench, which share one dump. A
record without that line, or with a shorter line that ends after
``jets_lost``, ``ht_jet_eta``, ``pv_dz``, ``iso_tau_inner_dr2`` or
``tau_iso_rel``, is checked with the reset values of the settings it lacks,
which leave calibration off. A record without ``pv_dz`` takes the ``vertex``
bits of its claimed muons as sent and skips their window test. The script
prints how many records it checked in each of these ways, how many jets it
calibrated and how many of them took a factor other than 1024 or came to pT 0,
and it ends with the worst angle and magnitude errors of the MET, MHT and
track MET.

Each top-N record is written to the dump as a line ``T <slot> <beats>``,
followed by its 64-bit beats in hexadecimal with the trailer last. The chain
testbench adds the member's chain position as a fourth field, because the
top-N header has no ``chain_pos``. The top-level testbench writes a line
``X`` at every reset, because a reset loses the records in flight. The script
checks every top-N record on its own:

* at most 18 beats, and 17 before the trailer unless ``truncated`` is set;
* the trailer's CRC against zlib over the header and entry beats sent, each
  taken as eight bytes with the least significant byte first, its
  ``beats_sent`` and its reserved bits;
* the version 0x17 and the reserved bits of the header;
* in an empty record, a header with only ``slot``, ``empty``,
  ``dropped_records``, ``prev_truncated`` and ``version`` and all-zero
  entries;
* in an unlocked record, no entries and an event number of 0;
* ``entries`` listed entries in descending ``pt`` with ties to the lower slot,
  each with ``pt`` above 0, a nonzero ``ctype``, a slot below 96 that suits
  its ``ctype`` (charged slots are even, neutral slots odd below 80 and muon
  slots odd from 81), no slot twice and zero reserved bits, followed by
  all-zero entries;
* no ``z0``, ``charge`` or ``vertex`` on a neutral entry and no ``em`` on a
  muon entry.

The script splits the records of each instance into runs. Every record of a
run leaves before the first record of the next, so a run ends at an ``X`` line
and where the slot of either stream goes back. In each run, both streams are
checked in the same way. The first record must count every slot before it as
dropped, which is none when it is slot 0. A later record's
``dropped_records`` cannot exceed the number of slots skipped since the record
before it. ``prev_truncated`` (in the header of a top-N record, in the status
beat of a main record) must equal the ``truncated`` flag of the record before
it, and must be clear in the first.

Each record is then paired with the record of the other stream in the same
instance, run and slot. A record without a partner fails unless the other
stream accounts for the missing one:

* the missing slot lies among the slots skipped before a record of the other
  stream, and that record's ``dropped_records`` counts at least as many
  records as the unpaired ones there (a saturated count of 255 accounts for
  any number);
* or the missing slot comes after the last record of the other stream in a
  run that a reset ended. The last records of a run are never dropped,
  because no later slot needs their storage.

When the main record is whole and not empty, the top-N header must carry
its ``locked``, ``event_num`` and ``bank``, and
the entries must be exactly its 16 candidate slots with the highest ``pt``,
ties to the lower slot and no slot with ``pt`` 0. Every field of an entry
(``pt``, ``eta``, ``phi``, ``z0``, ``charge``, ``ctype``, ``vertex``, ``em``,
``sat`` and ``slot``) must match the candidate. The entries of a cut top-N
record are compared as far as they were sent. A full top-N record beside an
empty main record is accepted, because a watchdog clear can fall between the
two release times, but an empty top-N record beside a main record that is not
empty is a failure.

The check fails when the dump holds no top-N record, when it holds whole
main records and no top-N record pairs with any of them, or, in a chain dump,
when one member's whole main records pair with none of that member's top-N
records. The script prints the
number of top-N records, empty, unlocked and cut ones, the entries checked, the
records and entries compared with their main records, the top-N records kept
beside an empty main record, the records of either kind left without a
partner, how many of those the drop counts and how many a reset account for,
and the drop counts of both streams added up.

Top-level tests
===============

``dv/top/tests.mk`` builds ``tb_top`` once with Verilator and runs each test
as ``make top-NAME`` with its own fixed seed. A test passes when the testbench
prints ``PASS tb_top NAME`` and ``check_records.py`` passes on its dump. The
top-level, reduced and chain benches are compiled at ``-O1``. The top-level
and reduced benches are converted without Verilator's gate optimization
(``-fno-gate``), which takes about four of the five minutes of their
conversion, while the model runs only about a tenth slower without it.
Unless the table says otherwise, a test runs 80 events at L = 384, chain
position 2 with a window of 20, 10% random stalls and the ``random`` case
file. Both banks then hold the reset jet settings (``JET_SEED_PT`` 20 and
``JET_CONE_DR2`` 65536), except the second bank of the commit and watchdog
switch tests, which holds 40 and 40000, and the reset isolation settings,
except in the isolation tests, and the reset tau settings, except in the tau
tests. Calibration is off in both banks and their tables are not written,
except in the calibration tests and ``throughput``. A run of 1000 slots or more stalls at random on at most 8% of cycles
(DR-28), because at 57 beats a 10% rate reaches the 67-cycle burst budget in
runs of thousands of slots. Every test checks the top-N stream beside the
records and ends by printing the number of isolation entries, taus (nonzero
taus compared with the model), top-N records and top-N entries it checked, and
the range of the top-N latency on an idle bus.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus
     - What it adds to the common checks
   * - ``clean_full``
     - 200 events of the ``full`` case file, every link at its cap
     - ``CAP``, ``CUT`` and ``RANGE`` drops, full-rate pipeline
   * - ``clean_random``
     - First event 0xFFC0, so the numbers wrap
     - Event numbers and lock across the wrap
   * - ``random_init``
     - Random first event, and ``ym_top`` starting from random two-state
       values (in Verilator the same build, run with
       ``+verilator+rand+reset+2``)
     - Reset brings every register out of an arbitrary state
   * - ``empty``
     - 40 events with no objects, chain position 0
     - Empty events, head instance
   * - ``latency_min``
     - ``full`` case file, L = 352, chain position 0
     - Shortest read-out delay, and every top-N record on an idle bus at 278
   * - ``latency_max``
     - ``full`` case file, L = 508, chain position 7, window 35
     - Longest delay, W + 3k = 56, and every top-N record on an idle bus at
       434
   * - ``seam``
     - 36 events of the ``seam`` case file
     - Objects across the phi seam and on the rotation quadrant boundaries
   * - ``reset_mid``
     - 30 slots, a reset in mid-traffic, an APB write in the first cycle out
       of reset, then a new run
     - Outputs in reset, recovery, counters restart
   * - ``fault_crc``
     - 15% of frames with a CRC error, 10% with garbage ahead of the header,
       link 2 disabled (``LINK_ENABLE`` 0x3B)
     - ``CRC`` and ``GARBAGE``, a disabled link
   * - ``fault_short``
     - 12% short frames, 8% timeouts, 4% slow frames
     - ``SHORT``, ``TIMEOUT``, ``INCOMPLETE`` and late objects
   * - ``fault_lost_trailer``
     - 21% of frames with a lost trailer, in its three forms
     - ``LONG``, and frames that would merge two events
   * - ``fault_silent``
     - All links silent for three slots, link 2 silent in slots 10 to 13 and
       back in the middle of a frame in slot 14, link 0 out of the window
       every seventh slot, 5% silent frames, a sync at phase 20 of slot 20
     - ``SILENT``, ``WINDOW``, ``GARBAGE``, ``sync_error``
   * - ``fault_skew``
     - ``full`` case file, header phase stepping through 0 to 31 per link
     - Every header phase of the window
   * - ``fault_duplicate``
     - 12% of frames sent twice, 6% with the number moved by 1 to 5 either
       way, ``LINK_ID`` other than the link numbers
     - ``DUPLICATE``, ``SKIPPED``, ``STALE``
   * - ``fault_lock_majority``
     - Link 3 one event behind throughout, links 0 to 2 off by 1000 in slots
       20 to 39, ``RELOCK`` 3
     - Lock by majority, relock away and back
   * - ``fault_overcap``
     - ``full`` case file, 12% of frames over the link cap, a quarter of them
       with a 6-cycle gap before every object
     - ``OVERCAP``, also for frames that outlast their read-out
   * - ``fault_saturated``
     - 60 events of the ``saturated`` case file (every object saturated in
       even events), ``SAT_POLICY`` 0b010101
     - ``SATURATED`` drops and saturated objects kept
   * - ``cascade_chain``
     - Chain position 3, every kind of partial
     - Merges, discards and ``CASCADE_DISCARDS``
   * - ``commit_slot``
     - A commit written in the named slot before its read-out, refused bank
       and table accesses while pending, then a commit written after the
       named read-out
     - Bank switch on time and late, ``late_commit``
   * - ``backpressure_cut``
     - 70 events of the ``full`` case file, 3% random stalls, a 420-cycle
       stall from 20 cycles after the release of slot 18, and a 100-cycle
       stall from 10 cycles after the release of slot 43
     - Cut and dropped records, ``RECORD_CUTS``, ``RECORD_DROPS``
   * - ``throughput``
     - 10000 events of the ``full`` case file with 5% stalls, calibration on
       in both banks with one random table and ``JET_CAL_SHIFT`` 5
     - Sustained full rate over a long run with calibrated jets, with all
       10000 top-N records checked and counted, and the number of taus and
       calibrated jets checked reported
   * - ``watchdog_lost_token``
     - 88 events, a token removed at each checked step in turn (aligner,
       decode, store, linker, weights, rotation, jets, sum tree, MET,
       release), one step every eight slots
     - Clears, empty and sums-lost records, a record released in the cycle of
       the clear with its jet beats zero, the carry into the next event,
       ``STALE`` counts, ``WATCHDOG_COUNT``, ``IRQ_STATUS``, ``irq_o``, and
       normal records again from P to P + 62 cycles after each clear
   * - ``watchdog_extra_token``
     - A spurious release token in mid-slot and one in the last cycle of a
       slot, L = 474, only the watchdog interrupt unmasked
     - A miss at phase 63 clears in the next cycle, ``irq_o`` follows the
       watchdog bit
   * - ``watchdog_extra_every``
     - 104 events, L = 474, a spurious token added at each checked step in
       turn (aligner, decode, store, linker, weights, rotation, jets, sum
       tree, MET, release) between the step's own tokens, one step every eight
       slots, then
       a rotation token and a MET token one cycle after a release whose sums
       come after the clear
     - Clears, empty and sums-lost records, ``STALE`` counts after every clear,
       ``WATCHDOG_COUNT``, ``IRQ_STATUS``, and records released before a clear
       left as they were
   * - ``watchdog_repeat``
     - Aligner tokens removed in two consecutive slots, then a token removed
       in the cycle of a clear and a release token removed at the clear
     - Lost events are lost once, a miss in the clear cycle is not checked
       (case R2-2)
   * - ``watchdog_switch``
     - A commit whose named event is then lost to a clear
     - The switch completes at that slot's empty release
   * - ``watchdog_backpressure``
     - 70 events of the ``full`` case file, 3% random stalls and the two long
       stalls of ``backpressure_cut``, with an upset while the consumer stalls
       and a record is being cut
     - Clear, cut and drop rules together, one record per slot
   * - ``regs_busy_edge``
     - No stalls. Thirteen runs of 6 slots, each disabled in its
       last slot, with one ``TIMEOUT`` write per run whose access phase falls
       6 cycles before to 6 cycles after the last trailer, a read-back and a
       ``STATUS`` read. Then thirteen more runs with a ``COMMIT`` at the same
       offsets, followed at once by a ``LOG_OFFSET`` write and a ``STATUS``
       read. Then 20 events as in the other tests
     - Static writes refused while ``STATUS.busy`` reads set and accepted
       from the second cycle after the last trailer, ``STATUS.busy`` as it
       stood in the read's setup phase. A commit written while
       ``STATUS.busy`` reads set stays pending, refuses the banked write and
       completes in the cycle ``STATUS.busy`` first reads clear, with the
       bank switched from the next cycle. A commit written later is pending
       in the next cycle only, so the banked write right behind it is refused,
       and the bank is switched from the cycle after. A restart after each
       disable
   * - ``status_stop``
     - No random stalls. Twelve runs, the first of 24 slots and the others of
       8, each disabled in its last slot at one of eleven phases from 1 to 63. The
       last record stalls 0 to 8 cycles and the last top-N record 0 to 150,
       so that the record trailer is the later one in six runs, the top-N
       trailer in four and both come in one cycle in two. One run also cuts
       a record and drops the next on each port. ``STATUS`` is read back to
       back through each stop, and through each restart up to 40 cycles after
       the first read-out. Then 16 events as in the other tests
     - ``STATUS.busy``, ``running`` and ``locked`` read clear from the
       second, third and fourth cycle after the later trailer, read at every
       offset from 3 before to 6 after it for each kind of stop, with the
       later trailer at phases 62 and 63 among them. ``SLOT_COUNT`` counts
       every phase 0 up to the second cycle after that trailer. After each
       restart, ``running`` reads set from the first slot start and ``busy``
       from its phase 1, and ``locked`` reads clear before the first read-out
       and set from its end
   * - ``commit_timer_start``
     - No stalls. Ten runs of 6 slots after a first run, each with a
       ``COMMIT`` naming an event 1000 slots ahead, whose access phase falls
       2 cycles before to 2 cycles after the ``slot_sync_i`` pulse that
       starts the timer, two runs per offset. Five ``STATUS`` reads follow
       back to back from the first or second cycle after the commit, then a
       ``MIN_DR2`` write. Then 16 events as in the other tests
     - A commit in the cycle that starts the timer or before it, while
       ``STATUS.busy`` still reads clear, is pending in the next cycle only,
       so the banked write after the reads is accepted and every event of
       the run uses the new bank. A commit from phase 1 on stays pending for
       the run, refuses the write and completes once ``STATUS.busy`` reads
       clear. ``STATUS`` is compared in every cycle from the commit on
   * - ``sync_before_start``
     - No random stalls. 24 slots with an extra ``slot_sync_i`` pulse 2 and
       1 cycles before and 1 cycle after the first offer of a record on an
       idle bus (slots 4, 6 and 8), and 1 cycle before, in and 1 cycle after
       the cycle the trailer of a record stalled for 20 cycles is accepted
       (slots 12, 15 and 18). ``SYNC_ERRORS`` and ``IRQ_STATUS`` are read
       after each pulse. Then 16 events as in the other tests
     - ``sync_error`` is set in the record that starts after the pulse and
       clear in the one after it, and a pulse in the start cycle goes to the
       next record. ``SYNC_ERRORS`` counts every pulse
   * - ``counter_clear_edge``
     - No stalls and no traffic. One garbage word on link 2, a frame of one
       object at phase 40 on link 1, a silent link 4, and a frame on link 0
       with four objects whose trailer comes 5 cycles after the read-out
       start. Two probes read the counter in every cycle around the drop,
       then ``COUNTER_CLEAR`` is written with its access phase 5 cycles
       before to 1 cycle after the increment, and the counter is read 20
       cycles later. Then a reset and 16 events as in the other tests
     - ``DROPS[2][GARBAGE]``, ``DROPS[1][WINDOW]``, ``DROPS[4][SILENT]`` and
       ``DROPS[0][INCOMPLETE]`` rise by one step, and keep the increment
       after a clear in its cycle or before it. A clear in the cycle after
       the increment leaves 0
   * - ``jets_random``
     - 120 events of the ``jets`` case file. Reset jet settings (20 and
       65536), then from about slot 41 ``JET_SEED_PT`` 1 with
       ``JET_CONE_DR2`` 261121, and from about slot 81 150 with 10001
     - Many jets per event at full occupancy, eight jets with more seeds
       left, the widest cone and the clamp
   * - ``jets_seam``
     - 60 events of the ``jets_seam`` case file, no phi rotation between
       passes
     - Cones across the seam from both sides, the cone edge across it
   * - ``jets_ties``
     - 48 events of the ``jets_ties`` case file, ``JET_SEED_PT`` 50 and
       ``JET_CONE_DR2`` 10001 in both banks
     - Seed ties to the lower slot within and across the halves of a beat,
       jet pT ties to the jet formed first, both sides of the cone edge, the
       seed threshold, zero-pT candidates left out, clustering stopped at
       eight jets
   * - ``jets_saturated``
     - 60 events of the ``jets_saturated`` case file, ``SAT_POLICY`` 0
     - Jet pT saturated at 65535 with ``pt_ovf``, ``sat`` from the members,
       ties among equal saturated candidates
   * - ``jets_settings``
     - 120 events of the ``jets`` case file. Range probes of both jet
       settings, then four commits, each after the staging bank is rewritten
       with another pair (120 and 10001, 20 and 65536, 1 and 261121, 120 and
       10001): in the named slot before its read-out, 6 cycles after the
       named read-out, with the access phase in the cycle before the named
       read-out starts, and in the cycle it starts. The range probes again
       at the end
     - Values 0 and 16384 of ``JET_SEED_PT`` and 0 and 261122 of
       ``JET_CONE_DR2`` refused with ``pslverr_o``, both limits taken, the
       range checked after a byte merge, the jet settings switched with the
       bank. The record headers show the event named one cycle ahead of its
       read-out switched without ``late_commit``, and the event named in its
       read-out cycle unswitched with the next one switched with
       ``late_commit``
   * - ``ht_mht_random``
     - 120 events of the ``jets`` case file, the HT settings drawn at random
       and switched every 12 slots, every third switch committed after the
       named read-out, upstream partials with HT sums near and past the range
       of the record's fields
     - HT and MHT of every record, merged HT fields saturated at the record
       while the HT sums on ``cascade_o`` stay exact, the MHT magnitude
       saturated
   * - ``ht_mht_edges``
     - 60 events of the ``ht_edges`` case file, built around one jet pT and
       one seed \|eta\|, with the HT settings switched every 15 slots between
       those edges, every jet and no jet, and range probes of both settings
     - A jet whose exact pT equals ``HT_JET_PT`` taken and one a count below
       left out, a seed \|eta\| equal to ``HT_JET_ETA`` taken and one above
       left out, every value of both registers accepted
   * - ``ht_mht_switch``
     - 60 events, four commits of the HT settings alone, two in the named
       slot and two after its read-out
     - The records before the named event keep the old HT settings, the named
       event (or the next one with ``late_commit``) takes the new ones
   * - ``backpressure_budget``
     - 70 events, no random stalls. A burst of 67 stall cycles on one record,
       then 7 stall cycles on each of the next eight. Bursts of 68 and 69
       cycles, then one of 190 cycles
     - No cut within the budget, none at 68 cycles (the trailer is on the bus
       at the check), a cut at 69 cycles, the first burst that cuts a
       57-beat record, and a cut and a drop at 190 cycles. The testbench
       checks the planned outcome of each burst against the trailer's
       ``truncated`` bit and the drop count. Around each of the two cuts and
       the drop it clears ``IRQ_STATUS`` and reads it with the setup phase
       one cycle before the decision, where ``record_cut`` or ``record_drop``
       must be clear, and one and three cycles after it, where the bit must
       be set by the third
   * - ``bank_switch_drop``
     - 80 events, no random stalls. A commit in the named slot with a stall
       of 190 cycles on the record before it, then a commit after the named
       read-out with a stall of 100 cycles on the switching record. Around
       each release, ``STATUS`` reads and ``LOG_OFFSET`` writes set up from
       two cycles before to five cycles after it
     - The bank switch completes at the release time whether the switching
       record is dropped or cut: ``switch_pending`` reads set up to the
       release cycle and clear after it, banked writes are refused up to
       the release cycle and accepted after it, the new bank is active from
       the read-out, and the records after the switch carry it. The drop
       and the cut show in the next header and in ``RECORD_DROPS``,
       ``RECORD_CUTS`` and ``IRQ_STATUS``, with ``late_commit`` for the late
       switch only
   * - ``stall_check_late``
     - 56 events, no random stalls. ``CTRL.enable`` is cleared in slot g - 1
       and set again in slot g for g = 12, 28 and 44, so slot g alone is not
       active while the records before it are owed. The record port stalls
       73 cycles on slot 8, 74 on slot 24 and 193 on slot 39, and the top-N
       port 110 cycles on slot 10, 192 on slot 25 and 109 on slot 42
     - The record of slot g - 4 is checked from the cycle after the start of
       slot g + 4, 129 cycles after its release, and not at release + 124: a
       burst of 73 cycles stays whole with the trailer on the bus at that
       check, 74 cycles cut the record, and a record held behind a cut one past the
       check is dropped. The top-N record of slot g - 2 is checked 126
       cycles after its release once slot g + 2 has started: it is cut after
       110 cycles, dropped behind the cut record of slot g - 3, and whole
       after 109 cycles with its trailer on the bus at the check. Slot g
       gets no record in either stream, and ``STATUS`` reads running, locked
       and busy in it. Around each of the four decisions made by a slot
       after the gap, ``IRQ_STATUS`` is cleared and read one cycle before
       and one and three cycles after it. ``RECORD_CUTS``, ``RECORD_DROPS``,
       ``TOPN_CUTS`` and ``TOPN_DROPS`` are read after each gap against the
       planned counts, and every header's ``dropped_records`` and
       ``prev_truncated`` are compared with the model
   * - ``trkmet_random``
     - 120 events. ``PV_DZ`` drawn at random (mostly 0 to 120, also 0, 41
       and 1023) and switched every 12 slots, every third switch committed
       after the named read-out. One upstream partial in four carries track
       sums of up to 2^22 in px and py
     - Vertex bits, local and merged track sums and the track MET of every
       record, track sums saturated here and up the chain, the track MET
       magnitude saturated
   * - ``trkmet_pileup``
     - 60 events of the ``trkmet_pileup`` case file, ``PV_DZ`` 40. Around a
       vertex z0 of -250 to 250, each event has 20 to 27 tracks 42 to 149
       counts off the vertex, tracks at \|dz\| 40 and 41 on both sides and
       on the vertex, and 4 to 8 isolated muons, each claimed by a track off
       the vertex, at the window edge or on the vertex
     - A muon claimed by a track outside the window keeps weight 128 with
       ``vertex`` 0 and stays out of the track sums. A track at \|dz\|
       equal to ``PV_DZ`` is inside the window and one a count further is
       outside
   * - ``trkmet_pv_switch``
     - 60 events of the ``trkmet_pileup`` case file, four commits of
       ``PV_DZ`` alone (41, 39, 0 and 1023), two in the named slot and two
       after its read-out
     - The records before the named event follow the old ``PV_DZ`` and the
       named event (or the next one, with ``late_commit``) the new one. The
       testbench checks this from the records' own z0 fields and requires a
       candidate whose ``vertex`` bit differs between the two settings
   * - ``trkmet_no_vertex``
     - Four runs of the ``trkmet_no_vertex`` case file (20, 20, 20 and 30
       events) with ``DEFAULT_Z0`` -7, 150, -250 and 330, written between the
       runs. The vertex frame is silent in 30% of the slots, has a CRC error
       in 15% and is short in 15%, and every fourth slot sends a good vertex
       frame with no object
     - ``vtx_missing`` and ``DEFAULT_Z0`` as the vertex, with tracks at
       \|dz\| 40 (inside) and 41 (outside) around every ``DEFAULT_Z0``
   * - ``iso_random``
     - 120 events of the ``iso`` case file. The seven isolation settings
       drawn at random (thresholds mostly 1 to 120, cones mostly up to 80000,
       inner bounds below, at and past the cone, and the limits now and then)
       and switched every 12 slots, every third switch committed after the
       named read-out
     - Every isolation entry of every record against the model, the
       isolation output of the jet unit at its token, the em bit of every
       candidate, and the records around each switch against the bench's own
       settings
   * - ``iso_edges``
     - 60 events of the ``iso_edges`` case file with the settings it is
       built around (100, 80 and 150 for the thresholds, 2500 and 100 for
       the electron and photon bounds, 10000 and 400 for the tau bounds).
       From slot 20 an inner bound of 0 and a tau inner bound equal to its
       cone, from slot 40 thresholds of 1, an inner bound past the cone and
       the widest tau cone. Range probes of the seven settings at slot 4
     - A seed exactly at each threshold taken and one a count below left out,
       a neighbour at dR2 equal to the inner bound counted and one at the cone
       bound left out, an inner bound of 0 that leaves out only the seed, an
       inner bound at or past the cone that gives 0, more seeds of each kind
       than its quota, events without a seed, and sums past 65535 with
       ``ovf``. The test fails unless every one of these cases was reached.
       Values 0 and past 261121 are refused, reserved bits around an in-range
       value are ignored and read back as zero, and the range is checked after
       a byte merge
   * - ``iso_seam``
     - 48 events of the ``iso_seam`` case file, \|eta\| cuts of 2047, the
       reset isolation settings and no phi rotation between passes
     - Electrons, photons and taus within 10 counts of the seam with
       neighbours across it at the inner and cone bounds, taus at eta 2047
       and -2047 with neighbours at both bounds, objects at -2048 that the
       cut drops, and a neighbour 4094 counts away in eta that the clamp
       leaves out
   * - ``iso_switch``
     - 60 events of the ``iso`` case file, four commits of the isolation
       settings alone, two in the named slot and two after its read-out
     - The records before the named event keep the old settings and the named
       event (or the next one, with ``late_commit``) takes the new ones. The
       testbench forms each isolation beat again from the record's own
       candidates with its own copy of both settings, and requires a record
       around each switch that they tell apart
   * - ``iso_watchdog``
     - 60 events of the ``iso`` case file, L = 414, the link token of slots
       11 and 31 removed, so each clear falls 190 cycles after the read-out of
       slots 10 and 30, inside their jet loop and between their isolation
       requests
     - The event caught in its jet loop sends an empty record with a zero
       isolation beat, and the first event read out after the clear sends a
       whole record with isolation entries that equals the model's
   * - ``tau_random``
     - 120 events of the ``tau`` case file. The three tau settings drawn at
       random (signal bounds mostly 1 to 8000, ``TAU_PI0_PT`` mostly 1 to
       200, ``TAU_ISO_REL`` uniform or at 0, 128 and 255, and the limits now
       and then) and switched every 12 slots, every third switch committed
       after the named read-out
     - Every tau of every record and of the jet unit's output at its token
       against the model, the tau beat of every whole record against the
       bench's own taus formed from the record's candidates and isolation
       entries 6 and 7, and the records around each switch
   * - ``tau_edges``
     - 80 events of the ``tau_edges`` case file with the settings it is built
       around. From slot 20 ``TAU_SIGNAL_DR2`` 1, ``TAU_PI0_PT`` 1 and
       ``TAU_ISO_REL`` 0, from slot 40 (committed late) 261121, 16383 and
       255, and from slot 60 the first settings with ``TAU_ISO_REL`` 255.
       Reset values read before the configuration, and range probes of the
       three settings at slot 4
     - A member at dR2 equal to the bound minus one and a candidate of member
       kind at the bound left out, photon pT equal to ``TAU_PI0_PT`` (mode 1)
       and one below (mode 0), isolation at equality of the relative test,
       ``TAU_ISO_REL`` 0, 128 and 255, signal bounds 1 and 261121, events with
       no seed, one seed and two seeds, two, three, four and nine prongs (sent
       as 7), pT and photon pT past 65535, saturated members, shared members,
       and neutral hadrons, pile-up tracks and muons inside the cone that are
       never members. Values 0 and past the range of ``TAU_SIGNAL_DR2`` and
       ``TAU_PI0_PT`` are refused, 256 written to ``TAU_ISO_REL`` reads back
       as 0, the limits and in-range values with reserved bits set read back
       as the field alone, and the range is checked after a byte merge
   * - ``tau_seam``
     - 48 events of the ``tau_seam`` case file with the reset tau settings and
       no phi rotation between passes
     - Members across the seam in both directions, and two seeds
   * - ``tau_switch``
     - 64 events of the ``tau_switch`` case file, four commits of the tau
       settings alone: ``TAU_ISO_REL`` 128 at slot 4, 0 at slot 20 (named in
       time, DR-26), 255 at slot 36 and the reset settings at slot 50 (both
       named late)
     - The records before the named event keep the old settings and the named
       event (or the next one, with ``late_commit``) takes the new ones, with
       a record around each switch that the two settings tell apart. The tau
       of pT 400 and isolation sum 100 of the last event before the switch to
       0 is isolated, and that of the named event is not
   * - ``tau_watchdog``
     - 60 events of the ``tau`` case file at L = 384 (R at phase 36). The
       align tokens of slots 13 and 33 are removed, so the clears fall at
       R + 220 of slots 10 and 30, in their jet loop after the tau requests.
       The jet token of slot 44 is removed at R + 248, so that clear falls at
       its release, R + 284 (DR-25)
     - The events caught in the jet loop send empty records, and slots 14 and
       34 whole records with taus. Record 44 is kept, locked and not empty,
       with zero jet, isolation and tau beats, although record 40, which used
       the same storage, carried taus
   * - ``tau_pileup``
     - 64 events of the ``taus`` case file of ``dv/tests/gen_events.py`` with
       the reset settings, so the clusters take pile-up weights and the
       tracks link as in normal running. Each event has one to three tau
       sites at \|eta\| 1000 to 1500 with one to eight prongs, em and non-em
       clusters inside and just outside the signal cone, unclaimed muons,
       muons claimed by a track near the seed and pile-up tracks, and every
       fourth event a second seed close enough to share members
     - Every tau against the model and against the bench's own taus of the
       record's candidates, with neutral hadrons, muon slots and tracks off
       the vertex beside the seeds never counted
   * - ``jcal_random``
     - 120 events. Calibration on, with a random table in each bank (a third
       of the factors near 1024, most of the others anywhere from 0 to 4095,
       and 0, 1, 1024 and 4095 now and then) and ``JET_CAL_SHIFT`` drawn
       (mostly 3 to 7, also 0 and 15). The staging bank is rewritten and
       switched about every 17 slots, every third switch committed after the
       named read-out
     - Calibrated jets, their factor fields and order and the HT and MHT of
       every record against the model and against the bench's own calibrated
       jets, the records around each switch formed again with both
       calibrations, and a jet placed ahead of one of higher exact pT by its
       factor
   * - ``jcal_edges``
     - 100 events of the ``jcal_edges`` case file with tracks down to pT 1,
       \|eta\| cuts of 2047 and ``JET_SEED_PT`` 1. Each jet is one to three
       tracks on the vertex: at both sides of every pT bin edge for
       ``JET_CAL_SHIFT`` 5 and 0 and past bin 31, at 32767 and 32768, at seed
       eta 127, 128, -127, -128, 1919, 1920, 2047 and -2047, and three jets
       that calibrate to pT 0. The tables are built for them (factor 0 in eta
       bin 2, 1 in bin 3, 1024 and 4095 in turn in bin 15, and a new factor
       at every pT bin of bins 0, 1 and 14), with ``JET_CAL_SHIFT`` 5, then 0
       from about slot 33, 15 from about slot 56 (named late) and 5 with
       another table from about slot 77
     - Every pT bin edge, the clamp past bin 31, the eta bin edges and bin
       15, factors 0, 1, 1024 and 4095, and jets tied at calibrated pT 0 after
       every other jet in the order formed (DR-31). The test fails unless each
       of these reached a checked record. An eta of -2048 always fails the
       \|eta\| cut, so no top-level test can place a seed there
   * - ``jcal_switch``
     - 120 events. Four switches of the calibration alone, each to a bank
       whose table and ``JET_CAL_ENABLE`` differ from the active one (off, on,
       off, on), two committed in the named slot and two after its read-out.
       For each, the table is read back to back from the switching read-out
       to 180 cycles after it and from 8 cycles before to 8 cycles after the
       release, on even cycles for the first switch of each kind and on odd
       cycles for the second
     - Every read set up while the switch is pending, up to and including the
       release, returns zero with ``pslverr_o``, and every later one returns
       the word of the staging bank, which holds the table that was active
       before the switch. The reads have a setup phase in every cycle of the
       span, so refused reads meet every lookup of the event before the
       switching one (DR-30). That event keeps the old table and enable, and
       the switching event takes the new ones
   * - ``jcal_apb``
     - 270 events. ``JET_CAL_CTRL`` read at its reset value before the
       configuration. The staging table written with each of the 16 byte
       strobe patterns and with every reserved bit set, then read back whole.
       ``JET_CAL_CTRL`` written with all ones, partial strobes and both
       limits. A commit, with table and ``JET_CAL_CTRL`` accesses while it is
       pending, then the other bank read back, written and read back in the
       same way, and a commit back with the first bank read back. Then every
       register of the map, ``DROPS`` included, and the first and last words
       of both tables, each read with its setup phase at phase 63, and
       ``SLOT_COUNT`` also at phases 62, 0 and 1
     - Byte strobes merged into the stored word, reserved bits dropped, each
       bank keeping its table across two switches, table accesses and
       ``JET_CAL_CTRL`` writes refused while a switch is pending while
       ``JET_CAL_CTRL`` reads are not, and every value of ``JET_CAL_CTRL``
       taken. Each read returns the value of its setup phase, so
       ``SLOT_COUNT`` read at phase 63 of slot n returns n and read at phase 0
       returns n + 1 (DR-32)
   * - ``jcal_watchdog``
     - 60 events at L = 384 (R at phase 36), calibration on. The align tokens
       of slots 13 and 33 are removed, so the clears fall at R + 220 of slots
       10 and 30, while the jets of those events are in the calibration
       stages. A switch to another table follows the second clear
     - The event caught in its calibration sends an empty record, and the
       first event read out after the clear (slots 14 and 34) sends
       calibrated jets equal to the model's
   * - ``jcal_off``
     - 120 events of the ``jets`` case file at chain position 0, calibration
       off in both banks with random tables and shifts written and switched
       as in ``jcal_random``
     - Every jet, the order, the local and merged HT sums and the MHT
       magnitude and angle equal those of the model's jets without
       calibration, and every formed jet's word is the uncalibrated word
       with 0x400 in its factor field (DR-31)
   * - ``topn_random``
     - 120 events
     - Top-N lists of full and light events, and every top-N record on an
       idle bus at L - 74 = 310
   * - ``topn_ties``
     - 48 events of the ``topn_ties`` case file
     - Equal ``pt`` in both halves of a beat and across beats, and a list
       that ends inside a run of equal values
   * - ``topn_few``
     - 48 events of the ``topn_few`` case file, the first two slots silent
     - Lists of 0 to 15 entries, 16 and 17 candidates, and unlocked events
       with no entries
   * - ``topn_saturated``
     - 60 events of the ``jets_saturated`` case file
     - Entries at ``pt`` 16383, ties among them
   * - ``topn_backpressure``
     - 70 events of the ``full`` case file, no random stalls on either port.
       The top-N port stalls 108 cycles on slot 10, 46 on each of slots 11 to
       18, 47 on slots 19 and 20, 109 on slot 30, 110 on slot 42, 192 on slot
       54, across the check of slot 62 and 200 cycles on the last slot. The
       record port stalls 67 cycles on slot 10, 7 on each of slots 11 to 20,
       69 on slots 36 and 42 and 67 on slot 54
     - Whole top-N records at both budgets, after one cycle past the long-run
       budget (slot 19) and with the trailer on the bus at the check, a cut at
       the second cycle past it (slot 20), a cut that still sends all 17
       beats, a cut after the header with the next record dropped, a top-N
       record that stays whole beside its cut main record (slot 36), and a
       last record that is never cut because slot s + 2 is not active. Each
       cut and drop raises its interrupt bit within 2 cycles, and
       ``IRQ_STATUS`` bits 6 and 7 read set at the end. ``TOPN_CUTS``,
       ``TOPN_DROPS`` and each port's own outcome are checked, and after the
       last top-N trailer a static write one cycle later is refused and
       ``STATUS.busy`` reads clear in the cycle after that
   * - ``topn_watchdog``
     - 60 events at L = 394, the aligner, decode and linker tokens of slots
       8, 24 and 40 removed, and the top-N record released one slot before
       each clear stalled across it
     - The top-N record on the bus and the one released in the clear's cycle
       stand beside empty records, and the next one is empty in both streams
   * - ``topn_watchdog_late``
     - 60 events at L = 395, with clears whose cycle T falls between the
       write of a list at T - 1 and its release at T + 1
     - The record of the lost event is empty in both streams, although its
       list was written before the clear
   * - ``topn_check_late``
     - 80 events at L = 352, no random stalls. ``CTRL.enable`` is cleared in
       slot s and set again in slot s + 6 for s = 12, 28, 44 and 60, so
       slots s + 1 to s + 6 are not active while the top-N records of slots
       s - 1 and s are owed. The top-N port stalls 217, 218 and 219 cycles on
       slot s in the first three runs and 307 cycles on slot s - 1 in the
       last
     - A top-N check is made due late only when no active slot of the same
       parity starts before release + 126, which at L = 352 needs slots
       s + 2, s + 4 and s + 6 inactive. The record of slot s is then checked
       from the cycle after the start of slot s + 8, 235 cycles after its
       release. It stays whole with its trailer accepted in the last cycle
       before that check and with its trailer on the bus at it, and one
       cycle more cuts it, with its last entry sent before the truncated
       trailer. In the last run the record of slot
       s - 1 is cut at its own late check, in the cycle after the start of
       slot s + 7, and the record of slot s behind it is dropped at its
       check. ``IRQ_STATUS`` is cleared before each check and read around
       it, ``TOPN_CUTS`` and ``TOPN_DROPS`` are read after each run, and the
       first top-N header after each gap must show the cut and the drop
       before it
   * - ``watchdog_topn_token``
     - 64 events. The top-N release token of slots 6, 14, 22, 30, 38 and 46
       is removed, moved 1 cycle early, 1 cycle late, 40 cycles early, 10
       cycles late onto the clear and 30 cycles late past it. The top-N
       record of slot 6 stalls across its clear, and that of slot 13 until
       after the clear of slot 14
     - Each upset clears at the next phase 0, and the token moved past the
       clear clears again one slot later. The event of the upset keeps its
       top-N record, released before the clear, beside an empty record, the
       next three events are empty in both streams, and the first event read
       out at T - 1 or later is whole in both, unless the second clear of the
       last upset takes it. A spurious token in the cycle of the clear is not
       a miss. A top-N record on the bus or waiting at the clear is sent
       unchanged, with ``topn_tvalid_o`` high throughout
   * - ``link_disable_owed``
     - No random stalls, chain position 0. Runs of 10, 3, 3, 3, 4 and 3
       slots. Between them, frames arrive on link 0 while the timer is
       stopped, one of them slow, with ``LINK_ENABLE`` written 0x3E in its
       middle, then 0x3E and 0x3F back to back, and 0x3D. The align token of
       the last slot of the fifth run is removed, so a clear loses its four
       events, and link 0 is disabled before the sixth. Then 16 events
     - Objects that reached link 0 before it was disabled are received and
       dropped in the first record of the next run, with link 0's fault
       bits zero, also when they were carried through a clear. A write that
       enables link 0 again or disables another link keeps them. The
       dropped fields of the records add up to the counters of every link
   * - ``cascade_pos_write``
     - No random stalls. Runs of 4 slots. While the timer is stopped,
       ``CHAIN_POS`` is written 0 to 1 and 1 to 0 with a partial in the
       write's access cycle or the next, and a second partial 20 cycles
       later after 0 to 1. Then a partial is held at chain position 1
       before ``CHAIN_POS`` 0 and a run, once with the number of the run's
       first event and once with another. Then 16 events
     - A static write applies to the partial of its access cycle. A partial
       that arrives after 0 to 1 is held, and the second is discarded. One
       that arrives after 1 to 0 is ignored. A partial still held when the
       instance becomes the head is discarded at the first C, whatever its
       number, and ``cascade_o`` and the merged sums are the local sums.
       ``CASCADE_DISCARDS`` is read after each write and each run
   * - ``reset_short_pulse``
     - ``full`` case file. Eleven runs of 6 slots, each ended by a fall and a
       rise of ``rst_ni`` between two rising clock edges at R + 10 to
       R + 240 of slot 4, seven of them from R + 60 to R + 130, in the low
       half of the cycle or across its falling edge. Each is followed by a
       new run as in ``reset_mid``, then 24 events
     - The block is in reset from the pulse and leaves it at the second
       edge after the rise, and every record after it matches the model.
       The design's assertions stay on and none may fire

Reduced configuration
=====================

``dv/top/tb_top_reduced.sv`` builds the same testbench with ``YmCfgReduced``
(8 tracks, 8 clusters and 2 muons per event, link caps 8, 8 and 4), as the
layout build does. The model and the case files (``reduced_full`` and
``reduced_random``, generated from the same script with the caps read from the
package) use the same caps, and the record layout is unchanged. Every reduced
test checks the 57-beat record, tau beat included, against the model and with
``check_records.py``. The reduced tests run in their own build folder and are
named ``reduced_`` followed by the test: ``clean_random``, ``clean_full``,
``latency_min``, ``latency_max``, ``fault_crc``, ``fault_short``,
``fault_overcap``, ``backpressure_cut``, ``topn_backpressure`` and
``topn_watchdog``. The top-N list holds 16 entries
in the reduced build too, and the last two tests bring its cuts, drops and
empty records to the reduced build. ``reduced_jcal`` runs the test ``jcal``,
60 events with calibration on, random tables in both banks and a switch to
another table, as in ``jcal_random``.
In ``fault_overcap`` the slow frames use a gap of ``TIMEOUT`` - 1 cycles so
that over-cap frames still outlast their read-out. ``make gls`` runs
``reduced_clean_random`` on the synthesized reduced netlist from unknown
values and checks its records against the model in the same way.

Chain of eight instances
========================

``dv/chain/tb_chain.sv`` instantiates eight ``ym_top`` with ``cascade_o`` of
each wired to ``cascade_i`` of the next, a shared clock, reset and
``slot_sync_i``, one APB master per instance and ``CHAIN_POS`` 0 to 7. Each
member has its own links and seeds, and eight models run the same chain, so
every record and every ``cascade_o`` transfer is compared bit for bit. A hop
model between two members can lose a transfer, delay it past the close, land
it on the close or set ``incomplete``, and the member models see the same
hop. Apart from the models, each record's merged sums are checked against the
exact integer sum of the candidates of all members up the chain, together
with its ``incomplete``, ``merged_partial`` and ``head`` flags, and
``saturated`` must never be set. In the same way the jets of each record are
formed again from its candidates, its merged HT sums must equal the exact sum
of the local HT sums of the members whose partials were merged, the MHT
magnitude must follow the specification's formula and its angle lie within
2 LSB of atan2, and ``ht_saturated`` must never be set. The track sums are
checked the same way. Each record's vertex candidates are found again from its
candidates, ``vtx_z0`` and the member's ``PV_DZ``, their ``vertex`` bits must
match, and their pT must add up to the record's local track pT sum. The merged
track sums must equal the exact sum of those candidates over the members whose
partials were merged, so a lost or late partial leaves out its track sums
together with the other two sets and sets ``incomplete``. The track MET is
held to the MHT's rules, ``trk_saturated`` must never be set, and every
``cascade_o`` transfer must carry the record's merged sums of all three sets
and its five flags. A chain test fails when no vertex candidate or no nonzero
track MET was seen.

The header's ``vtx_missing`` must equal that of the status beat and, in every
test, must be set exactly when the member's vertex link was disabled, silent
or sent a frame with no object for the event. The sums beat's
``chain_vtx_missing`` must be the OR of the header flags of the members whose
partials were merged, from the member where the chain last restarted down to
this one, and the transfer's ``vtx_missing`` must equal it. A member whose
upstream partial was lost or late therefore shows only its own flag, with
``incomplete`` set. The isolation entries of every record are compared with
the model by the scoreboard and checked again by ``check_records.py`` on the
chain's dump, and the testbench counts the entries of each kind and those with
``ovf`` set on each member.

The taus of every record are formed again from its own candidates. Each tau
isolation entry (6 and 7) gives the seed slot, the members are the prongs and
photons within the member's ``TAU_SIGNAL_DR2`` of it, and the tau beat must
equal the result in every field, with the decay mode from the member's
``TAU_PI0_PT``. The exact isolation sum of the seed is added up again from the
candidates at the reset tau isolation bounds, which no chain test changes. It
must agree with the entry's sum and ``ovf``, and it decides the isolated bit
against the member's ``TAU_ISO_REL``, also where the entry saturates. The
scoreboard compares the tau beat with each member's model as part of the
record. Taus are local to each member, so no tau is compared across the
chain.

Each member has its own top-N consumer, which holds ``topn_tready_i`` low in
20% of the cycles at random, and never in ``chain_latency`` and
``chain_mixed_latency``. The testbench checks that a top-N beat stays until
it is accepted, that ``topn_tvalid_o`` stays high within a record and is low
in reset, and writes every top-N record to the dump with the member's
position, so ``check_records.py`` checks it beside that member's main records.
Each member's top-N stream is also compared beat by beat with that member's
model by the top-level top-N scoreboard, which checks the release time, each
cut and drop, the header fields, the CRC and each whole list against the
candidates of its own main record. At the end, the top-N records sent and
dropped by each member must equal its main records sent and dropped, and
``TOPN_CUTS`` and ``TOPN_DROPS`` must equal the records the scoreboard saw cut
and dropped. In the two
tests without stalls, every top-N record must be first offered at exactly
slot start + L - 74.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Events
     - Stimulus
   * - ``chain_clean``
     - 300
     - Random traffic on all eight, first event 0xFFD0, L = 384, W = 32, 10%
       stalls, ``HT_JET_PT`` 60k and ``HT_JET_ETA`` 2047 - 200k on member k,
       ``PV_DZ`` 40, 0, 8, 20, 80, 160, 400 and 1023 on members 0 to 7
   * - ``chain_saturated``
     - 80 + 40
     - Every object of every link at pT 0x3FFF, first with ``SAT_POLICY`` 0
       on every member (largest merged sum 8 x 96 x 16383, every track inside
       the reset ``PV_DZ`` of 40), then with a mix of drop and keep. About
       half of the clusters carry ``em``, and in the slots whose objects point
       one way the first four tracks of link 1 link to a cluster, so the
       records hold electron, photon and tau seeds at the reset isolation
       settings. The test fails unless every kind is seen and every member
       sends isolation sums with ``ovf`` set. Members 0 to 7 have
       ``TAU_SIGNAL_DR2`` 1, 100, 1024, 9000, 16384, 45000, 99999 and
       261121, ``TAU_PI0_PT`` 16383, 1, 16383, 8192, 1, 16383, 100 and 1, and
       ``TAU_ISO_REL`` 0, 255, 128, 1, 200, 64, 255 and 16. The test fails
       unless every member sends taus and some taus have ``pt_ovf`` and
       ``sat`` set. In the six of every seven slots
       whose links carry their full cap, a member that keeps the saturated
       objects of a track link must list 16 top-N entries at pT 16383 with
       ``sat`` set, and one that drops them on every link must list none. The
       test fails unless every member sent such a full list and every member
       with ``SAT_POLICY`` 0x3F an empty one
   * - ``chain_faults``
     - 128
     - W = 24, 31 hop faults (lost, late by 1 to 4 cycles, on the close,
       ``incomplete`` set), member 4 disabled for 8 slots and realigned,
       member 2 disabled for 2 slots and enabled again while busy
   * - ``chain_latency``
     - 60 + 40
     - L = 352 with W = 35 (W + 3k = 56), then L = 508 with W = 0, the last
       member's records first offered at exactly slot start + L
   * - ``chain_mixed_latency``
     - 48 + 48
     - A different L on each member, first 352, 418, 398, 423, 425, 487,
       508 and 492 with W = 16, then 384, 404, 406, 374, 373, 384, 370 and 399
       with W = 8, no stalls
   * - ``chain_vtx_missing``
     - 64 + 24
     - Every vertex frame carries a vertex except the planned ones, which are
       silent or empty on one or two members in 9 of every 16 slots (the
       head, the tail and members between). In the same slots one partial is
       late by 1 or 2 cycles below a missing vertex or on the member that lost
       it, one is lost into a member whose own vertex is missing, and one lands
       on the close. The second run disables the vertex link of member 3
   * - ``chain_topn_stall``
     - 64
     - Random traffic with the main consumers at 10% stalls. The top-N
       consumers of members 0 to 7 stall in 0, 10, 40, 60, 75, 85, 95 and 99%
       of the cycles. The test fails unless some top-N records are cut and
       some dropped, member 0 cuts and drops none, and no main record is cut or
       dropped

In ``chain_mixed_latency`` the testbench predicts, from each member's L and
W, where every partial lands against the next member's window, prints that
plan and checks the arrival cycle of every partial against it. The first run
lands partials 64, 60, 19 and 1 cycles before the window opens (64 cycles
before is the cycle of the previous event's C), on the open, inside the window
and on the close, so every chain stays whole. The second run lands the
partials into members 3 and 6 after the close (by 17 cycles and 1 cycle), so
the chain restarts at both. Each late partial is discarded at the next event,
except the last one, which stays held, so ``CASCADE_DISCARDS`` of those members
must equal the number of late partials minus one.

``chain_vtx_missing`` fails unless it saw records with ``vtx_missing`` set,
records below them with only ``chain_vtx_missing``, a restarted member that
left out an upstream ``vtx_missing`` and a restarted member with its own.

Watchdog checks
===============

In every top-level test, ``tb_top`` also checks each watchdog token net
against the model's schedule in every cycle. This includes the top-N release
token (``release_token_o`` of ``ym_topn``), which the model predicts at
R + 210 for every event whose top-N record is not empty at its release, and
each test prints how many of these it compared. ``watchdog_topn_token``
removes and moves it. The testbench also reads and clears
``IRQ_STATUS`` every 16 slots and at the end, samples ``irq_o``, and compares
``WATCHDOG_COUNT``, ``DROPS[l][STALE]`` and the balance of counters and
records with the model.
The token nets are not checked on the netlist of ``make gls``, which has
none.

An upset is a ``force`` of one token net inside ``ym_top`` for one cycle, in
the testbench only. Because a lost token breaks what the units assume of their
inputs, the testbench turns the units' own assertions off from the upset for
two pipeline depths, except for an upset of either release token. Every other
test checks that ``WATCHDOG_COUNT`` stays 0, and each chain member checks the
same at the end of its run.

A spurious token can keep the units after it from making the decode and cap
drops of a lost event that fall between the token and the clear. Those objects
are then counted under ``STALE`` instead of their own reason. The testbench
accepts any ``STALE`` count from the model's count up to that count plus those
drops, and still compares the sum over all reasons of each link exactly.

Four-state simulator runs
=========================

``make test`` runs each unit test a second time in the four-state simulator,
which starts all registers at X. A test that passes in Verilator and fails
there usually reads a register that was never reset or written. Its command is
kept with the site tools (see the Site tools guide, section Four-state
simulation), and ``make sim4 UNIT=name`` runs one unit. Every top-level test
also runs in the four-state simulator, and ``random_init`` runs there from a
random two-state start of ``ym_top``.

Cover points
============

The cover points below are the plan's names for the corner cases of the
requirements. Each is a ``cover property`` with that label in ``tb_top``. It is
set from the model's view of the stimulus (frames, read-outs, decoded objects,
partials and APB accesses) or from the records that the scoreboard has
checked, so it shows that the case reached the block and was compared. At its
end each test prints the cover points it reached with their hit counts. The
table gives the top-level tests that reach each case with their fixed seeds,
and the unit tests whose stimulus is built for it.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_seam_dr2``
     - A track and a cluster or muon whose phi difference wraps at the seam
       have a dR2 inside the clamp
     - Top-level ``seam`` (a pair at phi 4094 and 2 in every event) and every
       test with objects, unit ``ym_pf_link``
   * - ``c_seam_quadrant``
     - A candidate at phi 0 or 4095, or on either side of a quadrant boundary
       of the rotation
     - Top-level ``seam`` and every test with objects, unit ``ym_cordic_xy``
   * - ``c_lost_trailer_merge``
     - A valid header in the trailer position ends the frame as ``LONG`` and
       starts the next one
     - Top-level ``fault_lost_trailer``, unit ``ym_link_rx``
   * - ``c_silent_resume_mid_frame``
     - A link silent at two or more read-outs in a row sends objects without a
       header and then a good frame
     - Top-level ``fault_silent`` (link 2) and ``fault_short``,
       unit ``ym_event_align``
   * - ``c_saturated_event``
     - Every object of an event has pT 0x3FFF
     - Top-level ``fault_saturated``
   * - ``c_saturated_chain_sum``
     - A merged sum saturates in an instance down the chain
     - Top-level ``cascade_chain`` and every test at chain position above 0,
       unit ``ym_sum_tree``
   * - ``c_ht_saturated_chain_sum``
     - A merged HT field of the record saturates in an instance down the
       chain, with ``ht_saturated`` set
     - Top-level ``ht_mht_random`` and every test at chain position above 0
   * - ``c_ht_saturated_apart``
     - In one merge, a candidate sum saturates and no merged HT field does,
       or the reverse
     - Top-level ``ht_mht_random`` and every test at chain position above 0
   * - ``c_mht_ovf``
     - The MHT magnitude saturates at 65535
     - Top-level ``ht_mht_random`` (upstream HT partials near full scale)
   * - ``c_muon_claimed_vertex``
     - A claimed muon whose track passes the vertex window has ``vertex`` 1
     - Top-level ``trkmet_pileup``, ``trkmet_no_vertex`` and every test with
       the full, random or ``jets`` case file
   * - ``c_muon_claimed_off_vertex``
     - A claimed muon whose track fails the vertex window has weight 128
       and a ``vertex`` bit of 0
     - Top-level ``trkmet_pileup``, ``trkmet_no_vertex`` and every test with
       the full, random or ``jets`` case file
   * - ``c_trk_saturated_upstream``
     - A merged partial carries ``trk_saturated`` from an instance up the
       chain
     - Top-level ``trkmet_random`` and every test at chain position above 0
   * - ``c_trk_saturated_chain_sum``
     - A merged track sum saturates in an instance down the chain
     - Top-level ``trkmet_random`` and every test at chain position above 0
   * - ``c_trkmet_ovf``
     - The track MET magnitude saturates at 65535
     - Top-level ``trkmet_random`` (upstream track sums of up to 2^22) and
       every test at chain position above 0
   * - ``c_commit_in_named_slot``
     - A write of ``COMMIT`` for event E lands in E's slot before its
       read-out, and E takes the switch without ``late_commit``
     - Top-level ``commit_slot``, units ``ym_event_align`` and ``ym_ctrl``
   * - ``c_commit_late``
     - A write of ``COMMIT`` for event E lands after E's read-out, and the
       next event takes the switch with ``late_commit``
     - Top-level ``commit_slot``, units ``ym_event_align`` and ``ym_ctrl``
   * - ``c_drop_crc``
     - A frame ends with ``CRC``
     - Top-level ``fault_crc``
   * - ``c_drop_short``
     - A frame ends with ``SHORT``
     - Top-level ``fault_short``
   * - ``c_drop_long``
     - A frame ends with ``LONG``
     - Top-level ``fault_lost_trailer``
   * - ``c_drop_timeout``
     - A frame ends with ``TIMEOUT``
     - Top-level ``fault_short`` and ``fault_lost_trailer``
   * - ``c_drop_overcap``
     - A frame ends with ``OVERCAP``
     - Top-level ``fault_overcap``
   * - ``c_drop_skipped``
     - A contribution is ``SKIPPED``
     - Top-level ``fault_duplicate``, ``fault_lock_majority``
   * - ``c_drop_stale``
     - A contribution is ``STALE``
     - Top-level ``fault_duplicate``, ``fault_lock_majority``
   * - ``c_drop_duplicate``
     - A second header of a link in one window (DR-06)
     - Top-level ``fault_duplicate``
   * - ``c_drop_window``
     - A header after phase 31 while the timer runs
     - Top-level ``fault_silent``, and the fault tests whose frames run late
   * - ``c_drop_incomplete``
     - A frame not complete at its read-out
     - Top-level ``fault_short``, unit ``ym_event_align``
   * - ``c_drop_range``
     - An object outside the eta or z0 range
     - Top-level ``clean_full`` and every test with the full or random case
       file, unit ``ym_unpack``
   * - ``c_drop_cut``
     - An object below the pT or quality cut
     - Top-level ``clean_full`` and every test with objects,
       unit ``ym_unpack``
   * - ``c_drop_saturated``
     - A saturated object dropped by ``SAT_POLICY``
     - Top-level ``fault_saturated``
   * - ``c_drop_cap``
     - An object ranked at or beyond its collection's cap
     - Top-level ``clean_full`` and every test with the full or random case
       file
   * - ``c_drop_garbage``
     - A garbage word
     - Top-level ``fault_crc``, ``fault_silent``
   * - ``c_drop_silent``
     - An enabled link with no frame at a read-out
     - Top-level ``fault_silent``
   * - ``c_record_cut``
     - A record on the bus is cut (DR-07)
     - Top-level ``backpressure_cut``, unit ``ym_out_pack``
   * - ``c_record_drop``
     - A waiting record is dropped whole (DR-07)
     - Top-level ``backpressure_cut``, unit ``ym_out_pack``
   * - ``c_stall_at_budget``
     - A record whose storage is needed finishes exactly 123 cycles after its
       release and is not cut
     - Top-level ``backpressure_budget`` (a burst of 67 stall cycles, then 7
       per slot)
   * - ``c_trailer_at_check``
     - The trailer is on the bus in the cycle of the check, 124 cycles after
       the release, and the record is not cut
     - Top-level ``backpressure_budget`` (a burst of 68 stall cycles)
   * - ``c_stall_check_late``
     - The stall check of a record is made due by a slot after s + 4,
       because slot s + 4 is not active, and the record is cut, dropped or
       has its trailer on the bus at the check
     - Top-level ``stall_check_late`` (166)

Each case of the Design review has its own cover point, except those already
named above.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_dr01_linker_overlap``
     - An event with more than 44 tracks is followed in the next slot by an
       event with clusters, so the next clusters load into the shadows while
       the last tracks stream (DR-01)
     - Top-level ``clean_full`` and every test with the full or random case
       file, unit ``ym_pf_link`` (back-to-back full events)
   * - ``c_dr02_cand_buf_overlap``
     - Two events with candidates in consecutive slots, so one half of the
       candidate buffer is read while the other fills (DR-02)
     - Top-level ``clean_full`` and every test with objects,
       unit ``ym_pu_weight``
   * - ``c_dr03_zero_pu_sum``
     - A neutral with a pile-up sum of 0 (DR-03)
     - Every top-level test with the full or random case file,
       unit ``ym_pu_weight``
   * - ``c_dr04_claimed_track``
     - A charged slot emptied by a claim (DR-04)
     - Every top-level test with objects, units ``ym_pf_link``
       and ``ym_pu_weight``
   * - ``c_dr05_sums_after_next_met``
     - A sums beat sent after the next event's MET is complete (DR-05)
     - Top-level ``backpressure_cut``, and every test at chain position 0,
       where this holds for every record; unit ``ym_out_pack`` (110-cycle
       stall)
   * - ``c_dr08_faulty_partial_in_chain``
     - A partial discarded by this instance, after which the instance still
       merges the next partial (DR-08)
     - Top-level ``cascade_chain``. The chain of eight is built only in
       unit ``ym_sum_tree``
   * - ``c_dr09_sync_off_phase``
     - A pulse on ``slot_sync_i`` at a phase other than 0 while the timer runs
       (DR-09)
     - Top-level ``fault_silent``, units ``ym_ctrl`` and ``ym_top_regs``
   * - ``c_dr10_disable_mid_slot``
     - A write that clears ``CTRL.enable`` in the middle of a slot (DR-10)
     - Every top-level test at its end, units ``ym_ctrl`` and ``ym_top_regs``
   * - ``c_dr11_bank_write_pending``
     - A bank, table or ``COMMIT`` access refused while a switch is pending
       (DR-11)
     - Top-level ``commit_slot``, units ``ym_ctrl`` and ``ym_top_regs``
   * - ``c_dr12_overcap_past_readout``
     - An over-cap frame still open at its read-out (DR-12)
     - Top-level ``fault_overcap`` (over-cap frames with a gap before every
       object), unit ``ym_event_align``
   * - ``c_dr13_muon_beats``
     - A beat with a muon slot beside a charged slot (DR-13)
     - Top-level ``clean_full`` and every test with the full or random case
       file, unit ``ym_pu_weight``
   * - ``c_dr14_weight_clamp``
     - A neutral whose weight table byte is above 128 (DR-14)
     - Every top-level test with objects (its tables hold bytes up to 175),
       unit ``ym_pu_weight``
   * - ``c_r2_1_relock``
     - A relock after ``RELOCK`` slots with more links on another number
       (R2-1)
     - Top-level ``fault_lock_majority``, unit ``ym_event_align``
   * - ``c_r2_3_static_write_busy``
     - A static register write refused while the block is disabled and busy
       (R2-3)
     - Every top-level test at its end, ``regs_busy_edge`` also in the cycle
       of the last trailer and the one after it, and the units ``ym_ctrl``
       and ``ym_top_regs``
   * - ``c_r2_4_commit_unread_event``
     - A switch named while busy for an event that no read-out takes completes
       when ``STATUS.busy`` clears (R2-4)
     - Top-level ``commit_slot`` (its last commit), units ``ym_event_align``
       and ``ym_ctrl``
   * - ``c_r2_5_late_objects``
     - Objects of a link's frame that arrive after its read-out are counted in
       the next record (R2-5)
     - Top-level ``fault_short`` and ``fault_overcap``,
       unit ``ym_event_align``

Case R2-2 is reached by ``watchdog_repeat`` and counted by the cover point
``c_r2_2_watchdog_recovery``.

The jet cases have cover points of their own. The testbench sets them while it
forms the jets of each whole, locked record that the scoreboard passed, with
that event's settings, and from its own commits, range probes and upsets.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_jet_eight``
     - An event with eight jets
     - Top-level ``jets_random`` and ``jets_ties``
   * - ``c_jet_more_seeds``
     - Clustering stops at eight jets while an unclaimed candidate still
       reaches ``JET_SEED_PT``
     - Top-level ``jets_ties`` (twelve isolated seeds) and ``jets_random``
   * - ``c_jet_seed_tie``
     - Two unclaimed candidates share the highest ``pt`` at a seed choice
     - Top-level ``jets_ties`` and ``jets_saturated``
   * - ``c_jet_seed_tie_charged_first``
     - A seed tie between a charged slot and a higher upper slot goes to the
       charged slot
     - Top-level ``jets_ties`` (a track against muon slot 81)
   * - ``c_jet_seed_tie_upper_first``
     - A seed tie between an upper slot and a higher charged slot goes to the
       upper slot
     - Top-level ``jets_ties`` (neutral slot 1 against charged slot 2)
   * - ``c_jet_pt_tie``
     - Two jets of one event with equal exact pT
     - Top-level ``jets_ties``
   * - ``c_jet_sort_reordered``
     - A jet placed ahead of a jet formed before it
     - Top-level ``jets_ties`` and ``jets_random``
   * - ``c_jet_cone_inside``
     - A member at dR2 equal to ``JET_CONE_DR2`` - 1
     - Top-level ``jets_ties`` (dR2 10000)
   * - ``c_jet_cone_outside``
     - A candidate with nonzero ``pt`` at dR2 equal to ``JET_CONE_DR2`` from a
       seed stays out
     - Top-level ``jets_ties`` (dR2 10001) and ``jets_seam`` (dR2 65536)
   * - ``c_jet_cone_clamp``
     - With ``JET_CONE_DR2`` at 261121, a candidate more than 511 counts from
       the seed in eta or phi stays out
     - Top-level ``jets_random``
   * - ``c_jet_seam``
     - A member whose phi difference from its seed wraps at the seam
     - Top-level ``jets_seam``
   * - ``c_jet_seed_threshold``
     - A seed whose ``pt`` equals ``JET_SEED_PT``
     - Top-level ``jets_ties``
   * - ``c_jet_zero_pt_in_cone``
     - A filled candidate slot with ``pt`` 0 inside a cone stays out
     - Top-level ``jets_ties`` (pile-up tracks) and every test with neutrals
       of weight 0
   * - ``c_jet_neutral_member``
     - A neutral candidate seeds or joins a jet
     - Top-level ``jets_random`` and ``jets_ties``
   * - ``c_jet_muon_member``
     - A muon candidate seeds or joins a jet
     - Top-level ``jets_random`` and ``jets_ties``
   * - ``c_jet_pt_overflow``
     - A jet whose exact pT exceeds 65535, sent as 65535 with ``pt_ovf``
     - Top-level ``jets_saturated``
   * - ``c_jet_sat_member``
     - A jet with a saturated member carries ``sat``
     - Top-level ``jets_saturated`` and ``fault_saturated``
   * - ``c_jet_settings_switch``
     - A record whose ``JET_SEED_PT`` and ``JET_CONE_DR2`` both differ from
       those of the record before it
     - Top-level ``jets_random`` and ``jets_settings``
   * - ``c_jet_range_refused``
     - Writes of 0 and 16384 to ``JET_SEED_PT`` and writes of 0 and 261122
       to ``JET_CONE_DR2``, all refused
     - Top-level ``jets_settings``
   * - ``c_jet_commit_at_readout``
     - A commit one cycle before its event's read-out applies to it, and one
       in the read-out's first cycle applies late to the next event
     - Top-level ``jets_settings``
   * - ``c_jet_token_lost``
     - A record released at the clear after its jet token was removed, with
       both jet beats zero
     - Top-level ``watchdog_lost_token``
   * - ``c_jet_token_spurious``
     - A spurious jet token between the jet steps of two events
     - Top-level ``watchdog_extra_every``
   * - ``c_ht_jet_pt_equal``
     - A jet whose exact pT equals ``HT_JET_PT`` is an HT jet
     - Top-level ``ht_mht_edges``
   * - ``c_ht_jet_pt_below``
     - A jet whose exact pT is ``HT_JET_PT`` - 1 is left out of HT
     - Top-level ``ht_mht_edges``
   * - ``c_ht_jet_eta_equal``
     - A jet whose seed \|eta\| equals ``HT_JET_ETA`` is an HT jet
     - Top-level ``ht_mht_edges`` (both signs)
   * - ``c_ht_jet_eta_above``
     - A jet whose seed \|eta\| is ``HT_JET_ETA`` + 1 is left out of HT
     - Top-level ``ht_mht_edges`` (both signs)
   * - ``c_ht_every_jet``
     - An event of two or more jets in which every jet is an HT jet
     - Top-level ``ht_mht_edges`` (``HT_JET_PT`` 0) and ``ht_mht_switch``
   * - ``c_ht_no_jet``
     - An event of two or more jets in which no jet is an HT jet
     - Top-level ``ht_mht_switch`` and ``ht_mht_edges`` (``HT_JET_PT`` at its
       largest value)
   * - ``c_ht_settings_switch``
     - A record whose ``HT_JET_PT`` or ``HT_JET_ETA`` differs from that of the
       record before it
     - Top-level ``ht_mht_switch`` and ``ht_mht_random``
   * - ``c_ht_range_taken``
     - Writes of 0, the largest value and all ones are taken by
       both ``HT_JET_PT`` and ``HT_JET_ETA``
     - Top-level ``ht_mht_edges``

The isolation cases and the em bit have cover points too. The model sets them
when it forms the isolation beat of a locked event from its candidates with
that event's settings, and when it gives a candidate its em bit.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_iso_electron``
     - An event with an electron seed
     - Top-level ``iso_random``, ``iso_edges`` and every test that reads
       the ``full`` or ``random`` case file
   * - ``c_iso_photon``
     - An event with a photon seed
     - Top-level ``iso_random`` and ``iso_edges``
   * - ``c_iso_tau``
     - An event with a tau seed
     - Top-level ``iso_random``, ``iso_edges`` and every test with objects
   * - ``c_iso_ovf``
     - An isolation sum past 65535, sent as 65535 with ``ovf``
     - Top-level ``iso_edges`` (six saturated electrons and six saturated
       taus) and ``iso_random``
   * - ``c_iso_quota_electron``
     - A fourth electron seed that takes no entry
     - Top-level ``iso_edges``
   * - ``c_iso_quota_photon``
     - A fourth photon seed that takes no entry
     - Top-level ``iso_edges``
   * - ``c_iso_quota_tau``
     - A third tau seed that takes no entry
     - Top-level ``iso_edges`` and ``iso_random``
   * - ``c_iso_seed_threshold``
     - A seed whose ``pt`` equals the threshold of its kind
     - Top-level ``iso_edges``
   * - ``c_iso_inner_edge``
     - A candidate at dR2 equal to a nonzero inner bound is counted
     - Top-level ``iso_edges`` and ``iso_seam``
   * - ``c_iso_cone_edge``
     - A candidate at dR2 equal to the cone bound is left out
     - Top-level ``iso_edges`` and ``iso_seam``
   * - ``c_iso_seam``
     - A counted candidate whose phi difference from its seed wraps at the
       seam
     - Top-level ``iso_seam``
   * - ``c_iso_inner_past_cone``
     - A seed whose inner bound is at or past its cone, with a sum of 0
     - Top-level ``iso_edges`` and ``iso_random``
   * - ``c_em_charged``
     - A charged candidate whose track linked to a cluster with ``em`` set
     - Every top-level test with the ``full``, ``random`` or ``iso`` case
       file
   * - ``c_em_neutral``
     - A neutral candidate whose cluster has ``em`` set
     - Every top-level test with clusters
   * - ``c_topn_full``
     - An event with 16 or more candidates, so the list is full
     - Top-level ``topn_random`` (191), ``clean_full`` (101)
   * - ``c_topn_few``
     - A locked event with 1 to 15 candidates
     - Top-level ``topn_few`` (193), ``topn_random`` (191)
   * - ``c_topn_none``
     - A locked event with no candidate of ``pt`` above 0
     - Top-level ``topn_few`` (193)
   * - ``c_topn_unlocked``
     - An unlocked event, whose top-N record lists nothing
     - Top-level ``topn_few`` (193), ``fault_silent`` (112)
   * - ``c_topn_tie``
     - Two listed entries of equal ``pt``
     - Top-level ``topn_ties`` (192), ``topn_saturated`` (194)
   * - ``c_topn_tie_in_beat``
     - Two candidates of one beat with equal ``pt`` are both listed
     - Top-level ``topn_ties`` (192)
   * - ``c_topn_tie_across_beats``
     - Two listed entries of equal ``pt`` from different candidate beats
     - Top-level ``topn_ties`` (192)
   * - ``c_topn_tie_at_last``
     - The 16th entry and the first candidate left out have equal ``pt``
     - Top-level ``topn_ties`` (192)
   * - ``c_topn_saturated``
     - An entry at ``pt`` 16383
     - Top-level ``topn_saturated`` (194)
   * - ``c_topn_empty``
     - A lost event whose top-N release comes after the clear gets an empty top-N record
     - Top-level ``topn_watchdog`` (196), the watchdog tests
   * - ``c_topn_stands_main_empty``
     - A lost event whose top-N record was released by the clear keeps it beside an empty record
     - Top-level ``topn_watchdog`` (196), ``watchdog_lost_token`` (122)
   * - ``c_topn_clear_on_bus``
     - A clear while a top-N record is on the bus
     - Top-level ``topn_watchdog`` (196)
   * - ``c_topn_release_at_clear``
     - A top-N release in the cycle of a clear
     - Top-level ``topn_watchdog`` (196)
   * - ``c_topn_cut``
     - A top-N record cut 126 cycles after its release
     - Top-level ``topn_backpressure`` (195)
   * - ``c_topn_drop``
     - A top-N record dropped whole
     - Top-level ``topn_backpressure`` (195)
   * - ``c_topn_stall_at_budget``
     - A top-N trailer accepted in the last cycle before the check
     - Top-level ``topn_backpressure`` (195)
   * - ``c_topn_trailer_at_check``
     - A top-N trailer on the bus at the check, which keeps the record whole
     - Top-level ``topn_backpressure`` (195)
   * - ``c_topn_stall_check_late``
     - The stall check of a top-N record is made due by a slot after s + 2,
       because slot s + 2 is not active, and the record is cut, dropped or
       has its trailer on the bus at the check
     - Top-level ``stall_check_late`` (166) and ``topn_check_late`` (198)
   * - ``c_topn_check_past_budget``
     - The stall check of a top-N record applies after release + 126, because
       no active slot of its parity started before then, and the record is
       cut, dropped or has its trailer on the bus at the check
     - Top-level ``topn_check_late`` (198)
   * - ``c_topn_token_lost``
     - The top-N release token of an event is removed
     - Top-level ``watchdog_topn_token`` (199)
   * - ``c_topn_token_spurious``
     - A top-N release token where none is predicted
     - Top-level ``watchdog_topn_token`` (199)
   * - ``c_topn_both_stalled``
     - Both ports stalled in one cycle
     - Top-level ``topn_backpressure`` (195), every test with random stalls

The model sets the tau cover points ``c_tau_one_prong``,
``c_tau_one_prong_pi0``, ``c_tau_three_prongs``, ``c_tau_other_prongs``,
``c_tau_isolated``, ``c_tau_not_isolated``, ``c_tau_iso_edge``,
``c_tau_pi0_edge``, ``c_tau_signal_edge``, ``c_tau_shared``, ``c_tau_both``,
``c_tau_saturated``, ``c_tau_prongs_saturated``,
``c_tau_near_neutral_hadron``, ``c_tau_near_muon`` and
``c_tau_near_off_vertex`` when it forms the taus of a locked event. The
testbench sets the others when it forms the taus of a whole, locked record
from the record's own candidates with the settings it wrote for that event,
and when a tau check of a switch or a clear passes. The test ``tau_edges``
fails unless every one of them except the seam, switch and clear points was
hit, and the test ``tau_random`` fails unless decay modes 0 and 2, isolated
and not isolated taus and both seeds were.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_tau_iso_equal``
     - 128 x iso equal to ``TAU_ISO_REL`` x pT, with iso above 0
     - Top-level ``tau_edges``
   * - ``c_tau_iso_rel_zero``, ``c_tau_iso_rel_one``, ``c_tau_iso_rel_max``
     - A record checked with ``TAU_ISO_REL`` 0, 128 and 255
     - Top-level ``tau_edges`` and ``tau_switch``
   * - ``c_tau_no_seed``
     - A whole, locked record without a tau seed
     - Top-level ``tau_edges`` and ``tau_random``
   * - ``c_tau_two_prongs``, ``c_tau_four_prongs``
     - A tau of two and of four prongs
     - Top-level ``tau_edges``
   * - ``c_tau_pt_overflow``, ``c_tau_photon_overflow``
     - A tau pT and a photon pT past 65535
     - Top-level ``tau_edges``
   * - ``c_tau_sat_member``
     - A member with ``sat`` set
     - Top-level ``tau_edges``
   * - ``c_tau_signal_inside``, ``c_tau_signal_outside``
     - A member at dR2 ``TAU_SIGNAL_DR2`` - 1, and a candidate of member kind
       at dR2 ``TAU_SIGNAL_DR2``
     - Top-level ``tau_edges``
   * - ``c_tau_signal_min``, ``c_tau_signal_max``
     - A tau with ``TAU_SIGNAL_DR2`` 1 and with 261121
     - Top-level ``tau_edges``
   * - ``c_tau_pi0_equal``, ``c_tau_pi0_below``
     - One prong with a photon pT equal to ``TAU_PI0_PT`` and one below it
     - Top-level ``tau_edges``
   * - ``c_tau_seam``
     - A member across the phi seam from its seed
     - Top-level ``tau_seam``
   * - ``c_tau_settings_held``
     - The tau of pT 400 and isolation 100 before a switch of ``TAU_ISO_REL``
       from 128 to 0 is isolated (DR-26)
     - Top-level ``tau_switch``
   * - ``c_tau_jets_lost``
     - A record kept at the clear after its jets were lost has a zero tau
       beat (DR-25)
     - Top-level ``tau_watchdog``

The model sets the calibration cover points when it calibrates the jets of a
locked event with calibration on, and ``c_jcal_ht_past_field`` when it
forwards a partial. The test ``jcal_edges`` fails unless each of the first ten
below was hit, and ``jcal_random`` unless ``c_jcal_sort_reordered`` was.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Stimulus
   * - ``c_jcal_factor_zero``
     - A jet calibrated with factor 0
     - Top-level ``jcal_edges`` (eta bin 2) and ``jcal_random``
   * - ``c_jcal_factor_one``
     - A jet calibrated with factor 1
     - Top-level ``jcal_edges`` (eta bin 3) and ``jcal_random``
   * - ``c_jcal_factor_unity``
     - A jet calibrated with factor 1024 while calibration is on
     - Top-level ``jcal_edges`` (eta bin 15) and ``jcal_random``
   * - ``c_jcal_factor_max``
     - A jet calibrated with factor 4095
     - Top-level ``jcal_edges`` (eta bin 15) and ``jcal_random``
   * - ``c_jcal_pt_bin_edge``
     - A jet whose exact pT is b << ``JET_CAL_SHIFT`` for a b from 1 to 31,
       the first pT of bin b
     - Top-level ``jcal_edges``
   * - ``c_jcal_pt_bin_clamp``
     - A jet whose exact pT shifted by ``JET_CAL_SHIFT`` is above 31 takes
       pT bin 31
     - Top-level ``jcal_edges`` and ``jcal_random``
   * - ``c_jcal_eta_bin_edge``
     - A seed at \|eta\| 128 e for an e from 1 to 15, the first \|eta\| of
       eta bin e
     - Top-level ``jcal_edges`` (128, -128 and 1920)
   * - ``c_jcal_eta_bin_last``
     - A seed in eta bin 15. The clamp of the eta bin acts only at -2048,
       which no candidate carries
     - Top-level ``jcal_edges`` (1920, 2047 and -2047)
   * - ``c_jcal_zero_pt_jet``
     - A jet of calibrated pT 0
     - Top-level ``jcal_edges``
   * - ``c_jcal_zero_pt_tie``
     - Two jets of one event at calibrated pT 0, in the order formed (DR-31)
     - Top-level ``jcal_edges``
   * - ``c_jcal_sort_reordered``
     - The factors place a jet ahead of one of higher exact pT, or of equal
       exact pT formed before it
     - Top-level ``jcal_random``
   * - ``c_jcal_ht_past_field``
     - A merged HT sum past 2^24 - 1 forwarded exactly on ``cascade_o``
     - Every top-level test at chain position above 0 (upstream HT partials
       of up to 2^25)

Formal proofs
=============

``make formal`` runs six SymbiYosys proofs, each with a harness that
constrains the inputs the way the rest of the block drives them. Each is a
full proof (k-induction or PDR), and each but the top-N proof has a cover
task that shows its main check can be reached. The Formal proofs document gives their properties,
engines and what they leave out.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Folder
     - Property
   * - ``formal/slot_timer``
     - Every active slot gets exactly one read-out at slot start + D and one
       release at slot start + L with its slot count, and no other slot gets
       either
   * - ``formal/out_pack``
     - With a consumer that is always ready, each release sends 56 beats with
       one ``tlast`` handshake (the record RAMs are replaced by a stub). With a
       stalling consumer and a slot timer that stops and starts again, at a
       16-bit and a 2-bit slot count, each release leaves as one record or one
       drop, each open count equals the started active slots of its label not
       yet released and agrees with the owner tags where a cut or a drop is
       decided, and a cut, a drop, a wrap of the slot count under stall and a
       restart are reached
   * - ``formal/event_align``
     - One token per read-out; while locked, each token's number is the
       previous one's plus the slot difference (no event number lost or
       duplicated); relock exactly at the ``RELOCK``-th read-out; at most one
       accepted header per link per window
   * - ``formal/sum_tree``
     - The local sums equal the exact sum of the event's candidates, the
       local track sums the exact sum of its candidates whose ``vertex`` bit is
       set, and the local HT sums equal those given with the event's jets
   * - ``formal/jet_cluster``
     - No candidate slot is claimed by two jets, every jet holds its own
       seed, the seed is the unclaimed entry with the highest pT at least
       ``JET_SEED_PT`` (ties to the lower slot), and the cone test's clamped
       distance terms and member rule hold (at four capture entries)
   * - ``formal/jet_iso``
     - The isolation seeds are the first of each kind up to its quota in slot
       order, every request issues in its cycle of the schedule and at no
       other, no stage takes two requests in a cycle, and no isolation mask
       reaches a jet's members, the claims or the px, py and count trees (at
       eight capture entries)
   * - ``formal/topn``
     - Each top-N release leaves as exactly one record or one drop, with the
       clear and the consumer's ready free and a slot timer that stops and
       starts again, at a 16-bit and a 2-bit slot count, and no record is
       longer than 18 beats

Mutants
=======

``dv/mutants.tsv`` lists the planted faults, drawn by
``scripts/mutants/draw.py`` from a fixed seed over the lines of the units whose
tests passed, with each fault picked from a fixed list of operators. The first
draw gave 15 faults in control logic and 15 in the datapath. Each later
feature added rows of its own units with a new seed, and the comment lines of
the table give every draw's command. A draw can also keep to named files of
its units (``--files``), which the draw of M64 to M69 used to reach the top-N
packer and the control unit's counters and slot timer, or to the lines whose
text matches a pattern (``--match``). ``--unit-cap`` raises the limit of two
rows per unit and class for such a narrow draw. The draw of M70 to M73 used
``--match topn`` on the control unit, which leaves exactly four lines: the
top-N release offset, pulse and slot of the slot timer, and the line that adds
the top-N packer's busy to the block's busy. The lines of the ``TOPN_CUTS``
and ``TOPN_DROPS`` counters carry no operator of the list, so no fault can be
drawn on them. The draw of M74 to M79 used ``--match '[Tt]au|prong|photon'``
on the jet unit and the record packer, which keeps it to the lines of the
hadronic taus. Rows whose line was later removed from the RTL left the table,
so it now holds 69 faults, 37 in control logic and 32 in the datapath.

``make mutants`` makes one job of each mutant. The job copies the design to
its own folder under ``build/mutants``, applies the fault with
``scripts/mutants/run.py`` and runs the unit test named in the table on seed 1.
A mutant is killed when its test fails with a check, an assertion or the cycle
watchdog of the testbench. A build error is no kill. Each run also has a
wall-clock guard of one hour, far above the few minutes that the slowest unit
test takes on a loaded machine, which only catches a hang. A run stopped by the
guard is marked not judged and fails the target. You can run a few mutants
with ``make mutants MUTANT_IDS="M05 M30"``, which writes their outcomes to
``build/mutants/results.tsv`` and leaves ``dv/mutants_results.tsv`` as it is.

A mutant is judged only against a passing run of its unmutated test. When
``make test`` ran that test in the same make (``make checks``, or ``make test
mutants``), the mutant flow takes its result instead of running it again.
``dv/run_unit.sh`` stores beside each result a digest of the RTL, the unit's
folder, the run scripts and the seed, and a result is taken only when its
digest equals that of the current files. Otherwise the unmutated test runs
in a copy of its own. Survivors that are proved equivalent to the design, or
waived with a reason (two at most), are listed in
``dv/mutants_survivors.tsv``, and the target fails on any other survivor and
on any mutant that is not judged. The outcomes are in ``dv/mutants_results.tsv``.
An equivalence proof made with SymbiYosys stays in the repository, and ``make
mutant-proofs`` runs it again outside CI (see the Formal proofs document,
section Mutant proofs). M74 is proved that way.

Coverage
========

Every Verilator build counts lines, branches and cover points: the unit
benches, both top-level benches and the chain bench. Each Verilator run of
``make test`` therefore leaves its coverage data beside its log
(``build/units/<unit>/coverage.dat``, ``build/top/verilator/<test>.dat``,
``build/top_reduced/verilator/<test>.dat`` and
``build/chain/verilator/<test>.dat``). The data of a Verilator run of seed
2 (``coverage.s2.dat``) is not merged. ``make coverage`` merges the data of the
passing runs in ``build/coverage`` and reports on the files of ``rtl/``. A
test whose data is missing, or older than a file of ``rtl/`` or ``dv/``, is
first run again through make, so ``make coverage`` also works on its own.
Testbenches and macro models are not measured (``dv/scripts/coverage.vlt``).
The target fails when lines or branches of the RTL as a whole fall below 90%
after exclusions, when a test fails, when a cover point is never hit, or when
a cover point named in this plan exists nowhere. Data of a failing test is not
merged.

The chain bench builds the member that its eight instances share as one
hierarchical block. The final process of such a block deletes its model, and
with it the counters that the coverage data point to, so the bench has its own
main loop (``dv/chain/tb_chain_main.cpp``) that writes the data before the
final processes run. The main loop that Verilator generates writes them after,
which crashed every chain run with coverage on. The counts of the eight
instances are merged by source line.

A line counts as covered when a statement block that contains it ran. Every
side of an ``if``, every ``case`` item and both sides of ``?:`` count as
branches. Verilator 5.052 never counts a branch that ends in ``return``. Such
branches stay in the figures as missed and are marked "ends in return" in the
report, which is why ``ym_ctrl.sv`` shows below 90% on its own.

Exclusions are listed in ``dv/coverage_waivers.txt``, one a line: the file,
the line range, the quoted text that starts the range, and the reason. Only
code that cannot run in the design is excluded: functions evaluated at
elaboration, assertion checkers, unreachable defaults, and files that no test
compiles. ``python3 dv/scripts/coverage.py --report-only`` reports the last
run again.

Continuous integration
======================

``.ci/run`` installs the packages that the checks need, checks that every tool
is found, and runs the checks from an empty home folder with ``-j`` of all
cores. It runs ``make lint elab`` first and then ``make checks``, which holds
``make test``, ``make formal`` and ``make mutants`` in one make. Every
Verilator build, proof task, test run and mutant run takes its slots from the
job server of that one make, so the checks never hold more jobs than there are
cores. The benches and the proof tasks start first, the longest proof tasks
ahead of the others. The other test runs wait until the benches are built, so
that the two runs that take minutes (``throughput`` and ``chain_clean``) start
as soon as their bench is there. Make starts a job whose prerequisites were
still building only on its next pass over the prerequisites, and without the
wait those two runs started behind all the others. Each mutant starts once the
Verilator run of its unmutated unit test has ended. ``make coverage`` runs
last and merges the data that ``make test`` left.

Verilator compiles the unit and top-level benches through ccache when it is
installed, and ``.ci/run`` installs it. The cache is placed in
``build/ccache``. Paths below the repository root are hashed as relative
paths, so a mutant's copy of the design finds the objects that its unmutated
unit test left, and only the parts of the model that the fault changes are
compiled again. This is why a mutant waits for its unit test. The unit benches
also share the objects of Verilator's runtime library, and the two top-level
benches share theirs.
Without ccache the benches are compiled in full, and each build prints a line
saying so, because the cache only saves time and changes no result.

To see where the time of the checks goes, you can run any make target through
``scripts/profile_checks.sh``, for example ``scripts/profile_checks.sh -j8
checks``. It passes its arguments to make and times every recipe (bench
build, test run, proof task, mutant build and run) without changing it. Each
recipe adds a row to ``build/profile.tsv`` with its target, kind, start and
end (Unix seconds), duration and exit status, and the script then prints the
ten longest recipes and returns the status of make.

``.ci/run`` judges each of the three targets by its own count line
(``N passed, N failed``, ``formal: N passed, N failed`` and ``mutants: ...
N failed``) and fails when a count shows a failure, when a target printed no
count, or when any make fails. The test count is repeated as the last line.
A wall-clock guard of one hour on each test run (``TEST_TIME_LIMIT``) only
catches a hang, and a run that reaches it fails. The testbenches end every
other run by their own cycle watchdogs.

Not tested or not built
=======================

* The reduced configuration runs eleven of the top-level tests, not all of
  them.
* ``COUNTER_CLEAR`` is exercised in ``ym_ctrl`` and ``ym_top_regs``, and
  ``DROPS`` is compared per link, and per reason only for ``STALE``, at the
  top level. The watchdog tests run in the full configuration at chain
  position 2 only.
* The cover points exist only in ``tb_top``. The unit tests named in the
  Cover points tables are reached by construction of their stimulus and not
  by a measured hit.
* Mid-run resets are not part of any proof, and the proofs cover each unit on
  its own.
