Code coverage
=============

We measure line and branch coverage of the RTL in ``rtl/`` with Verilator's own
counters, over both builds, and merge the runs with ``verilator_coverage``. The
checkers in ``rtl/checkers/`` and everything in ``dv/`` are left out of the figures.
The target is 90% of the lines and 90% of the branches, as the customer requirements
set it under "Verification and sign-off".

How it is measured
------------------

``make coverage`` builds both top-level harnesses in ``build/coverage/``, ``wkl_tb``
around ``wkl_lbist_insys`` and ``wkl_tb_hybrid`` around ``wkl_lbist_hybrid``, with
``--coverage-line --coverage-user`` and the same assertion and random-reset options as
the plain harness binaries of ``dv/tests.mk``. Their slow code, which sets up the coverage
points once at start-up, is compiled without optimization. Verilator places a line point on
every procedural block and a branch point on each arm of every ``if`` and ``?:``,
including the ``?:`` of continuous assignments. A line is a source line inside a block that has a point, and
it is hit when its block ran at least once. A file with only instances and plain
assignments has no points at all (``wkl_lbist.sv``, the two tops and the two
packages), and the report lists it as such. Functions declared in a package carry
no points either, so the lines of ``popcount16`` are not counted.

The harness has no coverage dump of its own, so the coverage build adds a small
module, bound into the top of each build (``WKL_COVERAGE_HYBRID`` picks the hybrid
one), whose ``final`` block calls a DPI-C function that writes the counters of its
model. The harness calls ``final()`` before it destroys the model, and a test that
builds several harnesses in turn writes one file for each.

Every top-level test of either build runs with seed 1 and writes its data into a
folder of its own under ``build/coverage/data/``. The Verilator unit tests, among them
``unit_decomp`` and ``unit_tap_cdc`` for the hybrid-only units, are built in
``build/coverage/unit/`` through their own make rules with the coverage options added,
and write theirs too. The two harnesses are built at the same time
(``COV_BUILD_JOBS``, 2), and then up to four runs go at once (``COV_JOBS``), unit runs
first because their builds are the longest. The runs are then merged, and a source
point counts as hit if any run hit it in any parameterized copy of its module. So the
hybrid-only units count with the rest, and a unit such as ``wkl_regs``, which has more
code with ``HYBRID`` set, is counted once over both builds.

``make test`` runs each of these tests only once. It builds the two coverage
harnesses instead of the plain ones, and runs every top-level test and every counted
unit test through the same rule as ``make coverage`` (as ``ci-NAME``), so the one run
gives both the test's verdict and its data. The harness tests of the skipped list below
run on the coverage harness as well, and their data is not merged. The test
``coverage`` comes after every other test has ended and only merges and reports.

A test in ``dv/known_issues.txt`` still runs. Its failure does not fail the target,
and the report lists it under its verdict. Its data is merged when the run ended by
itself with its result line, because the lines it ran before the failure did run. A
listed test that times out, crashes or is stopped by the time-out of ``make test`` has
its data dropped, because such a run writes none or only part of it. Any other failed
run fails the target.

The target prints a table of every RTL file and the total, the missed lines and the
lines of the missed branches of every file, then ``PASS coverage`` when both totals
reach 90% and ``FAIL coverage`` with both figures otherwise. It then prints the cover
points and passes or fails them on their own line. A run that fails or times out
(900 s) and is not a known issue, a passing run that writes no data, a file of either
build with always blocks and no data, or a waiver whose line has moved (see
`Exclusions`_) also fails the target. ``make test`` runs it as the test
``coverage``.

The following runs are left out, each for the reason given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - run
     - reason
   * - ``lbist_checker``
     - It simulates the port-level checker on its own, without the RTL.
   * - ``model_cycle_reference``, ``chain_model``, ``comp_model_reference``
     - They check the reference models and the harness chains and build no RTL.
   * - ``ref_cluster_netlist``, ``ref_cluster_function``
     - They build only the reference PE cluster in ``dv/ref_cluster/``.
   * - ``attrib_sample``
     - It runs short sessions around the reference cluster netlist in a harness of
       its own, which has no coverage writer, and the session tests run the same RTL.
   * - the Icarus unit tests
     - Icarus has no coverage counters. The same testbenches run under Verilator.

Results
-------

Measured by ``make coverage`` over 49 in-system and 29 hybrid top-level runs and 23
unit runs, before the two full-size sessions were counted. Every run passed, and no test
was on the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - file
     - lines
     - hit
     - line %
     - branches
     - hit
     - branch %
   * - ``wkl_apb.sv``
     - 23
     - 23
     - 100.0
     - 8
     - 8
     - 100.0
   * - ``wkl_clock_gate.sv``
     - 3
     - 3
     - 100.0
     - 2
     - 2
     - 100.0
   * - ``wkl_cmp.sv``
     - 97
     - 97
     - 100.0
     - 50
     - 50
     - 100.0
   * - ``wkl_cmp_vote.sv``
     - 59
     - 59
     - 100.0
     - 42
     - 42
     - 100.0
   * - ``wkl_compactor.sv``
     - 23
     - 23
     - 100.0
     - 8
     - 8
     - 100.0
   * - ``wkl_decomp.sv``
     - 62
     - 62
     - 100.0
     - 24
     - 24
     - 100.0
   * - ``wkl_fifo.sv``
     - 18
     - 18
     - 100.0
     - 16
     - 16
     - 100.0
   * - ``wkl_misr.sv``
     - 10
     - 10
     - 100.0
     - 6
     - 6
     - 100.0
   * - ``wkl_occ.sv``
     - 217
     - 216
     - 99.5
     - 104
     - 103
     - 99.0
   * - ``wkl_phase_shifter.sv``
     - 33
     - 33
     - 100.0
     - 12
     - 12
     - 100.0
   * - ``wkl_prpg.sv``
     - 13
     - 13
     - 100.0
     - 6
     - 6
     - 100.0
   * - ``wkl_quiesce.sv``
     - 63
     - 63
     - 100.0
     - 32
     - 32
     - 100.0
   * - ``wkl_regfile_1r1w.sv``
     - 6
     - 6
     - 100.0
     - 4
     - 4
     - 100.0
   * - ``wkl_regs.sv``
     - 170
     - 170
     - 100.0
     - 52
     - 52
     - 100.0
   * - ``wkl_regs_copies.sv``
     - 31
     - 31
     - 100.0
     - 10
     - 10
     - 100.0
   * - ``wkl_report.sv``
     - 62
     - 62
     - 100.0
     - 26
     - 26
     - 100.0
   * - ``wkl_reset_sync.sv``
     - 5
     - 5
     - 100.0
     - 2
     - 2
     - 100.0
   * - ``wkl_seq.sv``
     - 252
     - 252
     - 100.0
     - 82
     - 81
     - 98.8
   * - ``wkl_seq_history.sv``
     - 71
     - 71
     - 100.0
     - 32
     - 32
     - 100.0
   * - ``wkl_sync.sv``
     - 5
     - 5
     - 100.0
     - 2
     - 2
     - 100.0
   * - ``wkl_tap.sv``
     - 78
     - 78
     - 100.0
     - 46
     - 45
     - 97.8
   * - ``wkl_tap_cdc.sv``
     - 122
     - 122
     - 100.0
     - 38
     - 38
     - 100.0
   * - ``wkl_tester_io.sv``
     - 53
     - 53
     - 100.0
     - 16
     - 16
     - 100.0
   * - ``wkl_xctl.sv``
     - 52
     - 52
     - 100.0
     - 14
     - 14
     - 100.0
   * - total
     - 1,528
     - 1,527
     - 99.9
     - 634
     - 631
     - 99.5

The top-level tests of both builds alone reach 1,527 of the 1,528 lines (99.9%) and
627 of the 634 branches (98.9%). The report keeps that figure next to the merged one in
``build/coverage/report_top_only.txt``.

Stored-pattern sessions
~~~~~~~~~~~~~~~~~~~~~~~

A whole ``make coverage`` run takes well over an hour on a loaded machine, so the fetch
unit and the units that stored-pattern sessions changed were measured on a reduced run
of the same harness and targets. It ran the 20 in-system stored-pattern tests (every one
but ``stored_model_reference``, which builds no RTL), the 4 hybrid ones, and the unit
tests ``unit_fetch``, ``unit_fetch_a32``, ``unit_seq``, ``unit_occ``, ``unit_decomp``,
``unit_regs``, ``unit_quiesce`` and ``unit_datapath``, each through its
``coverage-top-NAME``, ``coverage-hybrid-NAME`` or ``coverage-unit-NAME`` target, and
merged them with ``make coverage-report``. All 32 runs passed. The LBIST, MBIST and
tester tests were left out, so the figures of the changed units are lower bounds and the
total of the design is not given.

.. list-table::
   :header-rows: 1
   :widths: 34 11 11 11 11 11 11

   * - file
     - lines
     - hit
     - line %
     - branches
     - hit
     - branch %
   * - ``wkl_fetch.sv``
     - 247
     - 247
     - 100.0
     - 82
     - 82
     - 100.0
   * - ``wkl_fetch_check.sv``
     - 256
     - 256
     - 100.0
     - 52
     - 52
     - 100.0
   * - ``wkl_fetch_drain.sv``
     - 54
     - 54
     - 100.0
     - 18
     - 18
     - 100.0
   * - ``wkl_fetch_issue.sv``
     - 75
     - 75
     - 100.0
     - 28
     - 27
     - 96.4
   * - ``wkl_seq.sv``
     - 261
     - 261
     - 100.0
     - 106
     - 105
     - 99.1
   * - ``wkl_occ.sv``
     - 242
     - 242
     - 100.0
     - 120
     - 119
     - 99.2
   * - ``wkl_decomp.sv``
     - 68
     - 68
     - 100.0
     - 28
     - 28
     - 100.0
   * - ``wkl_regs.sv``
     - 114
     - 114
     - 100.0
     - 34
     - 34
     - 100.0
   * - ``wkl_regs_image.sv``
     - 48
     - 46
     - 95.8
     - 10
     - 10
     - 100.0
   * - ``wkl_report.sv``
     - 107
     - 107
     - 100.0
     - 52
     - 52
     - 100.0
   * - ``wkl_xctl.sv``
     - 48
     - 48
     - 100.0
     - 10
     - 10
     - 100.0
   * - ``wkl_quiesce.sv``
     - 74
     - 74
     - 100.0
     - 36
     - 36
     - 100.0

Every line of the four fetch files is hit. The one missed branch is the clamp at line 166
of ``wkl_fetch_issue.sv``, which sets the words left to issue to 0 when the image
would end before the words already issued. The limit arrives once, when the header is
accepted, and by then at most the 16 header words have been issued. An accepted header
describes at least 22 words (N + 1 >= 2 records of a stride of at least 2 words, after
the header and before the 2 trailer words), so the subtraction never goes below zero and
the arm can't be reached. No waiver has been added for it. The other misses of this run
were ``wkl_regs_image.sv`` 42 and 43, a constant function ``word_at`` that runs only at
elaboration, and two branches that the left-out runs may reach (``wkl_occ.sv`` 434 and ``wkl_seq.sv`` 341,
the watchdog counter held at all ones). The function has since been replaced by the plain
expressions that ``wkl_regs_config`` uses for its addresses, so those two lines are gone.
The table row of ``wkl_regs_image.sv`` is from the run before that change.

The eight cover points of stored-pattern sessions were all hit in this run: a skipped
period (7,644 increments of ``SKIP_PERIODS``), a header refusal (19), a record check
abort (8), a CRC mismatch (3), an error response accepted (6) and its abort (6), FILL
ended by a full buffer (51) and by the end of the image (78). The other 20 points need
the LBIST tests, which this run left out.

Cover points
------------

The test plan's cover points (section "Cover points" of the top-level test plan) are
cover properties, and ``--coverage-user`` counts each one in the merged data. The report
lists every point with its hit count and ``hit`` or ``missed`` in
``build/coverage/cover_points.txt``, and the target fails when any point is missed or
when the merged data holds no cover point at all. The figures come from the top-level
tests, since no unit test builds ``wkl_lbist``. The watchdog and parity aborts are not
visible at the ports and are not counted as aborts by phase.

All 20 cover points were hit, and none was missed. The counts are cycles or events
summed over the runs, so they show only that a point was reached.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - cover point
     - hits
     - status
   * - ``abort_capture_c``
     - 103
     - hit
   * - ``abort_check_c``
     - 76
     - hit
   * - ``abort_hold_c``
     - 13
     - hit
   * - ``abort_quiesce_c``
     - 38
     - hit
   * - ``abort_shift_c``
     - 160
     - hit
   * - ``abort_switch_c``
     - 36
     - hit
   * - ``apb_error_c``
     - 1,207
     - hit
   * - ``capture_disabled_partition_c``
     - 206
     - hit
   * - ``core_reset_in_session_c``
     - 349
     - hit
   * - ``launch_capture_pair_c``
     - 15,277
     - hit
   * - ``macro_hold_c``
     - 110,384
     - hit
   * - ``pe_force_in_window_c``
     - 941
     - hit
   * - ``quiesce_timeout_c``
     - 1
     - hit
   * - ``reset_release_order_c``
     - 1,272,703
     - hit
   * - ``scheduler_start_c``
     - 101
     - hit
   * - ``shift_length_max_c``
     - 19
     - hit
   * - ``shift_length_min_c``
     - 8,321
     - hit
   * - ``single_pulse_capture_c``
     - 1,319
     - hit
   * - ``window_settle_max_c``
     - 454
     - hit
   * - ``window_settle_min_c``
     - 8,447
     - hit

``quiesce_timeout_c`` is hit only once over all runs, so it is the point most easily
lost when a test changes. ``reset_release_order_c`` stays true from
the last release until the next reset assertion, which is why its count is large.

Exclusions
----------

The waivers are ``coverage_off`` lines in ``dv/coverage/coverage_waivers.vlt``, passed
to every coverage build. They name line ranges, so an edit above a range must move it.
To catch a range that was not moved, a comment ``// at N:`` above each waiver holds the
text of line N, and the report fails the target when the source line differs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - lines
     - reason
   * - ``wkl_regs.sv`` 88 to 90
     - ``word_at`` is a constant function that turns the byte offsets of the register
       map into word addresses. It runs only at elaboration.
   * - ``wkl_seq.sv`` 485
     - The ``default`` arm of the phase case. ``phase_q`` never holds COLLECT or
       COMMIT, which only the shown phase of a memory BIST session takes, and the arm
       covers those two codes of its 4-bit field.
   * - ``wkl_tap.sv`` 64
     - The ``default`` arm of the TAP state case. The sixteen states of IEEE 1149.1
       fill the 4-bit state code, so no value is left for it.

Gaps
----

The report lists every missed line and branch. One line and three branches are missed
by every run.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - point
     - why it is missed
     - test that would reach it
   * - ``wkl_occ.sv`` 89 and 90, ``MASK_ENTRIES`` above its maximum of 4
     - ``comp_config_regs`` reads the saturated value back, and
       ``comp_model_reference`` runs such settings in the model only, so no
       compressed session runs with a saturated field.
     - a compressed session with ``MASK_ENTRIES`` written above 4
   * - ``wkl_seq.sv`` 267, the watchdog counter held at all ones
     - It needs 1,048,575 cycles in one phase with the watchdog limit at 0 (off). In
       QUIESCE the quiesce timeout, whose largest value is about the same count, ends
       the wait first, and the other phases of every test are far shorter.
     - none known. The branch may be unreachable, but we have not shown that, so it
       stays a gap rather than a waiver.
   * - ``wkl_tap.sv`` 62, Exit2-IR with TMS low
     - No test pauses an IR scan and then resumes shifting, so Exit2-IR never goes
       back to Shift-IR.
     - an IR scan paused in Pause-IR and resumed, in ``tap_idcode_bypass``

Four more branches are reached by unit tests alone.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - point
     - reached by
     - top-level test that would reach it
   * - ``wkl_cmp.sv`` 240, the dropped-entry count held at its maximum
     - ``unit_cmp``
     - a faulty session that drops more than 65,535 fail entries
   * - ``wkl_occ.sv`` 85, a settle field of 0
     - ``unit_occ``
     - none, because the register stores 0 as the minimum settle
   * - ``wkl_regs.sv`` 700, ``CHAN_CLUSTER_ENABLE`` read as 0 in the in-system build
     - ``unit_regs``
     - a read of the hybrid-only offsets in ``regs_map``
   * - ``wkl_seq.sv`` 604, the load pattern shown at its maximum
     - ``unit_seq``
     - a session at the largest pattern count, with short chains to keep it quick

Line and branch figures say nothing about expressions, toggles or state transitions.
Verilator's expression, toggle and FSM coverage were not run.

Running
-------

.. code-block:: sh

   make coverage

The merged data is ``build/coverage/merged.dat``, the lcov file
``build/coverage/coverage.info``, the table ``build/coverage/report.txt``, the missed
points ``build/coverage/missed.txt``, and ``build/coverage/annotated/`` holds every
source with its counts. Each run's log and verdict are in ``build/coverage/logs/``.

Within ``make test`` the runs are spread over the test pool with the other tests, and
the test ``coverage`` only merges and reports. The unit tests are compiled without C++
optimization, because their simulations take seconds, except ``unit_tap_cdc`` and
``unit_tap_cdc_seed9``, which simulate for over a minute and are compiled at -O1. ``make coverage`` on its own has
not been timed since the two full-size sessions joined it, and in the two-core run of
``.ci/run`` that the README gives, each of them took about five minutes on the coverage
harness.
