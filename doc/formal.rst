=============
Formal proofs
=============

Six units of yurt-met have formal proofs: the slot timer, the record packer,
the event aligner, the sum tree, the jet unit and the top-N unit. The jet unit
has two, one for the clustering and one for the isolation and the hadronic
taus. Each proof lives in its own folder under ``formal/``. The harness module ``<name>_fv.sv`` instantiates the
unit, constrains its inputs and holds the checks, and ``<name>.sby`` tells
SymbiYosys how to run it. The two jet unit harnesses share the input streams of
``formal/jet_cluster/jet_streams_fv.sv`` (one weight token per slot with its 48
beats and the rotation's token with its own, both free after a clear).

Running the proofs
==================

``make formal`` runs every task of every ``formal/*/*.sby`` file as a make job
of its own, prints one line per task and ends with a count of the tasks. It
fails when a task fails, stops with an error or ends undecided, and when a
task that SymbiYosys lists for a file has no result. Under ``make -jN`` the
tasks of all proofs share the N job slots, and the longest tasks start first.
``make formal PROOFS="jet_iso topn"`` runs the tasks of the named proofs only.
The work folders and logs are placed in ``build/formal``, one of each per task
(``build/formal/jet_iso_cover`` and ``build/formal/jet_iso.cover.log``). To run
a single task by hand, call SymbiYosys from the repository root, because the
file paths in the ``.sby`` files are relative to it::

    sby -f -d build/formal/slot_timer_cover formal/slot_timer/slot_timer.sby cover

Every ``.sby`` file has a ``prove`` task, which is the proof itself, and a
``cover`` task, which drives the design into a state in which the main check
has something to check, such as the read-out of an active slot. The top-N
unit's file splits its cover task in four and proves at two slot-count widths,
the record packer's has five more tasks, and the isolation proof gives each of
its three tau covers a task of its own (see Record packer, Isolation and taus
and Top-N unit).
A cover that cannot be reached fails the proof, so constraints that leave no
legal trace are caught.

Yosys reads the RTL with ``read_slang`` and with ``SYNTHESIS`` defined, which
leaves out the units' own concurrent assertions, because the proof front end
takes no implication in a property. Each harness therefore states its checks
twice: as immediate assertions under ``FORMAL`` for the proof, and as
concurrent assertions otherwise, so that a simulation of the harness checks
them too.

Every harness holds reset in the first cycle and releases it for good.
Helper assertions in each harness tie the unit's internal registers to the
harness state. They are proven like the main checks and let the induction
close at a small depth. They name internal signals, so a renamed register
stops the proof at elaboration and fails it.

Results
=======

All seven proofs are complete, which means that the checks hold in every
reachable state and not only for a bounded number of cycles. The run times
below were measured on an 8-core machine that other jobs loaded heavily, with
a load average of 20 to 28, each proof with its own make target
(``make build/results/formal.NAME``) or one task at a time, so they are well
above the times of an idle machine.
On that machine ``make build/results/formal.out_pack`` took 292 s and
``make build/results/formal.topn`` 461 s. The two jet unit proofs were last
run with the jet calibration in place, one after the other and with a load
average of 10 to 16. Then ``make build/results/formal.jet_cluster`` took 156 s
and ``make build/results/formal.jet_iso`` 792 s, and each task time in the
table is the elapsed time that SymbiYosys gives for it in that run.

.. list-table::
   :header-rows: 1
   :widths: 14 26 30 15 15

   * - Proof
     - Unit
     - Engine
     - Proof time
     - Cover time
   * - ``slot_timer``
     - ``ym_ctrl_timer``
     - smtbmc with yices, k-induction, depth 3
     - 3 s
     - 5 s (depth 80)
   * - ``out_pack``
     - ``ym_out_pack``
     - abc pdr, and for ``open`` and ``open_narrow`` smtbmc with bitwuzla,
       k-induction, depth 1
     - 50 s, ``open`` 14 s, ``open_narrow`` 18 s
     - 222 s (depth 60), and with btormc ``reach_cut`` 150 s (depth 546),
       ``reach_wrap`` 96 s (depth 520), ``reach_restart`` 64 s (depth 460)
   * - ``event_align``
     - ``ym_event_align``, ``ym_align_link``
     - smtbmc with yices, k-induction, depth 3
     - 7 s
     - 3 min (depth 80)
   * - ``sum_tree``
     - ``ym_sum_tree``
     - smtbmc with yices, k-induction, depth 4
     - 3 s
     - 115 s (depth 95)
   * - ``jet_cluster``
     - ``ym_jet_cluster`` and its parts
     - smtbmc with bitwuzla, k-induction, depth 3
     - 9 s
     - 155 s (depth 70, boolector)
   * - ``jet_iso``
     - ``ym_jet_iso`` in ``ym_jet_cluster``
     - smtbmc with bitwuzla, k-induction, depth 3
     - 298 s
     - 622 s (depth 62, boolector), ``cover_tau`` 792 s (depth 68 from
       step 63, boolector)
   * - ``topn``
     - ``ym_topn`` and its parts
     - abc pdr
     - 173 s, ``prove_narrow`` 179 s
     - with btormc ``cover_record`` 208 s (depth 340), ``cover_stall``
       101 s, ``cover_wrap`` 68 s and ``cover_restart`` 42 s (depth 520)

Slot timer
==========

The harness picks one cycle, any cycle and not only a slot start, and follows
it for L cycles, with L the value of ``LATENCY`` in that cycle and D = L - 284.
The proof shows that:

* D cycles later ``readout`` is high exactly when the picked cycle was phase 0
  of an active slot, and ``readout_slot`` then carries that slot's count;
* L cycles later the same holds for ``emit`` and ``emit_slot``;
* ``busy`` stays high from phase 0 of an active slot until its release, so a
  ``LATENCY`` write cannot land while the slot waits;
* every read-out and release pulse has seen one latency for its whole delay.

Because the picked cycle is free, every active slot gets exactly one read-out
at D and one release at L, and a slot that is not active gets neither. The
proof also shows the schedule that the other proofs rely on:

* ``slot_start`` is high exactly at phase 0 of a running timer;
* while the timer runs, the phase steps by one, and the slot count and
  ``accept`` change only at a slot start, where the count steps by one or
  restarts at 0;
* read-out and release pulses come only while the timer runs, at least 64
  cycles apart.

``LATENCY`` is kept within 324 to 480 and may change only in the cycle after
one with ``CTRL.enable`` and ``busy`` low, as the register rules allow.
``slot_sync_i``, ``CTRL.enable`` and the packer's busy flag are free.

Record packer
=============

The record packer's file has seven tasks. The ``prove`` and ``cover`` tasks
leave the schedule fields free, with releases at least 64 cycles apart. While
the consumer has been ready since reset, the proof shows that every release
offers the header of a record in the release cycle, with the released slot in
it. ``rec_tvalid_o`` then stays high for exactly 56 cycles, the handshake of
the ``rec_tlast_o`` beat comes 55 cycles after the release, and no record is cut
or dropped. Beyond these, there are no ``tlast`` handshakes, so every release
ends exactly one record. ``rec_tready_i`` is free, so these checks hold up to
the first stall.

The ``open`` and ``open_narrow`` tasks run the packer with a slot timer of
its own that follows the rules of the control unit. The timer starts at a
``slot_sync_i`` pulse while the block is enabled and idle, with the slot count
at 0, stops while the block is disabled and idle, and may start again any
number of times. Each slot may be active or not, and ``LATENCY`` takes any
legal value (352 to 508) for the whole run. The consumer is free, so records
are cut and dropped. The harness counts slots in ``CountW`` bits, which the
packer carries in its 16-bit slot fields. The packer only compares slot
counts and takes the label from their low bits, so a narrow count wraps for
it as the 16-bit count does. ``open`` runs at the product's 16 bits, and
``open_narrow`` at 2 bits, where every later slot of a label has the slot
count of the one before it. The proof shows that:

* each release leaves as exactly one record or one pulse of
  ``record_drop_o``. The harness adds one for each release and takes one for
  each header offered and each drop, and the count never falls below zero
  and never exceeds four, or five while a record is loaded behind an
  accepted trailer;
* while a release is owed, ``rec_tvalid_o`` is high, except in a cycle that
  drops a due record ahead of it;
* a header is offered only in a release cycle, in the cycle after a trailer
  is accepted or in the cycle after a drop;
* a trailer follows at least one beat, and no record sends more than 55 beats
  before its trailer;
* the open count of each label equals the number of its active slots that
  have started and are not yet released;
* wherever the egress decides whether to cut the record on the bus or to drop
  a waiting record, the open count of the record's label agrees with its
  owner tags. The storage is needed back exactly when the label's count of
  active slots and its count of releases, both modulo 4, differ.

The last point is the check of the ``a_send_needed_as_owner`` and
``a_queue_needed_as_owner`` assertions of ``ym_stream_egress``. The harness
states it again with tags of its own, because the proof front end leaves out
the RTL assertions. The other points are stated in the harness as concurrent
assertions of a plain expression, and ``ym_stream_egress`` checks the same
accounting in simulation (``a_one_record_per_emit``,
``a_start_in_release_order``, ``a_drop_in_release_order``,
``a_whole_until_trailer``).

Helper assertions tie the open counts, the age counters, the due flags and the
tags to a history of active slots in the harness, which keeps the label of
each slot. They also show that a slot of the history that started in the
current run carries the label of its slot count, that a slot from an earlier
run was released before the last start, that the timer does not stop while a
slot waits for its release, and that a waiting record, and the record on the
bus until its cut, was released in the history unless it is overdue. A due
record is dropped within one cycle for each record ahead of it in the queue,
and the record on the bus is cut in the cycle it becomes due. With them the
induction closes at depth 1. None of the helpers compares slot counts, so the
proof covers a record held while the slot count wraps and a count that
restarts at 0.

The harness's phase counts on while its timer is stopped, so a start falls on
a multiple of 64 cycles after reset. The packer holds nothing that depends on
the phase of a start except its age counters, which reach the deadline before
the first release of the new run.

Three reach tasks hold ``LATENCY`` at 352 and send no tokens, and check their
covers only from a few steps before the goal, because a cover search from the
start takes too long at these depths:

.. list-table::
   :header-rows: 1
   :widths: 18 66 16

   * - Task
     - Goal
     - Step
   * - ``reach_cut``
     - With the consumer stalled and every slot active, the first record is
       cut and the second dropped
     - 477, 541
   * - ``reach_wrap``
     - At a 3-bit slot count with the consumer stalled, a slot starts with
       the count of the record held on the bus, and that slot cuts it
     - 513, 514
   * - ``reach_restart``
     - With the consumer ready, the timer starts again after it has stopped
     - 449

Tokens, candidate beats, MET results and jets are free in every task. The
record RAMs are replaced by a stand-in whose read data is free, so the beat
contents are not checked.

Event aligner
=============

The proof shows that:

* a token leaves two cycles after every read-out and at no other time, a
  pipeline clear included, and it carries the read-out's slot;
* after a clear that comes two or more cycles after the last read-out start,
  no lane is valid until the next read-out;
* a locked token has the number of the token before it plus the difference
  of their slot counts, modulo 2^16, unless its number was taken from the
  links at its own read-out, as at a first lock or a relock, so consecutive
  active slots get consecutive numbers;
* while locked, the aligner takes another number exactly at the read-out that
  completes ``RELOCK`` consecutive read-outs with o > m (the counts of the
  interface specification, section Lock), and never earlier;
* each enabled link accepts at most one header into a region between two
  clears of that region.

The slot count changes only at a slot start, where the region of the new slot
is cleared, so the last point gives at most one accepted header per link and
window.

Read-outs are constrained to come only while the timer runs and at least 64
cycles apart, which the slot timer proof shows. The static settings are held
constant and ``RELOCK`` is at least 1. The receiver words of all six links,
the other schedule fields, the pipeline clear, its carry and the bank switch
inputs are free. The link buffers are replaced by a stand-in whose read data is free.
The cover task lets only link 0 carry headers, which shortens its search.

Sum tree
========

The harness picks one event and adds the px, py and weighted pT of both
candidates of its 48 beats. The proof shows that the event's report on
``merge_o`` carries its slot and local sums equal to these exact sums, and
that the report comes at most 148 cycles after the token. It shows in the
same way that the report's local track sums equal the exact sums over the
candidates whose ``vertex`` bit is set. The jets come 88 cycles after their
token, and the report's ``local_ht`` equals the HT sums given with them. The proof takes
the candidate fields at their full widths with no restriction on their
values. The 25-bit and 24-bit sums cannot wrap, because 96 candidates of at
most 2^15 in magnitude sum to less than 2^22.

Each token comes with the first of 48 consecutive beats, tokens are at least
64 cycles apart, ``CASCADE_WINDOW`` is at most 35 and the static settings are
constant. The jets always come in their cycle with the event's slot, so the
proof does not cover an event whose jets an upset removed. The cascade input
is free.

Jet unit
========

The ``jet_cluster`` proof checks the clustering of the Jets section in every
iteration of the loop. It shows that:

* the seed select delivers the unclaimed entry with the highest ``pt`` among
  those with ``pt`` > 0 and ``pt`` >= ``JET_SEED_PT`` of a locked event, the
  lower slot on a tie, with that entry's slot, pT, eta and phi, and that it
  finds no seed when there is none;
* in the cone test, each entry's two distance terms against the seed, \|deta\|
  and \|dphi\| with dphi taken modulo 4096, both clamped to 511, are those of
  the Jets section;
* the member mask holds the seed and every other unclaimed entry with ``pt`` >
  0 whose two squared terms add up to less than ``JET_CONE_DR2``;
* no candidate slot is a member of two jets of one event, and every jet that
  found a seed holds that seed's slot among its own members.

The harness takes the lock, ``JET_SEED_PT`` and ``JET_CONE_DR2`` at the
weight token, and the pT, eta and phi of each entry from the capture. Its
reference seed is a search of the entries one by one with plain compares, so
it shares nothing with the unit's tree of compares. The members are the held
masks, which the unit keeps for the member sums from the cone test of each
iteration until the next event's loop starts or a clear comes. The harness
notes each jet's seed in the cycle in which the seed select delivers it.

The squares of the two distance terms are taken from the unit. A harness that
squared and added the terms itself did not finish the induction step in ten
minutes, because the solver has to show two multipliers equal. The squaring is
checked in simulation only, by the ``a_cone_members`` assertion of
``ym_jet_cone``, which computes the whole distance in plain integers.

The unit runs with four capture entries (``trk_cap`` 2, ``clu_cap`` 1 and
``mu_cap`` 1, in candidate slots 0, 1, 2 and 81) and the other sizes of the
reduced configuration. The loop, the seed select and the cone test keep their
full schedule of eight iterations, and only the number of entries is smaller.
The isolation and tau requests run between the jet seeds as in the product,
so the checks hold with them in the distance stages and the trees.

The candidate fields, both banks of settings, the token fields and the
pipeline clear are free. Each weight token comes at least 64 cycles after the
one before, with its 48 beats in order. The rotation's token comes 24 cycles
after its weight token, with its own 48 beats, unless a clear has lost the
event. After a clear, beats and tokens of the lost event may still come.

The calibration tables are replaced by the record packer's RAM stand-in, so
every lookup reads a free word, and the table port is tied off. No check of the
proof depends on the calibrated values.

The induction runs on bitwuzla, which closes it in seconds. With yices it took
23 minutes once the calibration unit was added, although the logic that the
checks depend on did not change.

The cover task reaches a slot of the first jet that lies inside the cone of
the second, where the claim keeps it out, and a clear in the middle of the
loop. It runs on boolector, which needs about a third of the time that yices
takes for it.

Isolation and taus
==================

The ``jet_iso`` proof runs the jet unit with eight capture entries
(``trk_cap`` 4, ``clu_cap`` 3 and ``mu_cap`` 1, in candidate slots 0 to 6 and
81), so that four charged and three neutral slots can hold seeds, the photons
and the taus can fill their quotas, and a tau can come past its quota. The
harness builds its own seed set from the weighted beats of each fill. It takes
the slots in order, each beat's lower half before its upper half, gives each
slot its kind by the rules of the isolation table, and keeps it while its kind
has room. It also marks each entry as a prong (``ctype`` 1 with ``vertex``
set) or a photon (``ctype`` 2 with ``em`` set) from the same beats. The lock,
the isolation settings and the three tau settings are taken at the weight
token and copied for the loop when it starts. The proof shows that:

* each isolation request puts its entry's seed eta and phi into the seed
  register, and carries that seed's found flag and slot and the inner and cone
  bounds of its kind, with zeros where the entry has no seed;
* every isolation entry of the jets carries the kind and slot of the reference
  entry, and kind 0 and slot 0 where there is no seed;
* request i enters the distance stages at R + 188 + i for i = 0 to 4 and at
  R + 189 + i for i = 5 to 7, with tag i, and no request comes at another
  time;
* the four tau requests load the seed register at R + 196, 197, 199 and 200,
  from isolation entries 6, 7, 6 and 7, with the entry's seed eta and phi
  where it has a seed. No other cycle reads the seed set, so every read falls
  within its hold from R + 136 to R + 200;
* each tau request enters the distance stages one cycle after its load with
  its entry's found flag, tag t, its kind (all members, then photons) and the
  loop's ``TAU_SIGNAL_DR2``, and every entry's two distance terms against the
  tau seed are those of the Jets section;
* four cycles after its load, the all-member request of tau t loads the pT
  tree with the entries that are prongs or photons, have ``pt`` > 0 and lie at
  dR2 < ``TAU_SIGNAL_DR2`` from the seed, and the member-count tree with the
  prongs among them. The photon request loads both trees with the photons
  among them. A request without a seed loads both trees with an empty mask;
* no stage takes two requests in one cycle: the seed register, the input of
  the distance stages, both distance stages and every stage of the pT and
  member-count trees;
* an isolation or tau request never gives a member mask, the claim mask and
  the held jet flags change only in the cycle after a jet seed's cone test, a
  loop start or a clear, the px and py trees load only in the stages of the
  jet sums, and the member-count tree only in those and the tau stages;
* the tau settings that the jet unit holds for the loop are those of the
  loop's own event from R + 184 until its jets are loaded at R + 247, also
  after the next event's weight token at R + 200;
* every tau of the jets is all zero when its isolation entry has no seed, and
  otherwise carries the seed's slot, eta and phi.

The streams are constrained as in the jet proof. The weighted beats also keep
the layout of the record: a lower half is never a neutral candidate, an upper
half never a charged one, and a slot that the configuration never fills is
empty. The candidate fields, the settings, the token fields and the pipeline
clear are otherwise free.

As in the jet proof, the tau masks are checked against the squares of the
distance terms that the unit computes. The terms themselves are checked
against the seed.

The induction runs on bitwuzla, because with yices it did not finish in ten
minutes once the tau distance terms were checked.

The cover task reaches requests with an electron, a photon and a tau seed,
the last photon and the last tau entry, a tau past its quota and an isolation
sum other than 0. Three tau tasks reach one goal each: an all-member mask of
tau 0 with two prongs and a photon (``cover_tau_prongs``), a photon mask of
tau 0 with a member (``cover_tau_photon``), and the read of tau 1's seed at
R + 200 in the cycle of the next event's weight token, whose first seeds the
set takes at the end of that cycle (``cover_tau_read``). The harness parameter
``TauGoal`` picks the goal, and 0 keeps all three. One search for all three
goals took several times as long as the longest of the three alone, because
after each goal it searched the deeper steps again for the others. The
photon request of tau 0 reaches its mask stage 66 cycles after the first
weight token, so the tau tasks run to depth 68 and check their goals only from
step 63 (``skip``). To shorten their search, the cover tasks keep the clear low
and set to 0 every candidate field that the seeds, the tau kinds and the pT
sums do not read.

Each proved property also runs in simulation as a concurrent assertion:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Assertions
   * - Seed set, kind and slot of each entry
     - ``a_iso_seed`` of the checker ``iso_seed_check`` in the
       ``ym_jet_cluster`` unit test
   * - Request cycles
     - ``a_iso_request_on_time``, ``a_iso_request_only_on_time``,
       ``a_tau_request_on_time``, ``a_tau_photon_request_on_time`` and
       ``a_tau_request_only_on_time`` of ``ym_jet_cluster``
   * - Seed set held to the last tau read
     - ``a_set_held`` and ``a_tau_requests_done`` of ``ym_jet_iso``
   * - One request per stage
     - ``a_insert_without_seed`` of ``ym_jet_seed``, ``a_one_insert`` of
       ``ym_jet_iso``, ``a_one_request_per_stage``,
       ``a_one_mask_into_pt_tree`` and ``a_one_load_per_tree_stage`` of
       ``ym_jet_cone``
   * - No isolation or tau mask in the jets
     - ``a_iso_not_member`` and ``a_tau_not_member`` of ``ym_jet_cone`` and
       ``a_claims_by_jets_only`` of ``ym_jet_cluster``
   * - Tau masks
     - ``a_tau_members`` of ``ym_jet_cone``
   * - Tau settings held for the loop
     - ``a_tau_settings_held`` of ``ym_jet_cluster``
   * - Missing tau and tau seed at the jets
     - ``a_missing_tau_zero`` and ``a_tau_seed`` of ``ym_jet_cluster``
   * - Seed choice and cone test
     - ``a_highest`` and ``a_seed_unclaimed`` of ``ym_jet_seed``,
       ``a_cone_members`` of ``ym_jet_cone``

The seed eta, phi and bounds that a request carries and the prong and photon
flags of the entries have no assertion of their own in simulation. The unit
test checks them through the isolation sums and the taus, which it compares
with the model.

Top-N unit
==========

The harness runs ``ym_topn`` with a slot timer of its own, which starts,
stops and starts again as in the record packer's ``open`` task, and in which
each slot may be active or not. Slot s starts at phase 0 of slot count s, and
R is placed 100 cycles later, as at the default ``LATENCY``, so an active
slot's event may arrive at R + 160 and its record is released at R + 210. The
slot waits in the control unit, and keeps the timer running, until its
record's release at slot start + 384. The ``prove`` task counts slots in 16
bits and ``prove_narrow`` in 2 bits. The proof shows that:

* every release leaves as exactly one top-N record or one pulse of ``drop_o``,
  and at most two records wait, with a third loaded behind an accepted
  trailer;
* ``topn_tvalid_o`` is high whenever a record is owed, and stays high while a
  beat waits for ``topn_tready_i``;
* a header is offered only in a release cycle or in the cycle after a trailer
  is accepted, and ``release_token_o`` comes only at a release;
* a trailer follows at least one beat, and no record sends more than 17 beats
  before its trailer.

Helper assertions tie the packer's age counters, due records, open counts,
waiting records and beat index to the harness. They show that two records are
never due in one cycle, so a due record never holds back the next one, and
that each open count equals the number of active slots of its parity in the
harness history that are not yet released. They also show that the timer
does not stop while a slot waits and that the packer is idle while the timer
is stopped. Neither the packer nor the helpers compare slot counts, so the
proof also covers a record that waits while the count wraps, and a count that
restarts at 0.

Both tasks run on abc pdr and are complete. The unit tests of both packers
check the stream accounting of the two lists above in simulation with a
shared checker, ``dv/units/ym_stream_check.sv``.

``pipe_clear_i``, ``topn_tready_i``, ``slot_sync_i``, the activity of each
slot, the arrival of an active slot's event, and the candidate and token data
are free. The proof runs at one latency. A start falls on a multiple of 64
cycles after reset, as in the record packer's harness, and waits until no
active slot is left in the harness history, 448 cycles after the last one
started. By then the age counter of each buffer has reached its deadline. A
shorter wait changes only the age counters early in the new run, and they
reach the deadline before its first release in any case. The proof does not
check the record contents, the CRC, or which record is cut or dropped, which
the unit testbench checks.

Four cover tasks reach a whole record, a cut and a drop under consumer
stall, a wrap of the slot count under stall, and a start of the timer after a
stop. They run on btormc, because their goals lie 300 to 520 steps from reset
and smtbmc with yices already took 2 s a step at step 30.

.. list-table::
   :header-rows: 1
   :widths: 20 64 16

   * - Task
     - Goal
     - Step
   * - ``cover_record``
     - The trailer of a whole record with entries is accepted
     - 328
   * - ``cover_stall``
     - The trailer of a cut record is accepted
     - 438
   * - ``cover_stall``
     - A waiting record is dropped
     - 501
   * - ``cover_wrap``
     - At a 3-bit slot count, a slot starts with the count of the record held
       on the bus, and that slot cuts it
     - 513, 514
   * - ``cover_restart``
     - With the consumer ready, the timer starts again after it has stopped
     - 513

The first release comes at step 311, and no record can be cut or dropped
before its deadline 126 cycles later, so each task starts its checks a few
steps before its first goal (``skip``). Every task keeps the clear low and
starts the timer at the first step. The record task gives candidates a pT
only on the token's beat, so the sorter inserts two of them at most. The
other tasks leave every event out, so that all their records are empty,
because the cut and drop rules do not read the list.

Mutant proofs
=============

A planted fault that survives its unit test is either proved equivalent to
the design or waived (see the verification plan, section Mutants). The
proofs made with SymbiYosys are kept in ``formal/mutants``, one folder for
each, named after the row of the mutant table. ``make mutant-proofs`` runs
them and ends with a count. It is not part of ``make formal`` or CI, because
the RTL of a proof changes only with the mutated file. The target writes the
mutated file with ``scripts/mutants/run.py plant``, which applies the row of
``dv/mutants.tsv`` to a copy of the file and renames its module, so the
harness can instantiate the original and the mutated module side by side.

.. list-table::
   :header-rows: 1
   :widths: 10 20 50 20

   * - Mutant
     - Unit
     - Proof
     - Time
   * - M74
     - ``ym_jet_cone``, full configuration
     - Every output equal in every cycle, with every input free, by
       k-induction at depth 3 with yices, and a cover of a tau sum with
       members after the fault has set the flag
     - 128 s, cover 303 s

The times are from one run on an 8-core machine that other jobs loaded. The
M74 harness, ``m74_fv.sv``, feeds both cones the same inputs, holds
reset in the first cycle and assumes that both start from the same register
state. It asserts that every output agrees, and helper assertions tie the
registers that the fault reaches: the request's photon flag and the tau kind
registers agree whenever a tau request holds them, and the tau masks and the
pT and member-count trees always agree. The script merges the registers of the
two copies that the fault cannot reach, after it has split the shift
registers and stage arrays into single flip-flops. The merge assumes nothing
beyond the common start state, and it leaves the solver only the part of the
cone that differs. A copy in which the fault was moved to the tau request's own
flag fails the output check at step 8, so the miter does see a fault in this
path.

What is not proven
==================

* The units are proven alone. The control unit around the slot timer, the
  register interface and the pipeline between the aligner and the sum tree
  are not part of any proof.
* Reset is applied only at the start. A reset in mid-run is not covered.
* With a stalling consumer, the record packer proof does not check which
  record is cut or dropped, the record contents or the CRC, which are left to
  simulation.
* Both packer harnesses start their timer only on a multiple of 64 cycles
  after reset, and hold one latency for the whole run, across stops. The
  top-N harness also starts it only 448 cycles or more after the last active
  slot started.
* The aligner's choice of the winning number, the frame outcomes, the drop
  accounting and the bank switch are not checked.
* The sum tree's merged sums, cascade forwarding, saturation and discards are
  not proven here. The unit's own assertions check them in simulation.
* The jet proof takes the squares of the distance terms from the unit, and
  does not check the sums, the calibration, the sort, the HT sums or the
  timing of the jets. It is proven at four capture entries, not at 96. The
  squaring, the sums, the calibration and the sort are checked in simulation
  by the units' own assertions and by the unit test against the model.
* The isolation proof does not check the isolation sums: the ring test (INNER
  <= dR2 < CONE with the seed left out), the pT tree and the saturation. The
  cone unit's ``a_iso_ring`` and ``a_iso_sum`` check them in simulation, and
  the unit test and the record check compare the sums with the model. The
  proof runs at eight capture entries, not at 96, so a kind cannot have more
  than four candidates and the electrons cannot fill their quota together
  with the taus.
* For the taus, the isolation proof checks the masks but not what is made of
  them: the tau pT, prong count, photon pT and sat from the trees, the decay
  mode, the product ``TAU_ISO_REL`` x pT, the isolation compare, the
  saturations and the ``iso`` field. The cone unit's ``a_tau_sum`` checks the
  tree sums in simulation, and the unit test and the record check compare
  the taus with the model.
