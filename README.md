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

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the reduced layout build |
| `make elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `make test` | Every unit test in Verilator and in the four-state simulator, then every top-level test |
| `make coverage` | Line and branch coverage of the RTL from all tests |
| `make formal` | SymbiYosys proofs |
| `make mutants` | Planted one-line faults, each run against its test |
| `make throughput` | 10,000 consecutive full-occupancy events |
| `make synth` | Synthesis of the full design at the slow corner |
| `make pnr` | Synthesis, placement and routing of the reduced build |

The site tools and how they are called are described in
[tools/README.rst](tools/README.rst).

## Measured results

To be filled from the runs named in each row.

## Known issues

To be filled.
