# Wakatipu-LBIST

Wakatipu-LBIST is a logic BIST subsystem for the PE array of an edge inference
accelerator. It drives 1,024 scan chains (16 identical PE clusters of 60 chains and a
shared partition of 64), runs pseudo-random sessions in the field between inference
jobs, compacts each partition's response into its own 32-bit MISR, and compares the 16
clusters against each other cycle by cycle so that a failing cluster is named and
fenced without stored expected data. A session quiesces the accelerator, holds its
SoC-facing signals in wrapper cells, and restores it with an ordered functional reset.

This repository holds the in-system build (`wkl_lbist_insys`, APB only, with the
scheduler and reporting). The hybrid build with the TAP and tester channels is
specified but not yet built.

## Block diagram

```
                 APB4                      pll_lock, abort pin
                   |                              |
               wkl_apb --- wkl_regs --------- wkl_seq ------ wkl_report --> irq, alarms, fence
                              |  cfg           |   |   \
                              |                |   |    wkl_quiesce --> quiesce req/ack, wrappers,
                              |                |   |                    isolation, resets, macro wblock
                              |             wkl_occ --> partition clocks, scan enable,
                              |                |        macro hold, PE clock force
                              |                | advance, sample
                  wkl_prpg -> wkl_phase_shifter --> lbist_chain_scan_in (1,024)
                                               |
   chain_lbist_scan_out --> wkl_compactor x17 --> wkl_misr x17 --> signatures, snapshots
                                 ^    |
                          wkl_xctl    +--> wkl_cmp (16 cluster words) --> fail FIFO, first fail, vote
```

## Features

- 64-bit ring-generator PRPG with eight reseedable seeds and a low-toggle mode, and a
  phase shifter with one tap set broadcast to all clusters and one for the shared
  partition.
- On-chip clock control on `clk_core` through latch-based clock gates: shift at one
  quarter of the core clock, launch-on-capture double pulse at speed or a single pulse,
  scan-enable pipeline with a programmable settle time, and per-partition capture
  enables.
- Per-chain, per-shift-cycle X masking from static masks and a 16-entry window table.
- Weight-3 X-tolerant space compactors into 16 bits and a 32-bit MISR per partition.
- Cycle-by-cycle majority compare of the 16 clusters with a 64-entry fail FIFO and
  per-cluster first-fail registers, interval snapshots every 64 patterns with a vote,
  and a 128-entry signature history.
- Golden signature check with parity-protected seeds and goldens and an error-injection
  register.
- Quiesce handshake, wrapper cells, per-partition input isolation, macro write block and
  ordered functional reset, with an abort accepted in every phase and a bounded return
  to the functional-safe state.
- APB4 register slave, sticky error classes with alarms and a maskable interrupt,
  counters and a periodic session scheduler.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, file list `wkl_insys.f`, bound checkers in `rtl/checkers/` with `wkl_checkers.f` |
| `sw/` | `wkl_lbist_regs.h`, the register header |
| `dv/` | the C++ Verilator harness (`tb/`), the transaction-level model (`model/`), top-level tests (`tests/`), unit tests (`unit/`) |
| `doc/` | specification (`interface.rst`), design notes, constant tables, design review and test plan |
| `scripts/` | the table generator and the GF(2) checks |
| `syn/` | elaboration checks and synthesis |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`.
`.ci/run` installs what the run needs and calls it. The EDA tools (Verilator 5, Yosys
with slang, Icarus Verilog) are expected on `PATH`, and the Python packages are
installed into `build/venv` from `scripts/requirements.txt`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | Yosys elaboration with checks for latches, loops, undriven and multiply driven nets |
| `make test` | GF(2) checks of the tables, unit tests, top-level tests and the mutants, ending with `N passed, N failed` |
| `make tables` | regenerates the constant tables |
| `make mutants` | runs every row of the mutant table (deliberate test bugs, each applied to a copy) against its test |
| `make synth` | synthesizes `wkl_lbist_insys` for ASAP7 and times it at 480 MHz before placement |
| `make formal` | SymbiYosys proofs of the FIFO, quiesce handshake, clock controller and comparator push rules (also run by `make test`) |
| `make coverage` | line and branch coverage of the RTL over the top-level and unit tests (also run by `make test`) |

## Measured results

Targets are those of the customer requirements. Each figure names the make target that
measured it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| 4,096 patterns at L = 256 with quiesce and restore, settle 8 | at most 4,400,000 core cycles | 4,256,938 | `make test` (`session_full_settle8`) |
| the same at the maximum settle of 20 | at most 4,400,000 core cycles | 4,355,254 | `make test` (`session_full_settle20`) |
| worst setup slack at the slow corner, 480 MHz, before placement | 0 or more | +403.3 ps | `make synth` |
| worst hold slack at the fast corner, before clock-tree synthesis | 0 or more | -21.9 ps (not met) | `make synth` |
| cells and area of `wkl_lbist_insys` after synthesis | | 63,663 cells, 9,332.8 um2 | `make synth` |
| RTL line and branch coverage, top-level and unit tests | at least 90% each | 100.0% of lines, 99.8% of branches | `make coverage` |
| test-plan cover points hit | every one | 20 of 20 | `make coverage` |
| formal proofs (unbounded, at small sizes) | | 6 of 6 proved | `make formal` |
| mutants killed | every one, at most two waived | 29 of 30 killed, 1 waived as equivalent | `make mutants` |
| ring generator and MISR polynomials primitive, 124 phase-shifter outputs distinct over a pass, 124 distinct weight-3 compactor columns | | all hold | `make test` (`check_gf2`) |
| stuck-at coverage, 4,096 patterns on the reference cluster | at least 90% | not measured, reference cluster not built | |
| launch-on-capture transition coverage | at least 75% | not measured, reference cluster not built | |
| cubes of 1,500 specified bits that encode for 16 channels | at least 95% | not measured, hybrid build not built | |
| detected faults attributed to the right cluster and interval | at least 98% | not measured, reference cluster not built | |

Synthesis runs the stock OpenROAD flow's Yosys step on ASAP7 and times the netlist with
OpenROAD at the slow and fast corners with ideal clocks. Layout (`make pnr`) has not
been run.

## Known issues

Failing tests are listed in `dv/known_issues.txt` with their reasons, and `make test`
reports them without failing. Missing features and unmet targets:

- The hybrid build (TAP, tester channels, decompressor control and compressed mask
  stream) is specified in part but not built.
- The reference PE cluster, its kyupy coverage runs and the fault attribution runs are
  not built, so the four figures above that depend on them are not measured.
- The hold slack before clock-tree synthesis is negative on the history RAM's write
  data and some output ports. It is expected to close with placement and clock-tree
  buffering, which have not been run.
- `make pnr` does not exist yet, so no layout has been run.
- `make test` takes about 11 minutes on an eight-core machine and will take about twice
  that on two cores, over the ten-minute aim. The mutants and the two full-size sessions
  take most of it.
