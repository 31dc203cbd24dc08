# Wakatipu-LBIST

Version 1.0.1

Wakatipu-LBIST is a logic BIST and scan-compression subsystem for the PE array of an
edge inference accelerator. It drives 1,024 scan chains (16 identical PE clusters of 60
chains and a shared partition of 64), runs pseudo-random sessions in the field between
inference jobs, compacts each partition's response into its own 32-bit MISR, and
compares the 16 clusters against each other cycle by cycle so that a failing cluster is
named and fenced without stored expected data. A session quiesces the accelerator,
holds its SoC-facing signals in wrapper cells, and restores it with an ordered
functional reset. Memory BIST sessions test the accelerator's register files and
buffer banks through a collar beside each macro and repair failing words with spare
words in the field.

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
                        |                          |   +--- wkl_mbist --> collar commands, active levels,
                        |                          |                      fail vectors, repair chains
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
- APB4 register slave with a three-cycle access whose response leaves flops, sticky error classes with alarms and a maskable interrupt,
  counters and a periodic session scheduler.
- Hybrid build: continuous-flow decompression of 16 tester channels into the ring
  generator on a four-cycle grid set by a start word from the tester, a compressed mask
  stream, output channels formed from the shared partition and a programmable set of
  clusters, an optional isolation-off mode for testing the wires into the clusters,
  and a TAP with IDCODE, BYPASS, a register-access and a status register, crossed into
  the core by a four-phase handshake that survives a reset of either side.
- Memory BIST with repair, in both builds: MBIST sessions with the same quiesce, wrapper
  hold, abort and release as LBIST sessions and the PE clocks forced on, a march table
  of up to eight elements (March C- at reset) over four data backgrounds, one operation
  per core cycle for the cluster class and the shared partition, a programmable number
  of register stages on the collar paths, a 17-word fail map and a 64-entry memory fail
  FIFO, a memory error class that fences every cluster with an unrepaired fail, counters
  of MBIST sessions, repairs and transients, and a scheduler that runs an MBIST session
  every Nth session. The collar (`wkl_mbist_collar`, placed by the integrator beside each
  1R1W register file or single-port bank) forms its own data, compares every read, keeps
  up to four spare words with a per-collar commit, confirms each new spare in a second
  pass so that a transient fail costs no spare, retires a failing spare, and sits on a
  serial repair chain per partition through which software saves and restores repairs.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, file lists `wkl_insys.f` and `wkl_hybrid.f` (and `wkl_mbist_collar.f` for the collar alone), bound checkers in `rtl/checkers/` |
| `sw/` | `wkl_lbist_regs.h`, the register header |
| `dv/` | the C++ Verilator harness (`tb/`, with APB, TAP, tester-channel and accelerator models, behavioural macros with fault hooks behind real collars in every partition, and a remote_bitbang server for OpenOCD), the transaction-level model (`model/`), top-level tests (`tests/`), unit tests (`unit/`), the reference PE cluster and its fault grading (`ref_cluster/`), fault attribution (`attrib/`) |
| `doc/` | specification (`interface.rst`), design notes, constant tables, design review, test plan, coverage, formal and mutant reports |
| `scripts/` | the table generator, the GF(2) checks, the cube encoder, the fault grading and the test and mutant runners |
| `syn/` | elaboration checks, synthesis configuration and constraints |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`.
`.ci/run` installs what the run needs (the Python packages into `build/venv` from
`scripts/requirements.txt`, and Debian's `openocd` and `ccache` when they are missing)
and calls it. The Verilator builds use ccache when it is installed, with the cache in
`build/ccache`.
The EDA tools (Verilator 5, Yosys with slang, Icarus Verilog, SymbiYosys) are expected
on `PATH`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds and on the reference cluster |
| `make elab` | Yosys elaboration of both builds with checks for latches, loops, undriven and multiply driven nets |
| `make test` | GF(2) checks, unit tests, top-level tests of both builds (one of them through OpenOCD), the reference-cluster checks and an attribution sample, the formal proofs, the mutants (one test `mutants_NAME` for each test that the rows name) and the coverage report, ending with `N passed, N failed`. Every top-level test and Verilator unit test runs once, on the coverage build, and gives both its verdict and its coverage data |
| `make tables` | regenerates the constant tables and the encoded cube test cases |
| `make encode` | encodes 1,000 random cubes of 1,500 specified bits through the decompressor with galois, checks every cube against the packed elimination, and fails below the target or on a disagreement (outside CI, `ENCODE_JOBS` workers, about 23 CPU minutes) |
| `make mutants` | runs every row of the mutant table (deliberate test bugs, each applied to a copy) against its test |
| `make synth` | synthesizes both builds for ASAP7 and times them at 480 MHz before placement (outside CI); `make synth-collar` does the same for the collar alone at its largest parameters |
| `make pnr` | lays out the ten layout units of the hybrid build and the collar on ASAP7 and checks each at the WC and BC corners, failing on any unrouted net, router DRC violation or negative slack (outside CI); `make pnr-UNIT` runs one unit |
| `make formal` | SymbiYosys proofs of the FIFO, quiesce handshake, clock controller, comparator push rules, the TAP crossing and the collar's repair rules (also run by `make test`) |
| `make coverage` | line and branch coverage of the RTL of both builds over their top-level and unit tests (`make test` runs the same runs as its own tests, then only the report) |
| `make gls` | synthesizes both builds, then runs `compare_one_fault` of the harness on each netlist in Verilator and a reset check from unknown values on each netlist in Icarus (outside CI: synthesis takes 7 to 15 minutes a build, the Verilator build of each netlist 2 to 4 minutes on two cores). In Verilator the netlists' flops and clock gates use functional models of the three ASAP7 sequential cells in `dv/gls/`, because Verilator turns the library's flop tables into blocking updates in no fixed order |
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
| worst setup slack at the slow corner, 480 MHz, before placement | 0 or more | +706.6 ps in-system, +730.2 ps hybrid | `make synth` |
| worst hold slack at the fast corner, before clock-tree synthesis | 0 or more | -21.9 ps in both builds (not met before clock-tree synthesis; see the layout units below) | `make synth` |
| cells and area after synthesis | | 98,129 cells, 14,406.3 um2 in-system; 101,832 cells, 15,054.2 um2 hybrid (63,156 and 67,589 cells in release 1.0.1 without memory BIST) | `make synth` |
| replicated stimulus and MBIST command output registers kept by synthesis | 17 of 17 each | 17 of 17 each in both builds | `make synth` |
| RTL line and branch coverage of both builds, top-level and unit tests | at least 90% each | 100.0% of lines, 99.9% of branches (the memory BIST files 100% of both) | `make test` (`coverage`) |
| test-plan cover points hit | every one | 20 of 20 | `make coverage` |
| formal proofs (unbounded, at small sizes) | | 11 of 11 proved | `make formal` |
| mutants killed | every one, at most two waived | 48 of 50 live rows killed, M22 and M40 waived as equivalent by written arguments | `make test` (`mutants_NAME`), `make mutants` |
| ring generator and MISR polynomials primitive, 124 phase-shifter outputs distinct over a pass, no linear dependency of four or fewer outputs within 32 shift cycles, 124 distinct weight-3 compactor columns, and within each partition no column times x^t equal to another in the MISR for t from 1 to 16,384 (so no shifted copies) | | all hold | `make test` (`check_gf2`) |
| stuck-at coverage, 4,096 patterns on the reference cluster | at least 90% | 93.72% of 127,500 pin faults | `make fault-coverage` |
| launch-on-capture transition coverage, the same patterns | at least 75% | 82.67% of 127,500 pin faults | `make fault-coverage` |
| cubes of 1,500 specified bits that encode for 16 channels, 4 init cycles, solved by galois | at least 95% | 100.0% (1,000 of 1,000; the packed elimination agrees on 1,000 of 1,000) | `make encode` |
| detected faults attributed to the right cluster and interval | at least 98% | 100.00% (2,000 of a fixed random sample of 2,000 of the 119,489 detected faults) | `make attribution` |
| the same, faults first detected in intervals 0 to 3 | at least 98% | 12 of 12 | `make test` (`attrib_sample`) |
| synthesized netlists started from unknown values in Icarus, every output known after reset, then one APB read | every output | all known and at their reset values, and the read of `ID` completes in three cycles, both builds, release 1.0.1 | `make gls` |
| synthesized netlist passes one top-level test (`compare_one_fault`) | pass | pass on both builds, release 1.0.1 | `make gls` |
| March C- over 4,096 words, one background and one pass | 40,960 core cycles | 40,960, checked cycle by cycle | `make test` (`unit_mbist`) |
| MBIST abort to the functional-safe state | within the specification's abort bound | exact drain checked at 0, 2 and 8 register stages | `make test` (`unit_mbist_k0`, `unit_mbist`, `unit_mbist_k8`, `mbist_abort_every_phase`, `mbist_stages_k0`, `mbist_stages_k8`) |
| collar alone at 4,096 words of 64 bits with 4 spares, slow corner, before placement | 0 or more | 4,753 cells, 670.5 um2, setup +610.9 ps | `make synth-collar` |

`.ci/run` on a clean clone of this version with an empty HOME (lint, elab and the 202
tests of `make test`), with one test per core on an eight-core machine that ran nothing
else, took 1,228 s (20 minutes): 201 passed and `mutants_unit_collar` failed as a listed
known issue. An earlier run of the same tests, four at a time beside two layout runs,
took 1,770 s. Its longest tests were `attrib_sample` (412 s), `formal` (391 s), the two full-size
sessions (about 300 s each), `ref_cluster_netlist` (149 s) and `check_gf2` (134 s).
Release 1.0.1 without memory BIST ran its 152 tests three at a time in 1,584 s on the
same loaded machine. 151 passed there, and `formal` ran out of its 600 s time-out in the
`tap_cdc_status` proof under that load and proved 8 of 8 when run again.

Synthesis runs the stock OpenROAD flow's Yosys step on ASAP7 and times the netlist with
OpenROAD at the slow and fast corners with ideal clocks.

Both builds synthesize to well over 40,000 cells, so `make pnr` lays out the hybrid
build unit by unit. Every unit that holds a flop goes through the stock OpenROAD flow on
its own, from the one `syn/config.mk` (`WKL_UNIT`) and `syn/constraints.sdc`, whose port
budgets between units add up to one clock period on every path that crosses them. The
units are the clock controller with its clock gates (`occ`), the TAP with its crossing
(`tap`), one cluster partition's X-control, compactor and MISR (`slice`, standing for
the 16 clusters), the shared partition's with its 64-chain compactor (`slice_shared`),
the sequencer with the history macro (`seq`), the register file with APB and
the core synchronizers (`regs`), the comparator (`cmp`), PRPG, phase shifter and
decompressor (`stimulus`), quiesce with reporting (`quiesce`) and the tester outputs
(`tester_io`), and the memory collar alone at its largest parameters (`collar`, 4,096
words of 64 bits with four spares). The slices take only the configuration fields that X-control reads, so
that their die edges hold no pin for the rest, and they space their pins three tracks
apart under a placement density cap of 0.40, so that the logic behind the pins does not
pack into a band along each edge. The runs below were made on a loaded machine, two to
four cores each. `tap`, `occ`, `quiesce`, `tester_io` and `stimulus` ran for release
1.0.0 on RTL and SDC in which nothing that those units contain or face has changed
since, and `seq` and `cmp` on the RTL and configuration of release 1.0.0, which release
1.0.1 leaves as they were for them. `slice`, `slice_shared` and `regs` ran on release
1.0.1, and `collar` on the memory BIST RTL. The memory BIST integration changed `seq`,
`regs`, `quiesce` and `occ` after their runs, and the controller (`wkl_mbist`) has no
layout unit yet (see Known issues).

| unit | cells | area (um2) | utilisation | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted | result (`make pnr-UNIT`) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tap` | 1,616 | 228.8 | 44.2% | +110.1 / +216.4 | +18.5 / +10.9 | 0 | 0 | pass |
| `occ` | 1,692 | 215.3 | 17.7% | +121.3 / +164.3 | +22.5 / +10.7 | 0 | 0 | pass |
| `quiesce` | 2,580 | 294.7 | 50.9% | +3.8 / +54.4 | +18.9 / +18.1 | 0 | 0 | pass |
| `tester_io` | 1,436 | 181.4 | 10.0% | +797.8 / +901.1 | +36.4 / +18.2 | 0 | 0 | pass |
| `stimulus` | 7,931 | 1,046.9 | 20.3% | +15.7 / +112.2 | +29.6 / +17.9 | 0 | 0 | pass |
| `seq` | 9,228 | 1,384.8 | 23.8% | +10.6 / +122.0 | +12.7 / +6.8 | 0 | 0 | pass |
| `regs` | 16,678 | 1,903.5 | 22.3% | +29.9 / +280.2 | +31.0 / +18.6 | 0 | 0 | pass |
| `cmp` | 27,129 | 3,923.6 | 42.0% | +12.0 / +213.0 | +24.7 / +15.1 | 0 | 0 | pass |
| `slice` | 6,238 | 716.6 | 29.9% | +206.2 / +315.4 | +37.8 / +18.5 | 0 | 0 | pass |
| `collar` | 6,099 | 780.6 | 28.9% | +527.3 / +649.9 | +57.9 / +18.9 | 0 | 0 | pass |
| `slice_shared` | 6,205 | 714.9 | 29.8% | +199.2 / +311.9 | +32.5 / +13.9 | 0 | 0 | pass |

## Known issues

Failing tests are listed in `dv/known_issues.txt` with their reasons, and `make test`
reports them without failing. Missing features, unmet targets and known weaknesses:

- The memory BIST controller (`wkl_mbist`) has not been laid out, and `make pnr` has not
  been run on the units that the memory BIST integration changed (`seq`, `regs`,
  `quiesce`, `occ`). The controller alone synthesizes to 32,689 cells (4,715 um2) at two
  register stages, with +74 ps of setup slack at its outputs before placement, which is
  more than a unit of the present layout config takes in one session. Most of it is the
  per-collar state of 17 partitions of 32 positions (active levels, fail input, fail map,
  unrepairable and kept answers) and the 64-entry memory fail FIFO in flops.
- `make gls` has not been run on the memory BIST RTL. The collar's RTL is started from
  unknown flops in Icarus by `unit_collar_icarus`, but no netlist with collars has been
  run.
- The harness's only fault in a collar's spare words is a stuck-at on one bit of each
  word (a bit that moves with the partition and the spare), forced on the collar's spare
  storage by the harness top, which names that storage inside the collar. There is no
  transition or coupling fault in a spare word.
- The collar proofs run at depths of 2 and 3 with two spares, and at depth 2 with three
  spares (`collar_three_spares`), the smallest size at which a new spare can share its
  address with an older one. Four spares are covered by the unit tests only. In the
  proofs a reset ends the session, so a collar that goes on after its own power-on reset
  alone is covered by the unit tests only.
- The top-level memory BIST tests in `make test` run at two register stages, except
  `mbist_stages_round_trip` and `mbist_stages_abort_phases`, which run at 0 and 8 only
  (`mbist_stages_k0` and `mbist_stages_k8`, on in-system harnesses of their own without
  coverage counters). Stage counts 0 and 8 are also checked by `unit_mbist_k0`,
  `unit_mbist_k8`, `unit_memories_k0` and `unit_memories_k8`, and the other top-level
  abort, chain and reset tests were run at 0 and 8 by hand only. No hybrid harness is
  built at 0 or 8 in `make test`.
- `.ci/run` has not been measured on an idle two-core machine. It took 20 minutes on
  eight idle cores and 30 minutes four tests at a time beside layout runs (see Building
  and testing), so on two cores it is expected well over the half hour aimed at, and the
  collars in every partition make each harness test slower. Under load
  the `tap_cdc_status` proof can run out of its time-out.
- The thinnest setup margins after detailed routing are in `quiesce` (+3.8 ps), `seq`
  (+10.6 ps, the seed path from the configuration through the seed select) and `cmp`
  (+12.0 ps, from the fail FIFO's count through its empty decode to the status). The
  history RAM's write data in `seq` meets hold at the fast corner by 6.8 ps, after
  detailed routing took about 13 ps of the 20 ps margin that hold repair leaves.
- With some random power-up values (Verilator `+verilator+seed+4` and `+7`, not the seed
  that CI uses) the TAP crossing's bound checker fires at the first TCK edges of a
  hybrid test, before any TAP access. The TCK side's core-reset synchronizer can power
  up already low, so the simulator sees no falling edge on it and the flops that it
  resets asynchronously keep random values until a TCK edge arrives while it is low.
  Silicon clears them on the level. The harness applies the power-on reset without
  running TCK, and running TCK during it, as a tester does, clears them.
- The STATUS register's bits 11 to 0 captured through the TAP on the TCK edge where a
  core reset lands are undefined, as the specification says. The next capture reads
  them settled.
- The proof of the TAP crossing models no metastability. The two acknowledge
  synchronizers could resolve one edge apart in silicon, which moves the boundary
  between DISCARDED and NONE by one edge when a TAP reset meets the end of an access.
  Its progress bound allows 18 TCK edges from the issue of an access to its outcome.
- The kyupy grading covers the default capture settings only (launch-capture pair, PE
  clocks forced on, macro outputs held). Single-pulse capture, `MACRO_BOUND` clear and
  clock-network faults are not graded. The stuck-at figure counts 5,971 faults on the
  scan path as detected by the shift, and is 89.0% without them.
- Of the 2,000 faults of `make attribution`, 1,934 are first detected in interval 0, so
  the figure says little about later intervals. The sample in `make test` spreads over
  intervals 0 to 3.
