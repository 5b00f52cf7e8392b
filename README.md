# yurt-met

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
 APB4, slot_sync_i ─> ym_ctrl (registers, setting banks, counters, slot timer) ─> every unit, irq_o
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
| `dv/` | Unit tests (`dv/units/`), the reference model (`dv/tlm/`), the top-level testbench (`dv/top/`), event files (`dv/tests/cases/`) and the mutant table |
| `formal/` | Formal proofs |
| `syn/` | Timing constraints and the layout configuration |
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

Every figure below names the make target that measured it.

| Target | Figure | Result |
|---|---|---|
| `make test` | Unit and top-level tests, each in Verilator and in the four-state simulator | 76 passed, 0 failed |
| `make test` (`throughput`) | 10,000 consecutive full-occupancy events (48 tracks, 40 clusters, 8 muons) with up to 5% random stalls | no slot lost, every record bit-identical to the model |
| `make test` (every top-level test) | First beat of every record, bus idle, against slot start + L | exactly L for L = 324, 384 and 480, under every fault test |
| `make test` (`throughput`, record check) | Worst candidate px, py error against floating point | 0.556 LSB (target 2 LSB) |
| `make test` (`throughput`, record check) | Worst MET angle error against atan2 | 0.518 LSB (target 2 LSB) |
| `make test` (`throughput`, record check) | Worst MET magnitude error, as a share of the bound 1.27% of hypot + 1 LSB | 0.990 |
| `make formal` | Proofs: slot timer, record packer, aligner event numbers, sum tree exactness | 4 of 4 proved (unbounded) |
| `make coverage` | RTL lines and branches after exclusions; test plan cover points | 96.8% lines, 92.5% branches; 43 of 43 cover points hit |
| `make mutants` | 30 planted one-line faults | 27 killed, 3 proved equivalent |
| `make synth` | Full design, slow corner, 2604 ps | 472,707 cells, 91,708 registers, 73,716 um2; met by the layout estimate with 0.2 ps to spare, -449.0 ps before buffering |
| `make pnr` | Reduced build (`ym_top_pnr`), both corners | 174,512 cells; every net routed, 0 DRC; setup +210.6 ps WC, +853.6 ps BC; hold +36.3 ps WC, +6.1 ps BC |
| `make eq` | Routed reduced netlist against its RTL | equivalent |
| `make gls` | Synthesized reduced netlist from X, top-level test `empty` | passes, every control output known after reset |

The layout runs the reduced configuration of `rtl/ym_pkg.sv` (8 tracks, 8
clusters, 2 muons per event) through `rtl/ym_top_pnr.sv`. It is still
174,512 cells, above the 40,000 at which the requirements allow a reduced
build, because the counters, the rotation lanes, the link buffers and the CRCs
do not shrink with the collection sizes.

## Known issues

| Item | Reason |
|---|---|
| Watchdog not built | `pipe_clear_o` is tied low, `WATCHDOG_COUNT` stays 0 and `IRQ_STATUS.watchdog` is never set. The rule is in the interface specification, section Watchdog, and review case R2-2 has no test. |
| Full-design timing margin is thin | `make synth` meets 2604 ps only by the layout estimate (0.2 ps in the last run, 23 ps in an earlier one); before buffering the bitonic sorter stages (three compare layers per stage) miss by up to 449 ps and the rotation gain product by 84.7 ps. Two compare layers per stage, and the gain product split over two stages, are the planned fixes. The full design has not been laid out. |
| Reduced layout build is above 40,000 cells | 174,512 cells; see Measured results. It lays out in 6 to 12 minutes. |
| Reference model gaps | The model does not predict empty records, `IRQ_STATUS` or `irq_o`; unit tests check them. |
| Top level tested in the full configuration only | The reduced configuration is tested only in the unit tests that take it. |
| Cascade chain tested at unit level only | The chain of eight instances runs in the `ym_sum_tree` unit test; the top-level tests drive one instance with a modelled upstream neighbour. |

The tool versions and the steps each tool runs are in
[tools/README.rst](tools/README.rst).
