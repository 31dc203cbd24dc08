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
| `make pnr` | lays out the eleven layout units of the hybrid build and the collar on ASAP7 and checks each at the WC and BC corners, failing on any unrouted net, router DRC violation or negative slack (outside CI); `make pnr-UNIT` runs one unit |
| `make formal` | SymbiYosys proofs of the FIFO, quiesce handshake, clock controller, comparator push rules, the TAP crossing and the collar's repair rules, two at a time (`FORMAL_JOBS`), longest first (also run by `make test`) |
| `make coverage` | line and branch coverage of the RTL of both builds over their top-level and unit tests (`make test` runs the same runs as its own tests, then only the report) |
| `make gls` | synthesizes both builds, then runs `compare_one_fault` and `mbist_stuck_at` of the harness on each netlist in Verilator and a reset check from unknown values on each netlist in Icarus (outside CI: synthesis takes 7 to 15 minutes a build, the Verilator build of each netlist 2 to 4 minutes on two cores). In Verilator the netlist sits in the harness top with RTL collars and behavioural macros, as the RTL does in `make test`, and its flops and clock gates use functional models of the three ASAP7 sequential cells in `dv/gls/`, because Verilator turns the library's flop tables into blocking updates in no fixed order. The Icarus check ties the collar inputs idle |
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
| worst setup slack at the slow corner, 480 MHz, before placement | 0 or more | +718.6 ps in-system, +658.8 ps hybrid | `make synth` (run by `make gls`) |
| worst hold slack at the fast corner, before clock-tree synthesis | 0 or more | -21.9 ps in both builds (not met before clock-tree synthesis; see the layout units below) | `make synth` (run by `make gls`) |
| cells and area after synthesis | | 95,718 cells, 14,064.9 um2 in-system; 100,894 cells, 14,831.7 um2 hybrid (63,156 and 67,589 cells in release 1.0.1 without memory BIST) | `make synth` (run by `make gls`) |
| replicated stimulus and MBIST command output registers, and the clock controller's scan-enable and PE clock-force output stages, kept by synthesis | 17 of 17 each | 17 of 17 each in both builds | `make synth` (run by `make gls`) |
| RTL line and branch coverage of both builds, top-level and unit tests | at least 90% each | 100.0% of lines, 99.8% of branches (the memory BIST files 100% of both) | `make test` (`coverage`) |
| test-plan cover points hit | every one | 20 of 20 | `make coverage` |
| formal proofs (unbounded, at small sizes) | | 11 of 11 proved | `make formal` |
| mutants killed | every one, at most two waived | 48 of 50 live rows killed, M22 and M40 waived as equivalent by written arguments | `make test` (`mutants_NAME`), `make mutants` |
| ring generator and MISR polynomials primitive, 124 phase-shifter outputs distinct over a pass, no linear dependency of four or fewer outputs within 32 shift cycles, 124 distinct weight-3 compactor columns, and within each partition no column times x^t equal to another in the MISR for t from 1 to 16,384 (so no shifted copies) | | all hold | `make test` (`check_gf2`) |
| stuck-at coverage, 4,096 patterns on the reference cluster | at least 90% | 93.72% of 127,500 pin faults | `make fault-coverage` |
| launch-on-capture transition coverage, the same patterns | at least 75% | 82.67% of 127,500 pin faults | `make fault-coverage` |
| cubes of 1,500 specified bits that encode for 16 channels, 4 init cycles, solved by galois | at least 95% | 100.0% (1,000 of 1,000; the packed elimination agrees on 1,000 of 1,000) | `make encode` |
| detected faults attributed to the right cluster and interval | at least 98% | 100.00% (2,000 of a fixed random sample of 2,000 of the 119,489 detected faults) | `make attribution` |
| the same, faults first detected in intervals 0 to 3 | at least 98% | 12 of 12 | `make test` (`attrib_sample`) |
| synthesized netlists started from unknown values in Icarus with the collar inputs idle, every output known after reset, then one APB read | every output | all known and at their reset values (MBIST-active levels and command valid bits 0), and the read of `ID` completes in three cycles, both builds | `make gls` |
| synthesized netlist in the harness top with RTL collars passes `compare_one_fault` and a memory BIST session with repairs (`mbist_stuck_at`) | pass | both pass on both builds | `make gls` |
| March C- over 4,096 words, one background and one pass | 40,960 core cycles | 40,960, checked cycle by cycle | `make test` (`unit_mbist`) |
| MBIST abort to the functional-safe state | within the specification's abort bound | exact drain checked at 0, 2 and 8 register stages | `make test` (`unit_mbist_k0`, `unit_mbist`, `unit_mbist_k8`, `mbist_abort_every_phase`, `mbist_stages_k0`, `mbist_stages_k8`) |
| collar alone at 4,096 words of 64 bits with 4 spares, slow corner, before placement | 0 or more | 4,753 cells, 670.5 um2, setup +610.9 ps | `make synth-collar` |

`.ci/run` on a clean clone of this version (before its last changes: documents, and
shared helpers in the memory BIST abort tests, whose tests passed when run alone) with
an empty HOME (lint, elab and the 246 tests of `make test`), two tests at a time
(`TEST_JOBS=2`) on an eight-core machine beside two layout runs, took 1,173 s (20
minutes): 246 passed, 0 failed. Its longest tests were `attrib_sample` (609 s), the two
full-size sessions (594 s and 570 s), `ref_cluster_netlist` (271 s) and `formal` (153 s,
under its 900 s time-out). The project's CI ran the previous version of `.ci/run` on its
two cores in 1,493 s.

Synthesis runs the stock OpenROAD flow's Yosys step on ASAP7 and times the netlist with
OpenROAD at the slow and fast corners with ideal clocks.

Both builds synthesize to well over 40,000 cells, so `make pnr` lays out the hybrid
build unit by unit. Every unit that holds a flop goes through the stock OpenROAD flow on
its own, from the one `syn/config.mk` (`WKL_UNIT`) and `syn/constraints.sdc`, whose port
budgets between units add up to one clock period less the uncertainty on every path
that crosses them. The
units are the clock controller with its clock gates (`occ`), the TAP with its crossing
(`tap`), one cluster partition's X-control, compactor and MISR (`slice`, standing for
the 16 clusters), the shared partition's with its 64-chain compactor (`slice_shared`),
the sequencer with the history macro (`seq`), the register file with APB and
the core synchronizers (`regs`), the comparator (`cmp`), PRPG, phase shifter and
decompressor (`stimulus`), quiesce with reporting (`quiesce`), the tester outputs
(`tester_io`), the memory BIST controller (`mbist`, at two register stages), and the
memory collar alone at its largest parameters (`collar`, 4,096 words of 64 bits with
four spares). The slices take only the configuration fields that X-control reads, so
that their die edges hold no pin for the rest, and they space their pins three tracks
apart under a placement density cap of 0.40, so that the logic behind the pins does not
pack into a band along each edge. The controller's pins are spaced and its density
capped in the same way. Every one of its 561 collar fail and chain inputs goes straight
into a flop and is timed at the ideal clock, as every block port is, so its hold repair
needs about 150 ps on each and is allowed buffers up to half the unit's instances
(`syn/pnr/hold_buffers.tcl`). The clock controller has the same allowance, because each
of its 33 scan-enable and PE clock-force copies drives its port straight from its own
flop and needs hold delay against its partition's clock, which arrives after the clock
gate. Its run stopped in clock-tree synthesis at the default allowance.

The runs below were made on a loaded machine, one to four cores each. `tester_io`,
`stimulus` and `cmp` ran for release 1.0.0, `slice` and `slice_shared` for release
1.0.1, and `collar` earlier on the collar RTL of this version, on RTL and constraints in
which nothing that those units contain or face has changed since. `tap`, `occ`,
`quiesce`, `seq`, `regs` and `mbist` ran on the RTL of this version. The last two
constraint lines, which budget the MBIST start permission under the register file's
port name and move the status phase budget onto the phase field's own bits, face no port
of `quiesce` or `mbist`, which ran before them, and the other four ran with them. The
detailed route of `mbist` was killed once when the machine ran out of memory, and was
resumed from its global route through the flow's own steps. It was still in detailed
routing when these figures were collected, so its row gives the figures after global
routing.

| unit | cells | area (um2) | utilisation | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted | result (`make pnr-UNIT`) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tap` | 1,619 | 231.3 | 43.7% | +109.8 / +216.5 | +29.7 / +17.6 | 0 | 0 | pass |
| `occ` | 2,107 | 265.4 | 18.8% | +119.2 / +163.6 | +20.6 / +10.0 | 0 | 0 | pass |
| `quiesce` | 3,651 | 417.2 | 49.7% | +21.7 / +90.9 | +25.4 / +16.9 | 0 | 0 | pass |
| `tester_io` | 1,436 | 181.4 | 10.0% | +797.8 / +901.1 | +36.4 / +18.2 | 0 | 0 | pass |
| `stimulus` | 7,931 | 1,046.9 | 20.3% | +15.7 / +112.2 | +29.6 / +17.9 | 0 | 0 | pass |
| `seq` | 9,676 | 1,431.8 | 24.1% | +8.4 / +108.2 | +38.8 / +11.2 | 0 | 0 | pass |
| `regs` | 21,980 | 2,433.2 | 22.5% | +30.3 / +165.9 | +43.6 / +12.7 | 0 | 0 | pass |
| `cmp` | 27,129 | 3,923.6 | 42.0% | +12.0 / +213.0 | +24.7 / +15.1 | 0 | 0 | pass |
| `slice` | 6,238 | 716.6 | 29.9% | +206.2 / +315.4 | +37.8 / +18.5 | 0 | 0 | pass |
| `collar` | 6,052 | 776.7 | 29.1% | +498.4 / +627.1 | +57.6 / +21.4 | 0 | 0 | pass |
| `slice_shared` | 6,205 | 714.9 | 29.8% | +199.2 / +311.9 | +32.5 / +13.9 | 0 | 0 | pass |
| `mbist` | 44,494 | | | +3.2 at WC after global route | | | | not finished |

## Known issues

Failing tests are listed in `dv/known_issues.txt` with their reasons, and `make test`
reports them without failing. Missing features, unmet targets and known weaknesses:

- `make pnr` has not passed on `mbist`, the memory BIST controller, on this version.
  Earlier runs stopped in clock-tree synthesis, or left global-route overflows and
  -85.5 ps of setup slack. The run on this version's RTL and constraints met setup after
  clock-tree synthesis and after global routing (+3.2 ps at WC, no overflow, 44,494
  cells with its hold buffers), but its detailed route, resumed once after the machine
  ran out of memory, still had 1,180 violations after ten passes of the router when
  these figures were collected. The version is therefore not marked as a release.
- The memory fail FIFO of the controller is 64 entries of 31 bits in flops with a 64-to-1
  read multiplexer, the largest single item of the controller. The platform's 64 x 64
  register-file macro behind `wkl_regfile_1r1w` would hold it, but `wkl_fifo` would need a
  head that reads ahead, and this has not been done.
- The specification gives no lower limit for `WATCHDOG_LIMIT` in an MBIST session. With
  a limit of 1 or 2 the watchdog fires in HOLD and the session ends aborted, and with 3
  or more it completes. `mbist_edge_abort_at_march` checks limits 1 to 24 against the
  specification's rules only: no session that reaches MARCH is ended by the watchdog.
- The specification does not say what becomes of the operations in flight to a collar
  whose power-on reset is asserted in mid-session. They can be lost, and
  `mbist_collar_power_on_reset_in_session` resets a collar only during a retention pause.
- The netlist simulations of `make gls` place RTL collars beside the block's netlist,
  because `make synth-collar` synthesizes the largest collar only and the harness needs
  five sizes. The Icarus reset check of each netlist ties the collar inputs idle, so a
  collar starts from unknown flops only alone, in `unit_collar_icarus`.
- The harness's only fault in a collar's spare words is a stuck-at on one of three bits
  of each word (a bit that moves with the partition and the spare, and the lowest and
  highest bits), forced on the collar's spare storage by the harness top, which names
  that storage inside the collar. There is no transition or coupling fault in a spare
  word.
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
- `.ci/run` of this version has not been measured on an idle two-core machine. The
  CI's two-core run of the previous version took 1,493 s, and this version adds 13
  tests. The `formal` test, which took 807 s in a loaded run of the previous version,
  now runs its proofs two at a time on smaller models (153 s in the `.ci/run` above).
- The thinnest setup margins after detailed routing are in `seq` (+8.4 ps, from the
  controller's chain busy to STATUS.START_ALLOWED) and `cmp` (+12.0 ps, from the
  fail FIFO's count through its empty decode to the status). The thinnest hold margins
  at the fast corner are in `occ` (+10.0 ps) and `seq` (+11.2 ps).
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
