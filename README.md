# yurt-met

Version 1.0. The `ID` register reads 0x594D0100 and every record carries
version 0x10.

yurt-met is one phi-sector instance of a Level-1 trigger correlator for a
hadron-collider experiment. It takes six 64-bit AXI4-Stream links (tracks,
calorimeter clusters, muons and the primary vertex), accepts one event every
64-cycle slot at 384 MHz, links tracks to clusters, weights every candidate
against pile-up, and sends one 52-beat record per slot at a fixed latency with
up to 96 weighted candidates, the chained transverse-momentum sums and the
missing transverse energy (MET). Instances of one chip chain their partial
sums through a cascade port.

```
 links 0-5 ─> ym_link_rx x6 ─> ym_event_align ─> ym_unpack ─> ym_obj_store ─> ym_pf_link ─> ym_pu_weight ─> ym_cordic_xy
                                                                                                                 │
                                                     candidates  ┌───────────────────────────────────────────────┤
                                                                 v                                               v
 rec_* <──────────────────────────────────────────────── ym_out_pack <── ym_met_mag <── ym_sum_tree <── cascade_i
                                                                                            └──> cascade_o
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
- Records at exactly the programmed latency (324 to 480 cycles, default 384),
  three record slots against backpressure, a defined cut and drop beyond the
  stall budget, and an empty record for any slot whose event was lost.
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

CI runs `.ci/run`, which installs what the checks need and then runs the test
command:

```
make lint elab test formal coverage mutants
```

`make test` alone runs every unit and top-level test and ends with a line
`N passed, N failed`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the reduced layout build, and the Verible format check of every SystemVerilog file |
| `make elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every unit test in Verilator and in the four-state simulator, then every top-level test |
| `make coverage` | Line and branch coverage of the RTL from all tests |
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

Every figure below names the make target that measured it. The figures come
from the RTL of this version: `make lint`, `make elab` and `make test` from one
run of `.ci/run` on a clean clone, the formal, coverage and mutation figures
from the working tree, and the layout, equivalence, netlist and synthesis
figures from a separate checkout of the same RTL.

| Target | Requirement | Result |
|---|---|---|
| `make test` | Unit, top-level, reduced-configuration and chain tests, each in Verilator and in the four-state simulator (110 runs) | 107 passed in the clean-clone run. `ym_ctrl` failed in both simulators on a fault of its own test model, which was corrected, and then passed in both. `throughput` in Verilator hit the 900 s wall-clock limit there while layout and mutation runs shared the machine; it passed in 322 s in an earlier run of the same RTL |
| `make test` (`throughput`) | 10,000 consecutive full-occupancy events with no slot lost | no slot lost, every record bit-identical to the model, 5% random stalls |
| `make test` (every top-level test) | Every record at exactly the programmed latency, under every fault | first beat of every record with the bus idle at exactly slot start + L, for L = 324, 384, 446 and 480, in every fault and watchdog test |
| `make test` (`throughput`, four-state run, record check) | Candidate px, py within 2 LSB of floating point | worst 0.556 LSB |
| `make test` (`throughput`, four-state run, record check) | MET angle within 2 LSB of atan2 | worst 0.517 LSB |
| `make test` (`throughput`, four-state run, record check) | MET magnitude within the bound 1.27% of hypot + 1 LSB | worst 0.990 of the bound |
| `make gls` (record check) | The same bounds on the reduced netlist | worst 0.524 LSB, 0.500 LSB and 0.887 of the bound |
| `make test` (`chain_saturated`) | No overflow along eight instances | largest merged sum 12,582,144 (8 x 96 x 16383) in 24 bits, no `saturated` flag |
| `make formal` | Proofs of the slot timer, record packer, aligner and sum tree, with the watchdog clear left free | 4 of 4 proved by induction (unbounded), each with its cover task |
| `make coverage` | 90% of lines and branches, every cover point of the plan | 97.3% of lines, 93.7% of branches after exclusions; 44 of 44 cover points hit |
| `make mutants` | 30 planted one-line faults, each killed or proved equivalent | 27 killed, 3 survivors proved equivalent (M10, M31, M33), 0 unexplained |
| `make synth` | Full design at 2604 ps, slow corner, no negative setup slack | 529,324 cells, 102,839 registers, 81,095 um2; worst setup slack +35.1 ps before buffering and +18.8 ps by the layout estimate, 0 failing endpoints |
| `make pnr` | Reduced build (`ym_top_pnr`), both corners, every net routed, no DRC, no negative slack | 186,481 cells; 269,285 of 269,285 nets routed, 0 DRC; setup +120.1 ps WC, +781.3 ps BC; hold +43.3 ps WC, +4.8 ps BC |
| `make eq` | Routed reduced netlist equal to its RTL | equivalent |
| `make gls` | Synthesized reduced netlist from X, one top-level test | `reduced_clean_random`: 80 records bit-identical to the model, 0 of 7,285 cycles with an unknown control output |

The five largest units of the full design, from `make synth` (`units.txt`;
each combinational cell counts for the unit of the first register it feeds):

| Unit | Cells | Registers |
|---|---|---|
| `u_obj_store` | 236,883 | 40,591 |
| `u_pu_weight` | 130,661 | 22,316 |
| `u_pf_link` | 55,309 | 15,545 |
| `u_ctrl` | 24,481 | 4,738 |
| `u_cordic_xy` | 24,447 | 7,091 |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event) through `rtl/ym_top_pnr.sv`.

## Known issues

| Item | Reason |
|---|---|
| Reduced layout build is above 40,000 cells | 186,481 cells (`make pnr`). The counters, the rotation lanes, the link buffers and the CRCs do not shrink with the collection sizes. It lays out whole in about 17 minutes on 8 busy cores. The full design is synthesized and timed (`make synth`) but not laid out. |
| Reduced build is negative before buffering | In the synthesis step of `make pnr` the reduced build misses 2604 ps by 124.2 ps before buffering at 18 endpoints (pile-up reciprocal product, `pt2_mant_c_q` to `product_d_q`), and meets by 8.7 ps by the layout estimate and by 120.1 ps after routing. The full design has no negative path before buffering. |
| Unit assertions off after an upset | The watchdog tests turn the units' own assertions off for two pipeline depths after each forced token, because a lost token breaks what the units assume of their inputs. |
| The `ym_ctrl` unit test's carry check depends on its stimulus | The check of the carry across two clears also requires that every link lost objects in the cleared events, so that a zero carry cannot pass unnoticed. With another random stream it can stop on a zero count without a design fault. |
| Coverage leaves out the chain and reduced tests | `make coverage` measures the unit tests and the full-configuration top-level tests only. |
| Two files below 90% on their own | In `make coverage` the total passes, but `rtl/ym_ctrl.sv` and `rtl/ym_ctrl_counters.sv` stay below 90% of lines and branches on their own (figures above). Every line and branch still missed there is a case item that returns from a function (the register decode, the read words, the range check, the counter port map). The coverage tool does not count such items although the tests run them: the `ID` read that returns 0x594D0100 shows 0 hits on its decode line. Rewriting those functions with one return would make them countable; it was not done. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
