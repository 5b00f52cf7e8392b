# yurt-met

Version 1.4. The `ID` register reads 0x594D0104 and every record carries
version 0x14.

yurt-met is one phi-sector instance of a Level-1 trigger correlator for a
hadron-collider experiment. It takes six 64-bit AXI4-Stream links (tracks,
calorimeter clusters, muons and the primary vertex), accepts one event every
64-cycle slot at 384 MHz, links tracks to clusters, weights every candidate
against pile-up, and sends one 56-beat record per slot at a fixed latency with
up to 96 weighted candidates, the chained transverse-momentum sums, the
missing transverse energy (MET), up to eight seeded-cone jets, the chained
jet HT and missing HT (MHT), the chained track-only MET, and the isolation
sums of up to eight electron, photon and tau seeds. Instances of one
chip chain their partial sums through a cascade port.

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
                                                                                rec_* <── ym_out_pack <─┴────────┘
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
targets on all cores:

```
make lint elab test formal coverage mutants
```

`make formal` and `make mutants` run at low priority beside `make test`, so
they take only the cores that the tests leave idle. `make coverage` runs once
`make test` has finished, because it merges the coverage data of the tests.
`.ci/run` prints the result of each target and fails if any of them fails.

`make test` alone runs every unit and top-level test and ends with a line
`N passed, N failed`. Under `make -jN` every Verilator build takes its compile
jobs from the same N job slots, so `make -j8 test` keeps eight cores busy and
no more. A build outside `make -j`, such as that of a mutant, uses
`BUILD_JOBS` compile jobs (one per core by default). Each testbench is built
once, and a second build of the same testbench waits for the first.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the reduced layout build, and the Verible format check of every SystemVerilog file |
| `make elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every unit test in Verilator and in the four-state simulator, then every top-level test |
| `make coverage` | Line, branch and cover point coverage of the RTL, merged from the Verilator runs of `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Planted one-line faults, each run against its test |
| `make throughput` | 10,000 consecutive full-occupancy events |
| `make synth` | Synthesis of the full design at the slow corner |
| `make pnr` | Synthesis, placement and routing of the reduced build |
| `make eq` | Equivalence of the routed reduced netlist and its RTL |
| `make gls` | A top-level test on the synthesized reduced netlist from unknown values |

The site tools and how they are called are described in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below names the make target that measured it. The checks of
`.ci/run` come from one run on a clean clone of commit a5c289b on an 8-core
machine that other jobs loaded heavily (`make lint elab test formal coverage
mutants` with an empty home folder, 27 minutes 12 seconds from start to end).
Every check passed except `make coverage`, which stopped on one exclusion
whose line had moved and on a table row of the test plan that it read as a
cover point. Both were fixed in the next commit, which changes no RTL or
test, and the same run's coverage data merged again gives the coverage
figures below. `make synth`, `make pnr`, `make eq` and `make gls` ran in a
second clean clone of commit 65bf250, whose RTL is the same.

| Target | Requirement | Result |
|---|---|---|
| `.ci/run` | CI near half an hour | 27 minutes 12 seconds on 8 cores, under other load |
| `make test` | Unit, top-level, reduced-configuration and chain tests, each in Verilator and in the four-state simulator (156 runs) | 156 passed, 0 failed |
| `make test` and `make throughput` (`throughput`) | 10,000 consecutive full-occupancy events with no slot lost | no slot lost, every record bit-identical to the model, jet, event-sums and isolation beats included, 5% random stalls |
| `make test` (every top-level and chain test) | Every record at exactly the programmed latency, under every fault | first beat of every record with the bus idle at exactly slot start + L, for L = 352, 384, 474 and 508, in every fault, watchdog, jet, HT and track MET test, and at each member's own L (352 to 508) in `chain_mixed_latency` |
| `make test` (`throughput`, four-state run, record check) | Candidate px, py within 2 LSB of floating point | worst 0.556 LSB |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET angle within 2 LSB of atan2 | worst 0.520 LSB (MET), 0.519 LSB (MHT), 0.520 LSB (track MET) |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET magnitude within the bound 1.27% of hypot + 1 LSB | worst 0.990 of the bound (MET), 0.990 (MHT), 0.986 (track MET) |
| `make test` (record check of every top-level and chain test) | Jets, HT sums, vertex bits, track sums and isolation sums equal to an independent NumPy computation from each record's own candidates | all equal in every locked record, with 64,500 jets, 53,750 HT jets, 463,750 vertex candidates and 71,500 isolation entries (25,250 electron, 27,000 photon, 19,250 tau) in `throughput` |
| `make test` (`backpressure_budget`) | No record cut within the stall budget of 68 cycles in a burst and 8 per slot | no cut at 68 and 69 stall cycles in a burst nor at 8 per slot after it, a cut at 70 |
| `make gls` (record check) | The same bounds on the reduced netlist | worst px, py 0.524 LSB; MET 0.517 LSB and 0.961 of the bound, MHT 0.476 LSB and 0.972, track MET 0.502 LSB and 0.899; 42 isolation entries equal to the NumPy computation |
| `make test` (`chain_saturated`) | No overflow along eight instances | largest merged sum and merged HT 12,582,144 (8 x 96 x 16383) and largest merged track sum 6,291,072, all in 24 bits, with no saturation flag; 5,081 isolation entries, 4,475 of them saturated with `ovf` set |
| `make test` (`chain_vtx_missing`) | A default vertex up the chain is flagged below it | every member below a member with a missing vertex shows `chain_vtx_missing`, and a member whose upstream partial was left out shows only its own flag |
| `make formal` | Proofs of the slot timer, record packer (at 56 beats), aligner, sum tree (with the HT and track sums and the chain vertex flag) and jet unit, with the watchdog clear left free | 5 of 5 proved by induction (unbounded), each with its cover task |
| `make coverage` | 90% of lines and branches, every cover point of the plan | 99.7% of lines, 99.1% of branches after exclusions, every RTL file at 90% or more on its own (`ym_jet_cluster` 95.3% of branches is the lowest); 97 of 97 cover points of the test plan found and hit |
| `make mutants` | 30 planted one-line faults, each killed or proved equivalent | 47 faults: 42 killed, 4 survivors (M10, M33, M38, M45) that `dv/mutants_survivors.tsv` records as proved equivalent and 1 waived with its reason (M51), 0 unexplained. The equivalence proofs were run when each first survived and are not repeated by `make mutants` |
| `make synth` | Full design at 2604 ps, slow corner, no negative setup slack | 696,612 cells, 134,073 registers, 106,081 um2; worst setup slack +10.9 ps before buffering (pile-up reciprocal product, `u_recip_rom.data_q` to `product_d_q`) and +6.5 ps by the layout estimate, 0 failing endpoints |
| `make pnr` | Reduced build (`ym_top_pnr`) with the jet, HT, track and isolation units, both corners, every net routed, no DRC, no negative slack | 244,703 cells; 388,286 of 388,286 nets routed, 0 DRC; setup +146.0 ps WC, +828.1 ps BC; hold +48.2 ps WC, +8.8 ps BC |
| `make eq` | Routed reduced netlist equal to its RTL | equivalent |
| `make gls` | Synthesized reduced netlist from X, one top-level test | `reduced_clean_random`: 80 records bit-identical to the model, 0 of 7,354 cycles with an unknown control output |

The five largest units of the full design, from `make synth` (`units.txt`;
each combinational cell counts for the unit of the first register it feeds):

| Unit | Cells | Registers |
|---|---|---|
| `u_obj_store` | 237,690 | 40,649 |
| `u_jet_cluster` | 144,988 | 26,504 |
| `u_pu_weight` | 131,994 | 22,522 |
| `u_pf_link` | 56,813 | 15,666 |
| `u_ctrl` | 29,891 | 5,795 |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event, 18 jet capture entries) through
`rtl/ym_top_pnr.sv`.

## Known issues

| Item | Reason |
|---|---|
| Top-N output | Later feature, not built yet. |
| Reduced layout build is above 40,000 cells | 244,703 cells (`make pnr`). The counters, the rotation lanes, the link buffers and the CRCs do not shrink with the collection sizes. It lays out whole in about 8 minutes on 8 cores. The full design is synthesized and timed (`make synth`) but not laid out. |
| Reduced build is negative before buffering | In the synthesis step of `make pnr` the reduced build misses 2604 ps by 119.0 ps before buffering at 19 endpoints of the pile-up reciprocal product (`pt2_mant_c_q` to `product_d_q`), and meets by 14.3 ps by the layout estimate. The worst path starts in the copy of pT^2 of one cluster lane and ends in the product of another, so synthesis merges the per-lane copies that are there to split the fan-out. The full design has no negative path before buffering, but its margin is only 10.9 ps before buffering and 6.5 ps by the layout estimate (`make synth`). The aligner's token paths, which this release restructured after they went 93 ps negative in a first synthesis, and the watchdog's carry sum stay within a few tens of picoseconds of the clock, so a change elsewhere can move them negative again. |
| Unit assertions off after an upset | The watchdog tests turn the units' own assertions off for two pipeline depths after each forced token, because a lost token breaks what the units assume of their inputs. Verilator turns the bench's own cover properties off with them, whatever scope is named, so the bench holds its jet cover hits until the assertions are back on. |
| Jet proof is partial | `formal/jet_cluster` proves at four capture entries that no slot joins two jets and that every jet holds its own seed. The choice of the seed, the cone test, the sums and the sort are checked in simulation only. |
| The `ym_ctrl` unit test's carry check depends on its stimulus | The check of the carry across two clears also requires that the cleared events lost objects on some link, so that a zero carry cannot pass unnoticed. With another random stream it can stop on a zero count without a design fault. |
| Sum tree assertions off in the jet upset phases | The `ym_sum_tree` unit test turns off the two jets-timing assertions for its phases that drop or move jets. Verilator turns every assertion off with them, so in those phases the unit's other assertions run only in the four-state simulator. |
| Coverage leaves out the chain and reduced tests | `make coverage` measures the unit tests and the full-configuration top-level tests only. |
| Isolation has no proof | `formal/jet_cluster` keeps its jet properties, which still hold with the isolation requests beside the loop, but no property covers the isolation seeds, requests or sums. They are checked in simulation (the `ym_jet_cluster` unit test, the `iso_*` tests and the record check). |
| The watchdog's carry sum relies on an invariant | The carry of lost objects is now formed as one sum selected at the end. It equals the old sum while the running count of objects in flight holds, which the `a_flight_sum` assertion checks in every test, but not from an arbitrary register state. |
| A dropped switching record is not tested | The bank switch completes at the release time of the switching event's record, whether that record is sent, cut or dropped (design review case R6-1). No test drops the switching event's record. |
| Record storage tied to wrapping slot counts | The record packer decides that a record's storage is needed again by comparing the 16-bit slot count of the storage's owner with the record's own. A record that waits behind a stalled consumer while no slot of its storage is active for 65,536 slots would see the same count again and be overwritten without a cut or a drop. This was found by reasoning during the proof of a later unit and has not been reproduced in simulation. |
| One mutant waived | M51 lies in `ym_clear_track`, which only times assertions and is not synthesized. It survives and is waived in `dv/mutants_survivors.tsv` with its reason. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
