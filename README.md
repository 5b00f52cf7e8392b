# yurt-met

Version 1.7. The `ID` register reads 0x594D0107, and every record and top-N
record carries version 0x17.

yurt-met is one phi-sector instance of a Level-1 trigger correlator for a
hadron-collider experiment. It takes six 64-bit AXI4-Stream links (tracks,
calorimeter clusters, muons and the primary vertex), accepts one event every
64-cycle slot at 384 MHz, links tracks to clusters, weights every candidate
against pile-up, and sends one 57-beat record per slot at a fixed latency with
up to 96 weighted candidates, the chained transverse-momentum sums, the
missing transverse energy (MET), up to eight seeded-cone jets, the chained
jet HT and missing HT (MHT), the chained track-only MET, the isolation
sums of up to eight electron, photon and tau seeds, and up to two hadronic
tau candidates. A second stream sends,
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
- Hadronic tau candidates from the two tau seeds: the prongs (vertex tracks)
  and photons (candidates with `em` set) inside a programmable signal cone,
  with the exact tau pT, prong count, photon pT, decay mode and a relative
  isolation against the seed's isolation sum. Four requests pass through the
  jet unit's one set of distance units, pT tree and member-count tree in the
  cycles that the jet loop and the isolation leave free, and the taus ride
  with the jets to a tau beat.
- Jet energy calibration: each jet's pT, px and py are scaled by a 12-bit
  factor (1024 = 1.0) looked up by eta bin and pT bin in a banked 256-word
  table (`JET_CAL[i]`, `JET_CAL_CTRL`) before the jets are sorted and HT and
  MHT are summed. The cascade carries HT at 26 bits and the MHT components at
  27 bits, and only the record's HT fields saturate, with `ht_saturated`.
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

`make formal` runs each task of each proof file as a job of its own, so the
tasks of one proof run side by side. The Verilator builds go through ccache
when it is installed (`.ci/run` installs it), with the cache in
`build/ccache`. `scripts/profile_checks.sh` runs any make target with every
recipe timed into `build/profile.tsv` and prints the ten longest, for example
`scripts/profile_checks.sh -j8 checks`.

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
| `make formal` | SymbiYosys proofs, one make job per task (`make formal PROOFS=jet_iso` runs one proof) |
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
`.ci/run` were run once on a clean clone of commit a21d197 on an 8-core
machine with nothing else running, and every check passed. `make synth`, `make
pnr`, `make eq` and `make gls` were run on commit 0e140eb, whose RTL,
constraints and layout scripts are those of a21d197. Rows of the table below
whose targets are not named here come from earlier runs and were not repeated.

| Target | Requirement | Result |
|---|---|---|
| `.ci/run` | CI near half an hour | 66 minutes on 8 cores (3924 s for `make checks`, 9 s for `make coverage`), see the known issues |
| `make test` | Unit, top-level, reduced-configuration and chain tests, each in Verilator and in the four-state simulator, and every unit test again from a second seed in the four-state simulator | 247 passed, 0 failed |
| `make test` and `make throughput` (`throughput`) | 10,000 consecutive full-occupancy events with no slot lost | no slot lost, every record and every top-N record bit-identical to the model, jet, event-sums, isolation and tau beats included (19,250 taus), 5% random stalls on the record port and 10% on the top-N port |
| `make test` (every top-level and chain test) | Every record at exactly the programmed latency, under every fault | first beat of every record with the bus idle at exactly slot start + L, for L = 352, 384, 474 and 508, in every fault, watchdog, jet, HT, track MET, isolation, tau and top-N test, and at each member's own L (352 to 508) in `chain_mixed_latency` |
| `make test` (every top-level and chain test) | Every top-N record at a fixed depth after read-out | first beat of every top-N record with the top-N bus idle at exactly slot start + L - 74: 278, 310 and 434 cycles at L = 352, 384 and 508 |
| `make test` (every top-level test) | The watchdog's top-N release token in its cycle | compared with the model in every cycle, none missing or extra (10,000 in `throughput`) |
| `make test` (`throughput`, Verilator run, record check) | Candidate px, py within 2 LSB of floating point | worst 0.556 LSB |
| `make test` (`throughput`, Verilator run, record check) | MET, MHT and track MET angle within 2 LSB of atan2 | worst 0.518 LSB (MET), 0.518 LSB (MHT), 0.520 LSB (track MET) |
| `make test` (`throughput`, Verilator run, record check) | MET, MHT and track MET magnitude within the bound 1.27% of hypot + 1 LSB | worst 0.991 of the bound (MET), 0.987 (MHT), 0.988 (track MET) |
| `make test` (record check of every top-level and chain test) | Jets, HT sums, vertex bits, track sums, isolation sums and hadronic taus equal to an independent NumPy computation from each record's own candidates | all equal in every locked record, with 64,500 jets, 53,750 HT jets, 463,750 vertex candidates, 71,500 isolation entries (25,250 electron, 27,000 photon, 19,250 tau) and 19,250 taus in `throughput`, and the tau beat zero in every empty record and every record whose jets were lost |
| `make test` (`tau_random`, `tau_edges`, `tau_seam`, `tau_switch`, `tau_watchdog`, `tau_pileup`) | Hadronic taus as specified, with each event's own settings, and a zero tau beat wherever the isolation beat is zero | every tau beat equal to the model and to the testbench's own taus from the record's candidates (679 taus in the first five tests and 126 in `tau_pileup`, which runs the reset settings with pile-up weights, claimed muons and off-vertex tracks beside the seeds): members at dR2 equal to the bound - 1 in and at the bound out, photon pT at `TAU_PI0_PT` and one below, isolation at equality (68 taus at the bound), `TAU_ISO_REL` 0, 128 and 255, signal bounds 1 and 261121, 2 to 9 prongs, pT and photon pT past 65535; a tau of pT 400 and isolation sum 100 isolated under its own `TAU_ISO_REL` of 128 while the next event's commit sets 0 (DR-26); a record kept through a clear in its release cycle after its jets were lost sends zero jet, isolation and tau beats (DR-25) |
| `make test` (`ym_jet_cluster`) | Both taus of every event equal to an independent model in the unit test | every tau field equal in the full and reduced unit, beside full jet loops and all eight isolation requests, with the tau settings driven only in the token cycle, from seeds 1 and 2 in Verilator and the four-state simulator |
| `make test` (record check of every top-level and chain test) | Each top-N record lists the 16 hardest candidates of its main record, ties to the lower slot, with a CRC equal to zlib's | all equal wherever the main record is whole and not empty, 10,000 top-N records and 160,000 entries in `throughput`, every CRC equal to zlib's `crc32` |
| `make test` (`backpressure_budget`) | No record cut within the stall budget of 67 cycles in a burst and 7 per slot | no cut at 67 and 68 stall cycles in a burst nor at 7 per slot after it, a cut at 69, and `record_cut` and `record_drop` read clear with the setup phase one cycle before each decision and set one cycle after it |
| `make test` (`stall_check_late`) | A stall check applies once a later active slot that shares the storage has started, also when the slot that normally shares it is not active | with slot s + 4 not active, a record is whole after a 73-cycle burst with its trailer on the bus at the check (the cycle after the phase 0 of slot s + 8), cut after 74, and dropped behind a cut record; top-N records cut after 110 cycles, dropped behind a cut one and whole after 109, with `RECORD_CUTS`, `RECORD_DROPS`, `TOPN_CUTS`, `TOPN_DROPS` and the interrupt bits checked at each decision |
| `make test` (`commit_timer_start`, `sync_before_start`, `counter_clear_edge`, `link_disable_owed`, `cascade_pos_write`, `reset_short_pulse`, and the `ym_ctrl`, `ym_out_pack`, `ym_event_align`, `ym_sum_tree` and `ym_pf_link` unit tests) | The rules of the registers, the record header, the accounting and the cascade where a request meets a timer start, a record start, a counter increment, a link disable, a `CHAIN_POS` write or a reset shorter than a clock cycle | a `COMMIT` at the timer's start pulse or before it is pending for one cycle and the new bank is active two cycles after it; an off-phase sync one cycle before a record starts sets `sync_error` in that record, on an idle bus and behind a stall; a `COUNTER_CLEAR` up to and in the cycle of an increment keeps it, for `GARBAGE`, `WINDOW`, `SILENT` and `INCOMPLETE`; objects that wait for a read-out reach it after their link is disabled, and the records add up to the counters; a partial in the access cycle of a `CHAIN_POS` write is judged by the new position, and a partial held when the instance becomes the head is discarded and counted; no assertion fires after eleven reset pulses shorter than a cycle under full-occupancy traffic. Each of these tests failed on the release before these mends |
| `make test` (`topn_backpressure`) | No top-N record cut within its stall budget of 108 cycles in a burst and 46 per slot | no top-N cut at 108 in a burst nor at 46 per slot after it, none at 109 or at 47 in one slot (trailer on the bus at the check), a cut at 110 and at a second slot of 47, with the record port stalled on the same slots to its own budget |
| `make gls` (record check) | The same bounds on the reduced netlist | worst px, py 0.524 LSB; MET 0.509 LSB and 0.794 of the bound, MHT 0.507 LSB and 0.898, track MET 0.496 LSB and 0.892; 42 isolation entries, 16 taus and 80 top-N records with 557 entries equal to the NumPy computation |
| `make test` (`chain_saturated`) | No overflow along eight instances | largest merged sum 12,582,144 (8 x 96 x 16383), largest merged HT 12,156,186 and largest merged track sum 6,291,072, all in 24 bits, with no sum saturation flag; 5,081 isolation entries, 4,475 of them saturated with `ovf` set; 1,597 taus at per-member tau settings, each equal to the taus formed again from its own record; full top-N lists at pT 16383 with `sat` set |
| `make test` (`chain_vtx_missing`) | A default vertex up the chain is flagged below it | every member below a member with a missing vertex shows `chain_vtx_missing`, and a member whose upstream partial was left out shows only its own flag |
| `make formal` | Proofs of the slot timer, record packer (at 57 beats, and with a stalling consumer and a slot timer that stops and starts again, one record or one drop per release), aligner, sum tree (with the HT and track sums and the chain vertex flag), jet unit (disjoint jets, seed choice, cone test terms), isolation and taus (seed set, request cycles of the isolation and tau requests, every seed read by R + 200, one request per stage, the tau masks against the harness's own kind filter and signal bound, no isolation or tau mask in the jets, the tau settings held for the loop, a zero tau without a seed) and top-N unit, with the watchdog clear left free | 7 of 7 proved (26 of 26 tasks), unbounded (by induction, and by PDR for the record packer's stream checks and the top-N unit), each with its cover tasks, 14 minutes for the longest task (`formal/jet_iso` `cover`, 843 s) in `.ci/run`. The packer proofs run at a 16-bit and a 2-bit slot count; their covers reach a cut, a drop, a wrap of a 3-bit slot count under stall (step 513) and a restart (steps 449 and 513) |
| `make coverage` | 90% of lines and branches, every cover point of the plan | 99.3% of lines, 98.6% of branches after exclusions, merged from the unit, full and reduced top-level and chain tests; `rtl/ym_jet_calib.sv` is below 90% on its own, because Verilator counts no hit on the case items and early returns of its factor select; 150 of 150 cover points of the test plan found |
| `make mutants` | 30 planted one-line faults, each killed or proved equivalent | 77 faults: 71 killed and 6 survivors (M10, M33, M38, M45, M74 proved equivalent, M51 waived), 0 failed. M74 is proved equivalent by its own miter (`make mutant-proofs`, 545 s in an earlier run); the other equivalence proofs were run when each first survived and are not repeated |
| `make synth` | Full design at 2604 ps, slow corner, no negative setup slack | 730,774 cells, 143,101 registers, 112,161 um2; worst setup slack +155.7 ps before buffering, 0 failing endpoints, and +11.2 ps by the layout estimate |
| `make pnr` | Reduced build (`ym_top_pnr`), both corners, every net routed, no DRC, no negative slack, with an output's minimum delay of -5% of the period against the inputs' +5% | 273,908 cells; +149.5 ps before buffering in its synthesis step, 0 failing endpoints, +23.8 ps by the layout estimate; 439,284 of 439,284 nets routed, 0 DRC; setup +114.7 ps WC, +642.7 ps BC; hold +58.4 ps WC, +19.6 ps BC; hold into the outputs +282.3 ps WC, +109.4 ps BC |
| `make eq` | Routed reduced netlist equal to its RTL | equivalent (185 s) |
| `make gls` | Synthesized reduced netlist from X, one top-level test | `reduced_clean_random`: 80 records and 80 top-N records bit-identical to the model, 0 of 7,427 cycles with an unknown control output |

The five largest units of the full design, from `make synth` (`units.txt`;
each combinational cell counts for the unit of the first register it feeds):

| Unit | Cells | Registers |
|---|---|---|
| `u_obj_store` | 237,553 | 40,649 |
| `u_jet_cluster` | 155,212 | 28,903 |
| `u_pu_weight` | 140,396 | 25,402 |
| `u_pf_link` | 56,856 | 15,666 |
| `u_ctrl` | 31,336 | 5,939 |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event, 18 jet capture entries) through
`rtl/ym_top_pnr.sv`.

## Known issues

| Item | Reason |
|---|---|
| CI takes longer than half an hour | The clean-clone `.ci/run` of a21d197 took 66 minutes on 8 cores, against 64 for the previous release. Its length is set by the two top-level bench builds (about 30 minutes each, side by side with the proofs), followed by `throughput` in Verilator (1710 s). The top-level bench now runs the slot loop of every test in one process, which took its generated C++ from 200 MB to 100 MB, and the new tests of this release fit in the time that saved. Two earlier attempts (proof tasks as jobs of their own, and ccache) did not bring it near half an hour either. |
| Reduced layout build is above 40,000 cells | 273,908 cells (`make pnr`). The counters, the rotation lanes, the link buffers and the CRCs do not shrink with the collection sizes. It lays out whole in about 7 minutes on 8 cores. The full design is synthesized and timed (`make synth`) but not laid out. |
| Thin layout margin | The full design meets by +155.7 ps before buffering but by only +11.2 ps by the layout estimate (`make synth`). |
| Hold margin after layout depends on a repair after routing | The repairs of hold before routing stop at the flow's buffer allowance short of their 25 ps margin, and routing takes more off the fast corner. A repair on the extracted wires after detailed routing (`syn/route_hold.tcl`) closes the gap, and the best-corner hold slack of the reduced layout is +19.6 ps after it (`make pnr`). That hook reads the flow's own detailed-route arguments, so a new version of the flow can break it. |
| Unit assertions off after an upset | The watchdog tests turn the units' own assertions off for two pipeline depths after each forced token, because a lost token breaks what the units assume of their inputs. Verilator turns the bench's own cover properties off with them, whatever scope is named, so the bench holds its jet cover hits until the assertions are back on. |
| Jet proof is partial | `formal/jet_cluster` proves at four capture entries the seed choice, the cone test's clamped distance terms and its member rule, that no slot joins two jets and that every jet holds its own seed. It takes the squares of the distance terms from the unit, because a harness that squared them itself did not close its induction within 10 minutes. The squaring, the member sums and the sort are checked in simulation only (`a_cone_members`, the unit test and the record check). |
| Sum tree assertions off in the jet upset phases | The `ym_sum_tree` unit test turns off the two jets-timing assertions for its phases that drop or move jets. Verilator turns every assertion off with them, so in those phases the unit's other assertions run only in the four-state simulator. |
| Isolation and tau sums have no proof | `formal/jet_iso` proves at eight capture entries the seed set, the request cycles of the isolation and tau requests, one request per stage, that no isolation or tau mask reaches the jets, the tau masks (kind filter and signal bound, with the squares taken from the unit), the held tau settings and the zero tau of a missing seed. The ring test, the pT sums, the tau pT, prong count, photon pT, decay mode, isolation product and compare, and their saturation are checked in simulation only (`a_iso_ring`, `a_iso_sum`, `a_tau_sum`, `a_tau_product`, the unit test and the record check). Its induction closes with bitwuzla and did not close within 10 minutes with yices, and the proof with its tau covers takes about 18 minutes on a loaded machine. At eight entries the electron and tau quotas cannot both be full. |
| The watchdog's carry sum relies on an invariant | The carry of lost objects is one sum of the carry, the running sum, the align, the release and the replaced entry. It equals the carry plus the next running sum while the running count of objects in flight holds, which `a_flight_sum` checks in every cycle and `a_carry_adds_lost` at every clear, but not from an arbitrary register state. A form that corrects the sum with the sign and top bit of the lost count removes the dependence, but it cost 386 ps in the reduced build. |
| Packer proofs restart the timer on a 64-cycle grid | `formal/out_pack` and `formal/topn` restart their slot timer only on a multiple of 64 cycles after reset, the top-N harness only 448 cycles or more after the last active slot started, and both hold one latency across stops. A shorter gap changes only age counters, which reach their deadline before the first release of the new run; that is reasoned, not proved. The harnesses' own concurrent assertions are linted but not simulated. |
| No mutant on the `TOPN_CUTS` and `TOPN_DROPS` counter lines | The draw of M70 to M73 (`--match topn`) placed faults on the top-N release offset, pulse and slot of the slot timer and on the line that adds the top-N packer's busy to the block's busy, and all four are killed. The lines that feed and read these two counters carry no operator of the fixed list, so no fault can be drawn on them. The `ym_ctrl` unit test checks both counters, their saturation and clear. |
| Included bench parts are formatted by hand | `make format-check` checks the `.sv` files. The formatter cannot parse the included `.svh` parts of the model and the top-level bench on their own, so their layout is kept by hand. |
| Tau edge cases come from directed tests | The isolation bound, the `TAU_PI0_PT` edge and the signal-cone edge are reached by `tau_edges`, `tau_switch` and the `ym_jet_cluster` unit test. No random top-level run reached the isolation bound or a one-prong tau with photons in `throughput`. `tau_edges`, `tau_seam` and `tau_switch` run with `LINK_DR2` and `CONE_DR2` at 0 so that every weighted pT is exact, so only `tau_random`, `tau_watchdog` and `tau_pileup` form taus under pile-up weighting and normal linking. |
| Chain tau runs are narrow | No chain test changes the tau isolation bounds or switches the tau settings between banks (DR-26 is tested at the top level and in the unit test), and the chain checks have no path for a cut or dropped record, which the chain tests do not produce. Photon members are rare in `chain_saturated`. |
| Chain runs without calibration | The chain of eight runs with calibration off and its check rebuilds HT from uncalibrated jets. The chain run of DR-29 with every factor at 4095 is not built, so the 26- and 27-bit HT partials along eight instances are tested only in the `ym_sum_tree` unit test and by one upstream partial in the top-level tests. |
| Calibration edges not reached at the top level | `jcal_edges` cannot place a jet at eta -2048, because such a seed fails the eta cut at decode, so that clamp is checked only in the unit test and the model. `jcal_apb` compares the reads across phase 63 of the settings and of `SLOT_COUNT`, `STATUS`, `SYNC_ERRORS`, `CASCADE_DISCARDS` and `WATCHDOG_COUNT`, but not of the drop counters, the other counters or `IRQ_STATUS`, which the model does not predict cycle by cycle. |
| Counter increment cycles come from the design | The specification gives no latency from a drop to its counter, so `counter_clear_edge` first finds the cycle of each increment by reading the counter in every cycle, and then places `COUNTER_CLEAR` around it. The expected counts follow from the clear rule, but the increment cycle itself is read from the design. |
| Reasoned, not tested | The window close of the cascade merge (`CASCADE_WINDOW` with `CHAIN_POS`) and the watchdog's close age take a static write a cycle after its access phase, which no test can see, because a static write is accepted only while no event is open. Of the design's assertions that look back across a reset, only the linker's argmin check needed a mend; the others were judged by reading them, and the top-level short-reset test runs the full configuration only. The model counts a cascade discard in a `CASCADE_DISCARDS` read whose setup phase falls in the cycle of the discard, one cycle earlier than the read rule gives. Every test passes with it, and whether any test reads the counter in that cycle was not examined. |
| Mutant draw fails on an empty pool | `scripts/mutants/draw.py` stops with a KeyError when a class it is asked for has no candidate line in the chosen units. |
| Mutant rows follow moved lines by text | When a file grows, `make mutants` moves a row to the nearest line with the same text, which can be another line where the text stands twice (M12, M46, M74, M79 and M83 have such twins). Each of these still lands on its own statement. |
| A claimed muon near a tau seed | A claimed muon carries its track's `vertex` bit but is never a member, because its `ctype` is 3. The model and both record checkers follow that rule, and `tau_pileup` places claimed and unclaimed muons beside seeds, but no check counts the claimed ones apart. |
| One mutant waived | M51 lies in `ym_clear_track`, which only times assertions and is not synthesized, and is waived in `dv/mutants_survivors.tsv`. M74 is proved equivalent by its own miter (`make mutant-proofs`), but `make mutants` takes the equivalent status from `dv/mutants_survivors.tsv` and does not check that the proof passed. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
