# yurt-met

Version 1.3. The `ID` register reads 0x594D0103 and every record carries
version 0x13.

yurt-met is one phi-sector instance of a Level-1 trigger correlator for a
hadron-collider experiment. It takes six 64-bit AXI4-Stream links (tracks,
calorimeter clusters, muons and the primary vertex), accepts one event every
64-cycle slot at 384 MHz, links tracks to clusters, weights every candidate
against pile-up, and sends one 55-beat record per slot at a fixed latency with
up to 96 weighted candidates, the chained transverse-momentum sums, the
missing transverse energy (MET), up to eight seeded-cone jets, the chained
jet HT and missing HT (MHT), and the chained track-only MET. Instances of one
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
`.ci/run` come from one run on a clean clone of commit 2badffb on an 8-core
machine (`make lint elab test formal coverage mutants` with an empty home
folder, 17 minutes 59 seconds from start to end, every check passed). The
commit after it changes only this paragraph. `make pnr`, `make eq`, `make gls`
and `make synth` ran in a second clean clone of commit 08c149e, whose RTL is
the same.

| Target | Requirement | Result |
|---|---|---|
| `.ci/run` | CI near half an hour | 17 minutes 59 seconds on 8 cores |
| `make test` | Unit, top-level, reduced-configuration and chain tests, each in Verilator and in the four-state simulator (144 runs) | 144 passed, 0 failed |
| `make test` and `make throughput` (`throughput`) | 10,000 consecutive full-occupancy events with no slot lost | no slot lost, every record bit-identical to the model, jet and event-sums beats included, 5% random stalls |
| `make test` (every top-level and chain test) | Every record at exactly the programmed latency, under every fault | first beat of every record with the bus idle at exactly slot start + L, for L = 352, 384, 474 and 508, in every fault, watchdog, jet, HT and track MET test, and at each member's own L (352 to 508) in `chain_mixed_latency` |
| `make test` (`throughput`, four-state run, record check) | Candidate px, py within 2 LSB of floating point | worst 0.556 LSB |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET angle within 2 LSB of atan2 | worst 0.520 LSB (MET), 0.516 LSB (MHT), 0.519 LSB (track MET) |
| `make test` (`throughput`, four-state run, record check) | MET, MHT and track MET magnitude within the bound 1.27% of hypot + 1 LSB | worst 0.990 of the bound (MET), 0.989 (MHT), 0.987 (track MET) |
| `make test` (record check of every top-level and chain test) | Jets, HT sums, vertex bits and track sums equal to an independent NumPy computation from each record's own candidates | all equal in every locked record, with 64,500 jets, 53,750 HT jets and 463,750 vertex candidates in `throughput` |
| `make test` (`backpressure_budget`) | No record cut within the stall budget of 69 cycles in a burst and 9 per slot | no cut at 69 and 70 stall cycles in a burst nor at 9 per slot after it, a cut at 71 |
| `make gls` (record check) | The same bounds on the reduced netlist | worst px, py 0.524 LSB; MET 0.503 LSB and 0.968 of the bound, MHT 0.490 LSB and 0.950, track MET 0.475 LSB and 0.978 |
| `make test` (`chain_saturated`) | No overflow along eight instances | largest merged sum and merged HT 12,582,144 (8 x 96 x 16383) and largest merged track sum 6,291,072, all in 24 bits, with no saturation flag |
| `make formal` | Proofs of the slot timer, record packer, aligner, sum tree (with the HT and track sums) and jet unit, with the watchdog clear left free | 5 of 5 proved by induction (unbounded), each with its cover task |
| `make coverage` | 90% of lines and branches, every cover point of the plan | 99.7% of lines, 99.3% of branches after exclusions, every RTL file at 90% or more on its own (`ym_jet_cluster` 95.3% of branches is the lowest); 83 of 83 cover points of the test plan found and hit |
| `make mutants` | 30 planted one-line faults, each killed or proved equivalent | 42 faults: 37 killed, 5 survivors (M10, M31, M33, M38, M45) that `dv/mutants_survivors.tsv` records as proved equivalent, 0 unexplained. The equivalence proofs were run when each first survived and are not repeated by `make mutants` |
| `make synth` | Full design at 2604 ps, slow corner, no negative setup slack | 684,861 cells, 132,124 registers, 104,718 um2; worst setup slack +6.1 ps before buffering (aligner, `cut_region_q` to `token_q`) and +14.9 ps by the layout estimate, 0 failing endpoints |
| `make pnr` | Reduced build (`ym_top_pnr`) with the jet, HT and track units, both corners, every net routed, no DRC, no negative slack | 237,965 cells; 381,542 of 381,542 nets routed, 0 DRC; setup +73.5 ps WC, +733.5 ps BC; hold +28.7 ps WC, +5.7 ps BC, on the second layout (see Known issues) |
| `make eq` | Routed reduced netlist equal to its RTL | equivalent |
| `make gls` | Synthesized reduced netlist from X, one top-level test | `reduced_clean_random`: 80 records bit-identical to the model, 0 of 7,353 cycles with an unknown control output |

The five largest units of the full design, from `make synth` (`units.txt`;
each combinational cell counts for the unit of the first register it feeds):

| Unit | Cells | Registers |
|---|---|---|
| `u_obj_store` | 236,735 | 40,591 |
| `u_jet_cluster` | 137,880 | 25,437 |
| `u_pu_weight` | 131,697 | 22,336 |
| `u_pf_link` | 56,287 | 15,545 |
| `u_ctrl` | 28,535 | 5,562 |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event, 18 jet capture entries) through
`rtl/ym_top_pnr.sv`.

## Known issues

| Item | Reason |
|---|---|
| Isolation sums, top-N output | Later features, not built yet. |
| Reduced layout build is above 40,000 cells | 237,965 cells (`make pnr`). The counters, the rotation lanes, the link buffers and the CRCs do not shrink with the collection sizes. It lays out whole in about 8 minutes on 8 cores. The full design is synthesized and timed (`make synth`) but not laid out. |
| Reduced build is negative before buffering | In the synthesis step of `make pnr` the reduced build misses 2604 ps by 68.9 ps before buffering at 18 endpoints of the pile-up reciprocal product (`pt2_mant_c_q` to `product_d_q`), and meets by 22.7 ps by the layout estimate and after routing (see `make pnr` above). The worst path starts in the copy of pT^2 of one cluster lane and ends in the product of another, so synthesis merges the per-lane copies that are there to split the fan-out. The full design has no negative path before buffering, but its margin is only 6.1 ps before buffering, in the aligner. |
| The first layout missed hold | The first `make pnr` of this release, with the layout's hold margin at 15 ps, left one path 2.2 ps short of hold at the fast corner (`u_unpack.token_q` to `u_obj_store.token_q`), because routing took 17 ps off the slack that hold repair had left. The margin is now 25 ps (`syn/config.mk`), and the second layout met every goal. |
| An upstream default vertex is not flagged down the chain | An instance whose vertex link fails uses `DEFAULT_Z0` and flags `vtx_missing` in its own record, but its charged weights and track sums, and so the merged sums and track MET of every instance below it, carry no flag for it (design review case R5-1). The cascade transfer has no bit for it. |
| Unit assertions off after an upset | The watchdog tests turn the units' own assertions off for two pipeline depths after each forced token, because a lost token breaks what the units assume of their inputs. Verilator turns the bench's own cover properties off with them, whatever scope is named, so the bench holds its jet cover hits until the assertions are back on. |
| Jet proof is partial | `formal/jet_cluster` proves at four capture entries that no slot joins two jets and that every jet holds its own seed. The choice of the seed, the cone test, the sums and the sort are checked in simulation only. |
| The `ym_ctrl` unit test's carry check depends on its stimulus | The check of the carry across two clears also requires that the cleared events lost objects on some link, so that a zero carry cannot pass unnoticed. With another random stream it can stop on a zero count without a design fault. |
| Sum tree assertions off in the jet upset phases | The `ym_sum_tree` unit test turns off the two jets-timing assertions for its phases that drop or move jets. Verilator turns every assertion off with them, so in those phases the unit's other assertions run only in the four-state simulator. |
| Coverage leaves out the chain and reduced tests | `make coverage` measures the unit tests and the full-configuration top-level tests only. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
