# yurt-met

Version 1.5. The `ID` register reads 0x594D0105, and every record and top-N
record carries version 0x15.

yurt-met is one phi-sector instance of a Level-1 trigger correlator for a
hadron-collider experiment. It takes six 64-bit AXI4-Stream links (tracks,
calorimeter clusters, muons and the primary vertex), accepts one event every
64-cycle slot at 384 MHz, links tracks to clusters, weights every candidate
against pile-up, and sends one 56-beat record per slot at a fixed latency with
up to 96 weighted candidates, the chained transverse-momentum sums, the
missing transverse energy (MET), up to eight seeded-cone jets, the chained
jet HT and missing HT (MHT), the chained track-only MET, and the isolation
sums of up to eight electron, photon and tau seeds. A second stream sends,
for every slot, the 16 candidates with the highest weighted pT in descending
order, as an 18-beat top-N record on its own port. Instances of one chip chain
their partial sums through a cascade port.

```
 links 0-5 ─> ym_link_rx x6 ─> ym_event_align ─> ym_unpack ─> ym_obj_store ─> ym_pf_link ─> ym_pu_weight ─> ym_cordic_xy
                                                                                                 │               │ candidates
                                                                                                 v               │
                                                                                             ym_jet_cluster <────┤
                                                                                               │        │        │
                                                                                       HT sums │        │ jets   │
                                                                                               │        │        │
                                                                                               v        │        │
                                                                             cascade_i ─> ym_sum_tree <─┼────────┤
                                                                             cascade_o <─┘     │        │        │
                                                                                               v        │        │
                                                                                          ym_met_mag    │        │
                                                                                 MET, MHT, trk v        │        │
                                                                                rec_* <── ym_out_pack <─┴────────┤
                                                                                                                 │
                                                                                          topn_* <── ym_topn <───┘
 APB4, slot_sync_i ─> ym_ctrl (registers, setting banks, counters, slot timer, watchdog) ─> every unit, irq_o
```

## Features

- Six frame receivers with a one-word-per-cycle CRC-32, header, length and
  timeout checks, and resynchronization after garbage.
- Event alignment over a 32-cycle skew window with four events of buffering
  per link, lock by the majority of the links and relock.
- Field decode with programmable cuts, saturated-pT policy and a default
  vertex.
- Pipelined bitonic sorting of each collection, so truncation at the caps
  (48 tracks, 40 clusters, 8 muons) keeps the hardest objects.
- Track-to-cluster linking by 40 parallel distance units with phi
  wraparound, an energy test and muon claims.
- Charged weights from a vertex window and PUPPI-style neutral weights from 40
  accumulators, a reciprocal table, a log2 index and four zone tables.
- Two 16-stage rotation CORDIC lanes, an exact sum tree with a cascade merge
  window, an alpha-max-beta-min magnitude and a vectoring CORDIC angle.
- Records at exactly the programmed latency (352 to 508 cycles, default 384),
  four record slots against backpressure, a defined cut and drop beyond the
  stall budget, and an empty record for any slot whose event was lost.
- Seeded-cone jets on the weighted candidates: up to eight per event, seeded
  from the hardest unclaimed candidate by a pipelined max tree, with one
  distance unit per candidate slot, exact member sums and a sort by pT, in two
  record beats.
- HT and MHT over the jets that pass the programmable `HT_JET_PT` and
  `HT_JET_ETA`, exact, chained through the one cascade transfer of each event
  with the candidate sums, with the MHT magnitude and angle from the MET's
  pipeline, in an event-sums beat.
- A track-only MET from the candidates of vertex tracks: every candidate
  carries a `vertex` bit (charged with weight 1, or a claimed muon whose track
  passes the vertex window), and the exact track sums ride in the same
  cascade transfer, with their magnitude and angle from the same pipeline.
- Isolation sums for up to three electron, three photon and two tau seeds per
  event, picked in slot order from the candidates' `vertex` and `em` bits
  (the calorimeter clusters' electromagnetic flag, carried to every candidate)
  and programmable thresholds. Each sum takes the weighted pT between a
  programmable inner and outer dR2 bound, through the jet unit's own distance
  units and pT adder tree in the cycles its loop leaves free, in an isolation
  beat.
- A sorted top-N output: a two-wide streaming insertion sort keeps the 16
  hardest candidates of each event as the packer takes them, ties to the
  lower candidate slot, and a packer with two lists sends one 18-beat record
  per slot at slot start + L - 74, with its own stall budget, cut, drop,
  counters and interrupt bits.
- A chained vertex flag: the cascade transfer carries `vtx_missing`, so the
  sums beat of every instance shows whether it or any instance up the chain
  used the default vertex.
- APB4 registers with two setting banks switched at a named event number,
  per-link and per-reason drop counters, and an interrupt.
- A watchdog that checks every unit's event token against the schedule and,
  on a miss, clears the pipeline at the next slot boundary, keeps one record
  per slot at the programmed latency, and accounts for every object of the
  events it loses.

The interface, every format and every fault outcome are specified in
[doc/interface.rst](doc/interface.rst). The design is described in
[doc/design.rst](doc/design.rst) and its verification in
[doc/verification.rst](doc/verification.rst). The design review findings and
the tests that cover them are in
[doc/design_review.rst](doc/design_review.rst). Software sees the registers
through [sw/ym_regs.h](sw/ym_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, one module per file, and the file lists `ym_sim.f` (simulation), `ym_syn.f` (synthesis) and `ym_pnr.f` (reduced layout build) |
| `dv/` | Unit tests (`dv/units/`), the reference model (`dv/tlm/`), the top-level testbench (`dv/top/`, full and reduced configuration), the chain of eight instances (`dv/chain/`), event files (`dv/tests/cases/`) and the mutant table |
| `formal/` | Formal proofs |
| `syn/` | Timing constraints, the layout configuration and the per-unit size count |
| `sw/` | Register header |
| `tools/` | Everything that calls the site's synthesis, layout, simulation and equivalence tools, with their versions |
| `scripts/` | The reciprocal table generator and the mutation flow |

## Building and testing

CI runs `.ci/run`, which installs what the checks need and then runs these
targets with `-j` of all cores:

```
make lint elab
make checks
make coverage
```

`make checks` runs `make test`, `make formal` and `make mutants` in one make,
so every Verilator build, proof task, test run and mutant run takes its slots
from the one job server. The benches, the longest runs, the proofs and the
first mutants of the slowest unit tests start first, and the other runs wait
for the benches. A mutant is judged against the result of its unmutated unit
test from the same `make test` when the digest of that run's inputs matches,
so the unmutated tests are not run twice. `make coverage` then merges the
coverage data of the tests. `.ci/run` judges each target by its count line
and fails if any target fails or prints no count. Every test run has a
one-hour wall-clock guard (`TEST_TIME_LIMIT`), which only catches a hang; a
mutant stopped by it is not judged and fails `make mutants`.

`make test` alone runs every unit and top-level test and ends with a line
`N passed, N failed`. Under `make -jN` every Verilator build takes its compile
jobs from the same N job slots, so `make -j8 test` keeps eight cores busy and
no more. A build outside `make -j` uses `BUILD_JOBS` compile jobs (one per
core by default). Each testbench is built once, and a second build of the same
testbench waits for the first.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the reduced layout build, the Verible format check of every SystemVerilog file, and a check that every coverage exclusion still starts at its quoted line |
| `make elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every unit test in Verilator and in the four-state simulator, then every top-level test |
| `make coverage` | Line, branch and cover point coverage of the RTL, merged from the Verilator runs of the unit, top-level and chain tests of `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Planted one-line faults, each a make job run against its unit test (`make mutants MUTANT_IDS="M05 M30"` runs a few) |
| `make checks` | `make test`, `make formal` and `make mutants` under one job server |
| `make throughput` | 10,000 consecutive full-occupancy events |
| `make synth` | Synthesis of the full design at the slow corner |
| `make pnr` | Synthesis, placement and routing of the reduced build |
| `make eq` | Equivalence of the routed reduced netlist and its RTL |
| `make gls` | A top-level test on the synthesized reduced netlist from unknown values |

The site tools and how they are called are described in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below names the make target that measured it. The checks of
`.ci/run` come from one run on a clean clone of commit 907a174 on an 8-core
machine (`make lint elab test formal coverage mutants` with an empty home
folder, 34 minutes from start to end). Every check passed. `make synth`, `make pnr`,
`make eq` and `make gls` ran in a separate clone whose RTL is the same as that
of commit 907a174, with the layout settings of this commit.

| Target | Requirement | Result |
|---|---|---|
| `.ci/run` | CI near half an hour | 34 minutes on 8 cores |
| `make test` | Unit, top-level, reduced-configuration and chain tests, each in Verilator and in the four-state simulator, and every unit test again from a second seed in the four-state simulator (201 runs) | 201 passed, 0 failed |
| `make test` and `make throughput` (`throughput`) | 10,000 consecutive full-occupancy events with no slot lost | no slot lost, every record and every top-N record bit-identical to the model, jet, event-sums and isolation beats included, 5% random stalls on the record port and 10% on the top-N port |
| `make test` (every top-level and chain test) | Every record at exactly the programmed latency, under every fault | first beat of every record with the bus idle at exactly slot start + L, for L = 352, 384, 474 and 508, in every fault, watchdog, jet, HT, track MET, isolation and top-N test, and at each member's own L (352 to 508) in `chain_mixed_latency` |
| `make test` (every top-level and chain test) | Every top-N record at a fixed depth after read-out | first beat of every top-N record with the top-N bus idle at exactly slot start + L - 74: 278, 310 and 434 cycles at L = 352, 384 and 508 |
| `make test` (`throughput`, four-state run, record check) | Candidate px, py within 2 LSB of floating point | worst 0.556 LSB |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET angle within 2 LSB of atan2 | worst 0.518 LSB (MET), 0.518 LSB (MHT), 0.520 LSB (track MET) |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET magnitude within the bound 1.27% of hypot + 1 LSB | worst 0.991 of the bound (MET), 0.987 (MHT), 0.988 (track MET) |
| `make test` (record check of every top-level and chain test) | Jets, HT sums, vertex bits, track sums and isolation sums equal to an independent NumPy computation from each record's own candidates | all equal in every locked record, with 64,500 jets, 53,750 HT jets, 463,750 vertex candidates and 71,500 isolation entries (25,250 electron, 27,000 photon, 19,250 tau) in `throughput` |
| `make test` (record check of every top-level and chain test) | Each top-N record lists the 16 hardest candidates of its main record, ties to the lower slot, with a CRC equal to zlib's | all equal wherever the main record is whole and not empty, 10,000 top-N records and 160,000 entries in `throughput`, every CRC equal to zlib's `crc32` |
| `make test` (`backpressure_budget`) | No record cut within the stall budget of 68 cycles in a burst and 8 per slot | no cut at 68 and 69 stall cycles in a burst nor at 8 per slot after it, a cut at 70, and `record_cut` and `record_drop` read clear with the setup phase one cycle before each decision and set one cycle after it |
| `make test` (`topn_backpressure`) | No top-N record cut within its stall budget of 108 cycles in a burst and 46 per slot | no top-N cut at 108 in a burst nor at 46 per slot after it, none at 109 or at 47 in one slot (trailer on the bus at the check), a cut at 110 and at a second slot of 47, with the record port stalled on the same slots to its own budget |
| `make gls` (record check) | The same bounds on the reduced netlist | worst px, py 0.524 LSB; MET 0.505 LSB and 0.783 of the bound, MHT 0.507 LSB and 0.905, track MET 0.511 LSB and 0.888; 42 isolation entries and 80 top-N records with 557 entries equal to the NumPy computation |
| `make test` (`chain_saturated`) | No overflow along eight instances | largest merged sum and merged HT 12,582,144 (8 x 96 x 16383) and largest merged track sum 6,291,072, all in 24 bits, with no saturation flag; 5,081 isolation entries, 4,475 of them saturated with `ovf` set; full top-N lists at pT 16383 with `sat` set |
| `make test` (`chain_vtx_missing`) | A default vertex up the chain is flagged below it | every member below a member with a missing vertex shows `chain_vtx_missing`, and a member whose upstream partial was left out shows only its own flag |
| `make formal` | Proofs of the slot timer, record packer (at 56 beats, and its open count with a stalling consumer), aligner, sum tree (with the HT and track sums and the chain vertex flag), jet unit and top-N unit, with the watchdog clear left free | 6 of 6 proved, unbounded (by induction, and by PDR for the record packer's stream checks and the top-N unit), each with its cover task. The top-N covers reach a whole record with entries, a cut and a drop under stall at steps 328, 438 and 501, and the record packer's covers reach a cut 477 cycles and a drop 541 cycles after reset |
| `make coverage` | 90% of lines and branches, every cover point of the plan | 99.5% of lines, 99.0% of branches after exclusions, every RTL file at 90% or more on its own (`ym_out_egress` 93.1% of branches is the lowest); 115 of 115 cover points of the test plan found and hit |
| `make mutants` | 30 planted one-line faults, each killed or proved equivalent | 59 faults: 54 killed, 4 survivors (M10, M33, M38, M45) that `dv/mutants_survivors.tsv` records as proved equivalent and 1 waived with its reason (M51), 0 unexplained. The equivalence proofs were run when each first survived and are not repeated by `make mutants` |
| `make synth` | Full design at 2604 ps, slow corner, no negative setup slack | 710,229 cells, 137,425 registers, 108,273 um2; worst setup slack +16.0 ps before buffering (pile-up reciprocal product, `u_recip_rom.data_q` to `product_d_q`) and +6.8 ps by the layout estimate (jet unit, `read_half_q` to the py adder tree), 0 failing endpoints |
| `make pnr` | Reduced build (`ym_top_pnr`) with the jet, HT, track, isolation and top-N units, both corners, every net routed, no DRC, no negative slack | 261,194 cells; 423,531 of 423,531 nets routed, 0 DRC; setup +83.7 ps WC, +619.5 ps BC; hold +67.4 ps WC, +10.3 ps BC |
| `make eq` | Routed reduced netlist equal to its RTL | equivalent |
| `make gls` | Synthesized reduced netlist from X, one top-level test | `reduced_clean_random`: 80 records and 80 top-N records bit-identical to the model, 0 of 7,359 cycles with an unknown control output |

The five largest units of the full design, from `make synth` (`units.txt`;
each combinational cell counts for the unit of the first register it feeds):

| Unit | Cells | Registers |
|---|---|---|
| `u_obj_store` | 237,477 | 40,649 |
| `u_jet_cluster` | 144,966 | 26,504 |
| `u_pu_weight` | 131,857 | 22,522 |
| `u_pf_link` | 56,842 | 15,666 |
| `u_ctrl` | 30,622 | 5,848 |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event, 18 jet capture entries) through
`rtl/ym_top_pnr.sv`.

## Known issues

| Item | Reason |
|---|---|
| Reduced layout build is above 40,000 cells | 261,194 cells (`make pnr`). The counters, the rotation lanes, the link buffers and the CRCs do not shrink with the collection sizes. It lays out whole in about 8 minutes on 8 cores. The full design is synthesized and timed (`make synth`) but not laid out. |
| Reduced build is negative before buffering | In the synthesis step of `make pnr` the reduced build misses 2604 ps by 140.9 ps before buffering at 27 endpoints, most of them in the pile-up reciprocal product (`pt2_mant_c_q` to `product_d_q`) and four in the aligner (`port_slot_q` to `token_q` and `relock_count_q`, down to -25.6 ps), and meets by 6.4 ps by the layout estimate. The worst path starts in the copy of pT^2 of one cluster lane and ends in the product of another, so synthesis merges the per-lane copies that are there to split the fan-out. The full design has no negative path before buffering, but its margin is only 16.0 ps before buffering and 6.8 ps by the layout estimate (`make synth`). The aligner's token paths and the watchdog's carry sum stay within a few tens of picoseconds of the clock, so a change elsewhere can move them negative again. |
| Hold margin after layout depends on a repair after routing | The repairs of hold before routing stop at the flow's buffer allowance short of their 25 ps margin, and routing takes up to 21 ps more off the fast corner. A repair on the extracted wires after detailed routing (`syn/route_hold.tcl`) brings the best-corner hold slack of the reduced layout from +2.99 ps to +10.3 ps (`make pnr`). That hook reads the flow's own detailed-route arguments, so a new version of the flow can break it. |
| Unit assertions off after an upset | The watchdog tests turn the units' own assertions off for two pipeline depths after each forced token, because a lost token breaks what the units assume of their inputs. Verilator turns the bench's own cover properties off with them, whatever scope is named, so the bench holds its jet cover hits until the assertions are back on. |
| Jet proof is partial | `formal/jet_cluster` proves at four capture entries that no slot joins two jets and that every jet holds its own seed. The choice of the seed, the cone test, the sums and the sort are checked in simulation only. |
| The `ym_ctrl` unit test's carry check depends on its stimulus | The check of the carry across two clears also requires that the cleared events lost objects on some link, so that a zero carry cannot pass unnoticed. With another random stream it can stop on a zero count without a design fault. |
| Sum tree assertions off in the jet upset phases | The `ym_sum_tree` unit test turns off the two jets-timing assertions for its phases that drop or move jets. Verilator turns every assertion off with them, so in those phases the unit's other assertions run only in the four-state simulator. |
| Coverage leaves out the chain and reduced tests | `make coverage` measures the unit tests and the full-configuration top-level tests only. The ten reduced tests were run once with coverage on, merged with the unit tests' data, and hit no line or branch that the unit tests miss, so they stay out to keep their build smaller. The chain bench built with coverage crashes at the end of every run while it writes its data (Verilator's hierarchical build of the one member that the eight instances share), and a flat build would compile the design eight times. |
| Isolation has no proof | `formal/jet_cluster` keeps its jet properties, which still hold with the isolation requests beside the loop, but no property covers the isolation seeds, requests or sums. They are checked in simulation (the `ym_jet_cluster` unit test, the `iso_*` tests and the record check). |
| The watchdog's carry sum relies on an invariant | The carry of lost objects is now formed as one sum selected at the end. It equals the old sum while the running count of objects in flight holds, which the `a_flight_sum` assertion checks in every test, but not from an arbitrary register state. |
| The record packer's owner check fails after a 65,536-slot stall | `formal/out_pack` proves with a stalling consumer that the open count of a label agrees with the store's owner slot at every cut and drop decision, but only while no slot reuses the slot count of a record that still waits or is on the bus. A record held for 65,536 slots meets such a slot. The open count then cuts or drops it correctly, but the owner slot equals the record's slot, so the two egress assertions that compare them would fail. The proof's slot timer also never stops, so a slot count that restarts at 0 is not covered. With a stalling consumer the proof does not show that each release leaves as one record or one drop, which the unit test and the egress assertions check in simulation. |
| The top-N watchdog token is checked by its outcome | The watchdog's prediction of the top-N release token is exercised by the watchdog tests, which check the clears it causes and the records that follow, but the testbench does not watch the token itself. |
| No mutant on the control unit's top-N lines | The draw of M64 to M69 placed two faults in `ym_topn_pack` (M68, M69) and four in the control unit's counters and slot timer, and all six are killed. The four control unit rows fall on the drop counters and the read-out timing, so no planted fault lies on a line that only the top-N release or the `TOPN_CUTS` and `TOPN_DROPS` counters use. |
| A stall check made due by a slot after s + 2 is not tested | The stall check of a record or top-N record of slot s applies once a later active slot of the same parity has started. When slot s + 2 is not active but s + 4 or a later one is (the block disabled for a slot and enabled again while busy), that later slot makes the record due. The scoreboards of both streams follow this rule, but no test disables the block for so short a time while a port is stalled. |
| Included bench parts are formatted by hand | `make format-check` checks the `.sv` files. The formatter cannot parse the included `.svh` parts of the model and the top-level bench on their own, so their layout is kept by hand. |
| One mutant waived | M51 lies in `ym_clear_track`, which only times assertions and is not synthesized. It survives and is waived in `dv/mutants_survivors.tsv` with its reason. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
