# Wakatipu-LBIST

Wakatipu-LBIST is a logic BIST and scan-compression subsystem for the PE array of an
edge inference accelerator. It drives 1,024 scan chains (16 identical PE clusters of 60
chains and a shared partition of 64), runs pseudo-random sessions in the field between
inference jobs, compacts each partition's response into its own 32-bit MISR, and
compares the 16 clusters against each other cycle by cycle so that a failing cluster is
named and fenced without stored expected data. A session quiesces the accelerator,
holds its SoC-facing signals in wrapper cells, and restores it with an ordered
functional reset.

There are two builds over one core (`wkl_lbist`):

- `wkl_lbist_insys` (file list `rtl/wkl_insys.f`) has the APB4 slave, the session
  scheduler and the safety reporting.
- `wkl_lbist_hybrid` (file list `rtl/wkl_hybrid.f`) adds an IEEE 1149.1 TAP and 16
  tester input and 16 output channels. The tester applies compressed deterministic
  patterns through the same ring generator, phase shifter and chains, and reads the
  compacted responses on the output channels.

## Block diagram

```
           APB4     TAP (hybrid)              pll_lock, abort pin
             |          |                            |
         wkl_apb    wkl_tap -- wkl_tap_cdc           |
             |                     |                 |
             +------ wkl_regs -----+------------- wkl_seq ------ wkl_report --> irq, alarms, fence
                        |  cfg                     |   |   \
                        |                          |   |    wkl_quiesce --> quiesce req/ack, wrappers,
                        |                          |   |                    isolation, resets, macro wblock
                        |                       wkl_occ --> partition clocks, scan enable,
                        |                          |        macro hold, PE clock force
   tester channels -> wkl_decomp (hybrid) ---------+ advance, sample
                        | clear, inject, mask stream
                  wkl_prpg -> wkl_phase_shifter --> lbist_chain_scan_in (1,024)
                                               |
   chain_lbist_scan_out --> wkl_compactor x17 --> wkl_misr x17 --> signatures, snapshots
                                 ^    |
                          wkl_xctl    +--> wkl_cmp (16 cluster words) --> fail FIFO, first fail, vote
                                      |
                                      +--> wkl_tester_io (hybrid) --> tester output channels
```

## Features

- 64-bit ring-generator PRPG with eight reseedable seeds and a low-toggle mode, and a
  phase shifter with one tap set broadcast to all clusters and one for the shared
  partition, chosen so that no four outputs are linearly dependent within 32 shift
  cycles.
- On-chip clock control on `clk_core` through latch-based clock gates: shift at one
  quarter of the core clock, launch-on-capture double pulse at speed or a single pulse,
  scan-enable pipeline with a programmable settle time, and per-partition capture
  enables.
- Per-chain, per-shift-cycle X masking from static masks, a 16-entry window table and,
  in compressed sessions, a mask stream from the tester.
- Weight-3 X-tolerant space compactors into 16 bits and a 32-bit MISR per partition.
- Cycle-by-cycle majority compare of the 16 clusters with a 64-entry fail FIFO and
  per-cluster first-fail registers, interval snapshots every 64 patterns with a vote,
  and a 128-entry signature history.
- Golden signature check with parity-protected seeds and goldens, an error-injection
  register, and a parity alarm raised in every phase.
- Quiesce handshake, wrapper cells, per-partition input isolation, macro write block and
  ordered functional reset, with an abort accepted in every phase, a bounded return to
  the functional-safe state and a bounded wait for the acknowledge to fall.
- APB4 register slave, sticky error classes with alarms and a maskable interrupt,
  counters and a periodic session scheduler.
- Hybrid build: continuous-flow decompression of 16 tester channels into the ring
  generator on a four-cycle grid set by a start word from the tester, a compressed mask
  stream, output channels formed from the shared partition and a programmable set of
  clusters, an optional isolation-off mode for testing the wires into the clusters,
  and a TAP with IDCODE, BYPASS, a register-access and a status register, crossed into
  the core by a four-phase handshake that survives a reset of either side.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, file lists `wkl_insys.f` and `wkl_hybrid.f`, bound checkers in `rtl/checkers/` |
| `sw/` | `wkl_lbist_regs.h`, the register header |
| `dv/` | the C++ Verilator harness (`tb/`, with APB, TAP, tester-channel and accelerator models and a remote_bitbang server for OpenOCD), the transaction-level model (`model/`), top-level tests (`tests/`), unit tests (`unit/`), the reference PE cluster and its fault grading (`ref_cluster/`), fault attribution (`attrib/`) |
| `doc/` | specification (`interface.rst`), design notes, constant tables, design review, test plan, coverage, formal and mutant reports |
| `scripts/` | the table generator, the GF(2) checks, the cube encoder, the fault grading and the test and mutant runners |
| `syn/` | elaboration checks, synthesis configuration and constraints |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`.
`.ci/run` installs what the run needs (the Python packages into `build/venv` from
`scripts/requirements.txt`, and Debian's `openocd` when it is missing) and calls it.
The EDA tools (Verilator 5, Yosys with slang, Icarus Verilog, SymbiYosys) are expected
on `PATH`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on the reference cluster |
| `make elab` | Yosys elaboration of both builds with checks for latches, loops, undriven and multiply driven nets |
| `make test` | GF(2) checks, unit tests, top-level tests of both builds (one of them through OpenOCD), the reference-cluster checks and an attribution sample, the formal proofs, coverage and the mutants, ending with `N passed, N failed` |
| `make tables` | regenerates the constant tables and the encoded cube test cases |
| `make encode` | encodes 1,000 random cubes of 1,500 specified bits through the decompressor and fails below the target (outside CI, about two minutes) |
| `make mutants` | runs every row of the mutant table (deliberate test bugs, each applied to a copy) against its test |
| `make synth` | synthesizes both builds for ASAP7 and times them at 480 MHz before placement (outside CI) |
| `make formal` | SymbiYosys proofs of the FIFO, quiesce handshake, clock controller and comparator push rules (also run by `make test`) |
| `make coverage` | line and branch coverage of the RTL of both builds over their top-level and unit tests (also run by `make test`) |
| `make fault-coverage` | stuck-at and launch-on-capture coverage of the reference cluster netlist with kyupy, outside CI |
| `make attribution` | forces 2,000 of the detected stuck-at faults, one at a time, on the reference cluster netlist in a random cluster slot and checks the cluster and interval that the block names (outside CI, about 40 minutes with the default two shards, or 16 with `ATTRIB_SHARDS=6` on eight cores) |

kyupy is pinned to 0.0.5, the last release that runs on the Python 3.11 of these
machines (0.0.6 needs Python 3.12).

## Measured results

Targets are those of the customer requirements. Each figure names the make target that
measured it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| 4,096 patterns at L = 256 with quiesce and restore, settle 8 | at most 4,400,000 core cycles | 4,256,938 | `make test` (`session_full_settle8`) |
| the same at the maximum settle of 20 | at most 4,400,000 core cycles | 4,355,254 | `make test` (`session_full_settle20`) |
| worst setup slack at the slow corner, 480 MHz, before placement | 0 or more | +522.2 ps in-system, +522.6 ps hybrid | `make synth` |
| worst hold slack at the fast corner, before clock-tree synthesis | 0 or more | -21.9 ps in both builds (not met) | `make synth` |
| cells and area after synthesis | | 63,989 cells, 9,366.3 um2 in-system; 66,366 cells, 9,931.8 um2 hybrid | `make synth` |
| replicated stimulus output registers kept by synthesis | 17 of 17 | 17 of 17 in both builds | `make synth` |
| RTL line and branch coverage of both builds, top-level and unit tests | at least 90% each | 99.9% of lines, 99.5% of branches | `make coverage` |
| test-plan cover points hit | every one | 20 of 20 | `make coverage` |
| formal proofs (unbounded, at small sizes) | | 6 of 6 proved | `make formal` |
| mutants killed | every one, at most two waived | 36 of 38 live rows killed, M22 and M40 waived as equivalent by written arguments | `make mutants` (M35 and M40 by `scripts/run_mutants.py M35 M40`) |
| ring generator and MISR polynomials primitive, 124 phase-shifter outputs distinct over a pass, no linear dependency of four or fewer outputs within 32 shift cycles, 124 distinct weight-3 compactor columns, and within each partition no column times x^t equal to another in the MISR for t from 1 to 16,384 (so no shifted copies) | | all hold | `make test` (`check_gf2`) |
| stuck-at coverage, 4,096 patterns on the reference cluster | at least 90% | 93.72% of 127,500 pin faults | `make fault-coverage` |
| launch-on-capture transition coverage, the same patterns | at least 75% | 82.67% of 127,500 pin faults | `make fault-coverage` |
| cubes of 1,500 specified bits that encode for 16 channels, 4 init cycles | at least 95% | 100.0% (1,000 of 1,000) | `make encode` |
| detected faults attributed to the right cluster and interval | at least 98% | 100.00% (2,000 of a fixed random sample of 2,000 of the 119,489 detected faults) | `make attribution` |
| the same, faults first detected in intervals 0 to 3 | at least 98% | 12 of 12 | `make test` (`attrib_sample`) |

`.ci/run` on a clean clone with an empty HOME (lint, elab and the 120 tests of `make test`,
four at a time) passed in 717 s on an eight-core machine. Coverage (432 s), the mutants
(409 s), the two full-size sessions (about 230 s each) and the attribution sample
(about 200 s) take most of it, so a two-core machine will take well over the half hour
that CI aims at.

Synthesis runs the stock OpenROAD flow's Yosys step on ASAP7 and times the netlist with
OpenROAD at the slow and fast corners with ideal clocks. Layout (`make pnr`) has not
been run.

## Known issues

Failing tests are listed in `dv/known_issues.txt` with their reasons, and `make test`
reports them without failing. Missing features, unmet targets and known weaknesses:

- The hold slack before clock-tree synthesis is negative on the history RAM's write
  data and some output ports. It is expected to close with placement and clock-tree
  buffering, which have not been run.
- `make pnr` does not exist yet, so no layout has been run, and the synthesized netlist
  has not been simulated from unknown values in Icarus.
- The PENDING view of the TAP's REG_ACCESS register reads request-side flops that a
  core reset clears asynchronously, so a Capture-DR on the TCK edge where a core reset
  lands can capture a mix of PENDING and the stored status. The next poll reads the
  settled value, and no test reaches that edge.
- No test checks that CORE_RESET appears within four TCK edges of a core reset, the age
  of the STATUS register's snapshot, the edge on which `tdo_en` changes (it is checked
  in the low phase of TCK only), or which master is served first when APB and TAP
  accesses reach the register file in the same cycle.
- The TAP crossing's unit test never starts a TAP reset on the TCK edge on which the
  acknowledge is seen.
- The kyupy grading covers the default capture settings only (launch-capture pair, PE
  clocks forced on, macro outputs held). Single-pulse capture, `MACRO_BOUND` clear and
  clock-network faults are not graded. The stuck-at figure counts 5,971 faults on the
  scan path as detected by the shift, and is 89.0% without them.
- Of the 2,000 faults of `make attribution`, 1,934 are first detected in interval 0, so
  the figure says little about later intervals. The sample in `make test` spreads over
  intervals 0 to 3.
- `QUIESCE_TIMEOUT` also bounds the wait for the acknowledge to fall, so a value below
  16 can time out an accelerator that keeps the 16-cycle rule.
