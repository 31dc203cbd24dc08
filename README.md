# Wakatipu-LBIST

Version 1.2.0

Release 1.2.0 adds stored-pattern sessions, in both builds, to release 1.1.0.

Wakatipu-LBIST is a logic BIST and scan-compression subsystem for the PE array of an
edge inference accelerator. It drives 1,024 scan chains (16 identical PE clusters of 60
chains and a shared partition of 64), runs pseudo-random sessions in the field between
inference jobs, compacts each partition's response into its own 32-bit MISR, and
compares the 16 clusters against each other cycle by cycle so that a failing cluster is
named and fenced without stored expected data. A session quiesces the accelerator,
holds its SoC-facing signals in wrapper cells, and restores it with an ordered
functional reset. Memory BIST sessions test the accelerator's register files and
buffer banks through a collar beside each macro and repair failing words with spare
words in the field. Stored-pattern sessions apply compressed deterministic patterns that
an AXI4 read master fetches from system memory, in both builds.

There are two builds over one core (`wkl_lbist`):

- `wkl_lbist_insys` (file list `rtl/wkl_insys.f`) has the APB4 slave, the AXI4 read
  master of stored-pattern sessions, the session scheduler and the safety reporting.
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
   tester channels (hybrid) -> wkl_decomp ---------+ advance, sample
   AXI4 read <-> wkl_fetch ---^ | clear, inject, mask stream
      header, record and trailer checks to wkl_seq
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
  A collar whose power-on reset falls inside a session sits out the rest of it and
  answers that it is unrepairable, so that the reset neither invents fails nor lets the
  session pass with a lost repair.

- Stored-pattern sessions, in both builds: compressed patterns fetched from system
  memory by an AXI4 read master (INCR bursts of up to 16 beats that never cross 4 KB, up
  to 8 bursts in flight, each issued only with room for all its beats in a 128-word
  prefetch buffer, and the owed beats kept across a core reset by a drain stage on its
  own bus reset). The image carries a header that is checked against the locked
  registers before the quiesce request, fixed-stride records whose pattern number and
  CRC-16 check word over the mask words are tested before any of the record's response
  is unloaded, and a trailer with both goldens and a CRC-32 over the image. A period
  that finds no word is skipped whole, so a slow memory changes no signature. The
  response path, cross-cluster compare, vote, history and fence run as in LBIST, with
  the image's mask stream on top of the static masks and window table, an image error
  class with its own alarm, a skipped-period count, and a scheduler that runs a
  stored-pattern session every Nth session.

The stored-pattern ports of both builds are the AXI4 read address channel
(`lbist_axi_arvalid`, `lbist_axi_araddr` of `AXI_ADDR_WIDTH` bits, 40 by default,
`lbist_axi_arlen`, `lbist_axi_arsize`, `lbist_axi_arburst`, `lbist_axi_arid`,
`lbist_axi_arcache`, `lbist_axi_arprot`, `axi_lbist_arready`), the read data channel
(`axi_lbist_rvalid`, `axi_lbist_rdata` of 64 bits, `axi_lbist_rresp`, `axi_lbist_rlast`,
`axi_lbist_rid`, `lbist_axi_rready`) and the bus reset `rst_axi_n`, which goes with the
interconnect and never with `rst_core_n`. `lbist_soc_alarm` has six bits, the last for
the image class. The specification (`doc/interface.rst`) has every port of both builds.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, file lists `wkl_insys.f` and `wkl_hybrid.f` (and `wkl_mbist_collar.f` for the collar alone), bound checkers in `rtl/checkers/` |
| `sw/` | `wkl_lbist_regs.h`, the register header |
| `dv/` | the C++ Verilator harness (`tb/`, with APB, TAP, tester-channel and accelerator models, behavioural macros with fault hooks behind real collars in every partition, and a remote_bitbang server for OpenOCD), the transaction-level model (`model/`), top-level tests (`tests/`), unit tests (`unit/`), the reference PE cluster and its fault grading (`ref_cluster/`), fault attribution (`attrib/`) |
| `doc/` | specification (`interface.rst`), design notes, constant tables, design review, test plan, coverage, formal and mutant reports |
| `scripts/` | the table generator, the GF(2) checks, the cube encoder, the fault grading and the test and mutant runners |
| `syn/` | elaboration and reset-crossing checks, synthesis configuration and constraints |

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
| `make test` | GF(2) checks, the fetch unit's reset-crossing check on its netlist, unit tests, top-level tests of both builds (one of them through OpenOCD), the reference-cluster checks and an attribution sample, the formal proofs, the mutants (one test `mutants_NAME` for each test that the rows name) and the coverage report, ending with `N passed, N failed`. Every top-level test and Verilator unit test runs once, on the coverage build, and gives both its verdict and its coverage data |
| `make tables` | regenerates the constant tables and the encoded cube test cases |
| `make encode` | encodes 1,000 random cubes of 1,500 specified bits through the decompressor with galois, checks every cube against the packed elimination, and fails below the target or on a disagreement (outside CI, `ENCODE_JOBS` workers, about 23 CPU minutes) |
| `make mutants` | runs every row of the mutant table (deliberate test bugs, each applied to a copy) against its test |
| `make synth` | synthesizes both builds for ASAP7 and times them at 480 MHz before placement (outside CI); `make synth-collar` does the same for the collar alone at its largest parameters |
| `make pnr` | lays out the twelve layout units of the hybrid build and the collar on ASAP7 and checks each at the WC and BC corners, failing on any unrouted net, router DRC violation or negative slack (outside CI); `make pnr-UNIT` runs one unit |
| `make formal` | SymbiYosys proofs of the FIFO, quiesce handshake, clock controller, comparator push rules, the TAP crossing, the collar's repair rules and the fetch unit's drain stage and burst planning, two at a time (`FORMAL_JOBS`), longest first (also run by `make test`) |
| `make coverage` | line and branch coverage of the RTL of both builds over their top-level and unit tests (`make test` runs the same runs as its own tests, then only the report) |
| `make gls` | synthesizes the collar at the five sizes that the harness places (`make gls-collars`, with the recipe of `make synth-collar`) and both builds, one at a time, then runs `compare_one_fault`, `mbist_stuck_at` and `stored_smoke` of the harness on each build's netlist with the collar netlists in Verilator, and a reset check from unknown values on each build's netlist with the collar netlists in Icarus (outside CI: about 17 minutes on an idle machine, of which the collars take about 3, each build 3 to 8 and the Verilator build of each netlist 3 to 6). In Verilator the block and collar netlists sit in the harness top with behavioural macros, and their flops and clock gates use functional models of the three ASAP7 sequential cells in `dv/gls/`, because Verilator turns the library's flop tables into blocking updates in no fixed order. `dv/gls/wkl_gls_collar.sv` takes the collar's module name and places the netlist of the matching size. In Icarus every partition gets the harness's collars behind the register stages, with the accelerator side idle |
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
| stored-pattern sessions at a read latency of 1, 256 and 1,024 core cycles with one beat per core cycle, the 1,024 case with the acknowledge on the first cycle | no skipped period | none skipped, every signature as predicted | `make test` (`stored_latency_1`, `stored_latency_256`, `stored_latency_1024`, `stored_hybrid_latency_1024`) |
| the same at 4,000 cycles | signatures unchanged by skipped periods | periods skipped, signatures equal to the unstalled run's | `make test` (`stored_latency_4000`) |
| worst setup slack at the slow corner, 480 MHz, before placement | 0 or more | +516.0 ps in-system, +563.0 ps hybrid (+730.2 ps and +685.1 ps in release 1.1.0) | `make synth` (run by `make gls`) |
| worst hold slack at the fast corner, before clock-tree synthesis | 0 or more | -21.9 ps in both builds (not met before clock-tree synthesis; see the layout units below) | `make synth` (run by `make gls`) |
| cells and area after synthesis | | 107,040 cells, 16,103.8 um2 in-system; 109,732 cells, 16,538.9 um2 hybrid (96,198 and 100,857 cells in release 1.1.0 without stored-pattern sessions, 63,156 and 67,589 in release 1.0.1 without memory BIST) | `make synth` (run by `make gls`) |
| replicated stimulus and MBIST command output registers, the clock controller's scan-enable and PE clock-force output stages, and the quiesce unit's isolation and macro write-block copies, kept by synthesis | 17 of 17 each | 17 of 17 each in both builds | `make synth` (run by `make gls`) |
| RTL line and branch coverage of both builds, top-level and unit tests | at least 90% each | 100.0% of lines, 99.8% of branches | `make test` (`coverage`) |
| test-plan cover points hit | every one | 28 of 28 | `make coverage` |
| formal proofs (unbounded, at small sizes) | | 12 of 12 proved | `make formal` |
| mutants killed | every one, at most two waived | 60 of 62 live rows killed, M22 and M40 waived as equivalent by written arguments | `make test` (`mutants_NAME`), `make mutants` |
| ring generator and MISR polynomials primitive, 124 phase-shifter outputs distinct over a pass, no linear dependency of four or fewer outputs within 32 shift cycles, 124 distinct weight-3 compactor columns, and within each partition no column times x^t equal to another in the MISR for t from 1 to 16,384 (so no shifted copies) | | all hold | `make test` (`check_gf2`) |
| stuck-at coverage, 4,096 patterns on the reference cluster | at least 90% | 93.72% of 127,500 pin faults | `make fault-coverage` |
| launch-on-capture transition coverage, the same patterns | at least 75% | 82.67% of 127,500 pin faults | `make fault-coverage` |
| cubes of 1,500 specified bits that encode for 16 channels, 4 init cycles, solved by galois | at least 95% | 100.0% (1,000 of 1,000; the packed elimination agrees on 1,000 of 1,000) | `make encode` |
| detected faults attributed to the right cluster and interval | at least 98% | 100.00% (2,000 of a fixed random sample of 2,000 of the 119,489 detected faults) | `make attribution` |
| the same, faults first detected in intervals 0 to 3 | at least 98% | 12 of 12 | `make test` (`attrib_sample`) |
| block and collar netlists started from unknown values in Icarus, `rst_axi_n` released on its own and then asserted alone, every block output (the AXI4 read master and all six alarm bits included) and every collar's fail bit, chain output and macro enables known after reset, then one APB read | every output | all known and at their reset values in 176 samples (MBIST-active levels, command valid bits, collar fail bits, macro enables, `lbist_axi_arvalid` and `lbist_axi_rready` 0), and the read of `ID` completes in three cycles, both builds | `make gls` |
| synthesized netlist in the harness top with collar netlists passes `compare_one_fault`, a memory BIST session with repairs (`mbist_stuck_at`) and a stored-pattern session (`stored_smoke`) | pass | all three pass on both builds | `make gls` |
| collar at the harness's five sizes, slow corner, before placement | 0 or more | 477 to 3,553 cells, setup +574.1 ps or more | `make gls-collars` (run by `make gls`) |
| March C- over 4,096 words, one background and one pass | 40,960 core cycles | 40,960, checked cycle by cycle | `make test` (`unit_mbist`) |
| MBIST abort to the functional-safe state | within the specification's abort bound | exact drain checked at 0, 2 and 8 register stages | `make test` (`unit_mbist_k0`, `unit_mbist`, `unit_mbist_k8`, `mbist_abort_every_phase`, `mbist_stages_k0`, `mbist_stages_k8`) |
| collar alone at 4,096 words of 64 bits with 4 spares, slow corner, before placement | 0 or more | 4,866 cells, 694.6 um2, setup +598.5 ps | `make synth-collar` |

`.ci/run` on a clean clone of this release's RTL and tests (before the README's figures
were added) with an empty HOME (lint, elab and the 318 tests of `make test`), two tests
at a time (`TEST_JOBS=2`) on an eight-core machine beside three layout runs, took
1,699 s: 318 passed, 0 failed. Its longest tests were `attrib_sample` (192 s) and the two
full-size sessions (158 s and 161 s). The project's CI ran the previous version's
`.ci/run` in 859 s.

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
(`tester_io`), the memory BIST controller (`mbist`, at two register stages), the
pattern fetch unit with its prefetch buffer macro (`fetch`), and the memory collar alone at its largest parameters (`collar`, 4,096 words of 64 bits with
four spares). The slices take only the configuration fields that X-control reads, so
that their die edges hold no pin for the rest, and they space their pins three tracks
apart under a placement density cap of 0.40, so that the logic behind the pins does not
pack into a band along each edge. The controller's pins are spaced and its density
capped in the same way. The minimum delay of every block input includes the smallest
clock insertion delay measured among the layout units plus the fastest clock to output
(71 ps in all, with the figures and where they were measured in the constraints), since
the flop that drives it sits behind a clock tree too. Every one of the controller's 561
collar fail and chain inputs goes straight into a flop behind its own, later tree, so
its hold repair still needs about 75 ps on each and is allowed buffers up to half the
unit's instances (`syn/pnr/hold_buffers.tcl`). The clock controller has the same allowance, because each
of its 33 scan-enable and PE clock-force copies drives its port straight from its own
flop and needs hold delay against its partition's clock, which arrives after the clock
gate. Its run stopped in clock-tree synthesis at the default allowance.

Every unit below ran on the RTL and constraints of this release, on a loaded machine,
two cores each and six for `mbist`, whose route needs about 12 GB.

| unit | cells | area (um2) | utilisation | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted | result (`make pnr-UNIT`) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `tap` | 1,674 | 237.5 | 44.7% | +113.2 / +216.4 | +26.4 / +17.2 | 0 | 0 | pass |
| `occ` | 2,218 | 274.7 | 18.9% | +42.0 / +127.5 | +23.8 / +8.3 | 0 | 0 | pass |
| `quiesce` | 3,959 | 458.5 | 49.7% | +2.9 / +81.1 | +24.4 / +16.9 | 0 | 0 | pass |
| `tester_io` | 1,451 | 182.5 | 10.0% | +760.5 / +874.5 | +40.6 / +18.2 | 0 | 0 | pass |
| `stimulus` | 8,059 | 1,065.3 | 20.3% | +2.8 / +28.4 | +33.0 / +18.3 | 0 | 0 | pass |
| `seq` | 9,708 | 1,436.2 | 23.9% | +9.4 / +57.9 | +23.2 / +9.8 | 0 | 0 | pass |
| `regs` | 23,370 | 2,566.0 | 20.3% | +12.8 / +140.9 | +25.0 / +15.3 | 0 | 0 | pass |
| `cmp` | 27,337 | 3,946.0 | 42.4% | +21.0 / +213.9 | +25.5 / +18.2 | 0 | 0 | pass |
| `slice` | 6,074 | 708.3 | 29.2% | +194.0 / +306.9 | +32.6 / +17.6 | 0 | 0 | pass |
| `collar` | 5,634 | 761.7 | 27.6% | +392.7 / +588.2 | +37.0 / +18.2 | 0 | 0 | pass |
| `slice_shared` | 6,190 | 717.2 | 29.6% | +211.0 / +318.3 | +23.0 / +18.1 | 0 | 0 | pass |
| `mbist` | 43,047 | 5,346.0 | 49.7% | +23.3 / +247.9 | +28.4 / +16.5 | 0 | 0 | pass |
| `fetch` | 13,515 | 2,032.6 | 28.4% | +25.0 / +273.2 | +31.3 / +4.6 | 0 | 0 | pass |

## Known issues

Failing tests are listed in `dv/known_issues.txt` with their reasons, and `make test`
reports them without failing. Missing features, unmet targets and known weaknesses:

- The specification ties the edge that accepts a stored-pattern header to no port
  event, and says only that the data reads begin from the cycle after it. The block
  offers the first data address some edges later (five in the session of
  `quiesce_edge_stored`), so that test bounds the quiesce request edge Q of a
  stored-pattern session between the last header beat and the first data address
  instead of checking it exactly.
- The tests of an error response, a silent memory, a bus reset or an abort in a
  stored-pattern session check the result, classes, cause, bad address, counters, fence
  and fail log, but not the partial signatures, because the model cannot tell at which
  beat the memory's timing stops the session. The abort around an address handshake
  (design review P-05) is swept around three handshakes only.
- The specification says that bits 63 to 32 of the trailer's CRC word are 0 but not what
  happens when they are not. The fetch unit counts a nonzero value as a CRC mismatch, and
  no test sets one.
- One branch of `wkl_fetch_issue.sv` (a clamp that an accepted header cannot reach) is
  not covered and not waived.
- The memory BIST controller (`mbist`) still carries 8,672 hold buffers in its layout,
  inserted at clock-tree synthesis on its 561 collar fail and chain inputs. The input
  minimum delay includes the smallest clock insertion delay measured among the layout
  units (38.9 ps, in `tester_io`), but the controller's own clock tree reaches its flops
  91 to 100 ps after the clock pin at the fast corner, so each of those inputs still
  needs about 75 ps of delay.
- The memory fail FIFO of the controller is 64 entries of 31 bits in flops with a 64-to-1
  read multiplexer, the largest single item of the controller. The platform's 64 x 64
  register-file macro behind `wkl_regfile_1r1w` would hold it, but `wkl_fifo` would need a
  head that reads ahead, and this has not been done.
- The netlist simulations of `make gls` have no spare-word fault hooks, because a collar
  netlist has no spare array for the harness to force, so no spare fault is tested on
  gates. Collar netlists exist only for the harness's five parameter sets, and the
  Icarus reset check covers an idle accelerator side at the default stage count only.
- A collar power-on reset that lands after the collar has answered the first status
  query of COLLECT acts like a reset after the session: the outcome stands and the
  repair is lost, as the specification says. No test places a reset between that query
  and the last answer, whose answers already in the collar's pipeline are dropped.
- The harness's only fault in a collar's spare words is a stuck-at on one of three bits
  of each word (a bit that moves with the partition and the spare, and the lowest and
  highest bits), forced on the collar's spare storage by the harness top, which names
  that storage inside the collar. There is no transition or coupling fault in a spare
  word.
- The collar proofs run at depths of 2 and 3 with two spares, and at depth 2 with three
  spares (`collar_three_spares`), the smallest size at which a new spare can share its
  address with an older one. Four spares are covered by the unit tests only. In the
  proofs a reset ends the session, so a collar that sits out after its own power-on
  reset is covered by the unit and top-level tests only.
- The top-level memory BIST tests in `make test` run at two register stages, except
  `mbist_stages_round_trip` and `mbist_stages_abort_phases`, which run at 0 and 8 only
  (`mbist_stages_k0` and `mbist_stages_k8`, on in-system harnesses of their own without
  coverage counters). Stage counts 0 and 8 are also checked by `unit_mbist_k0`,
  `unit_mbist_k8`, `unit_memories_k0` and `unit_memories_k8`, and the hybrid build at 0
  and 8 by `mbist_hybrid_stages_k0` and `mbist_hybrid_stages_k8` (a TAP-started session
  aborted in MARCH, and the drain). The other top-level abort, chain and reset tests
  were run at 0 and 8 by hand only.
- The thinnest setup margins after detailed routing among the passing units are in
  `stimulus` (+2.8 ps) and `quiesce` (+2.9 ps). The thinnest hold margins at the fast
  corner are in `fetch` (+4.6 ps) and `occ` (+8.3 ps).
- The reset-crossing check (`reset_crossing`) finds the drain stage and the two
  synchronizers of the fetch unit by their instance names, elaborates the fetch unit
  alone, and counts the drain stage's flops without reset (the registered beat and the
  take acknowledge) as part of the drain stage, which the core reads after one cycle to
  settle rather than through a two-flop synchronizer.
- The fetch unit's late start, abort and clear inputs from the sequencer also drive the
  enables of its cause, bad-address and abort flops. `make pnr-fetch` meets them.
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
