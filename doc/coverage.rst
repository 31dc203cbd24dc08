Code coverage
=============

We measure line and branch coverage of the RTL in ``rtl/`` with Verilator's own
counters and merge the runs with ``verilator_coverage``. The checkers in
``rtl/checkers/`` and everything in ``dv/`` are left out of the figures. The target is
90% of the lines and 90% of the branches, as the customer requirements set it under
"Verification and sign-off".

How it is measured
------------------

``make coverage`` builds the top-level harness a second time in ``build/coverage/``
with ``--coverage-line --coverage-user`` and the same assertion and random-reset
options as ``make test``. Verilator places a line point on every procedural block and
a branch point on each arm of every ``if`` and ``?:``, including the ``?:`` of
continuous assignments. A line is a source line inside a block that has a point, and
it is hit when its block ran at least once. A file with only instances and plain
assignments has no points at all (``wkl_lbist.sv``, ``wkl_lbist_insys.sv`` and the
two packages), and the report lists it as such. Functions declared in a package carry
no points either, so the lines of ``popcount16`` are not counted.

The harness has no coverage dump of its own, so the coverage build adds a small
module, bound into ``wkl_lbist_insys``, whose ``final`` block calls a DPI-C function
that writes the counters of its model. The harness calls ``final()`` before it
destroys the model, and a test that builds several harnesses in turn writes one file
for each.

Every top-level test runs with seed 1 and writes its own ``coverage.dat``. The
Verilator unit tests are rebuilt in ``build/coverage/unit/`` through their own make
rules with the coverage options added, and write theirs too. Up to three runs go at
once. The runs are then merged, and a source point counts as hit if any run hit it in
any parameterized copy of its module. This matters for ``wkl_regs``, whose TAP path
exists only with ``HYBRID`` set and so is reached by ``unit_regs_hybrid`` alone.

The target prints a table of every RTL file and the total, then ``PASS coverage``
when both totals reach 90% and ``FAIL coverage`` with both figures otherwise. It then
prints the cover points and passes or fails them on their own line. A run
that fails or times out (900 s), a run that writes no data, or a file with always
blocks and no data also fails the target. It is not part of ``make test``.

The following runs are left out, each for the reason given.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - run
     - reason
   * - ``session_full_settle8``, ``session_full_settle20``
     - They take most of the test time and run the same code as the shorter sessions
       at a larger size, so they add no line or branch.
   * - ``lbist_checker``
     - It simulates the port-level checker on its own, without the RTL.
   * - ``model_cycle_reference``, ``chain_model``
     - They check the reference model and the harness chains and build no RTL.
   * - the Icarus unit tests
     - Icarus has no coverage counters. The same testbenches run under Verilator.

Results
-------

Measured by ``make coverage`` on the RTL as committed with this page.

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
     - 147
     - 147
     - 100.0
     - 74
     - 74
     - 100.0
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
     - 52
     - 52
     - 100.0
     - 28
     - 28
     - 100.0
   * - ``wkl_regfile_1r1w.sv``
     - 6
     - 6
     - 100.0
     - 4
     - 4
     - 100.0
   * - ``wkl_regs.sv``
     - 133
     - 133
     - 100.0
     - 36
     - 36
     - 100.0
   * - ``wkl_report.sv``
     - 59
     - 59
     - 100.0
     - 24
     - 24
     - 100.0
   * - ``wkl_reset_sync.sv``
     - 5
     - 5
     - 100.0
     - 2
     - 2
     - 100.0
   * - ``wkl_seq.sv``
     - 237
     - 237
     - 100.0
     - 76
     - 75
     - 98.7
   * - ``wkl_seq_history.sv``
     - 63
     - 63
     - 100.0
     - 30
     - 30
     - 100.0
   * - ``wkl_sync.sv``
     - 5
     - 5
     - 100.0
     - 2
     - 2
     - 100.0
   * - ``wkl_xctl.sv``
     - 33
     - 33
     - 100.0
     - 10
     - 10
     - 100.0
   * - total
     - 1,019
     - 1,019
     - 100.0
     - 436
     - 435
     - 99.8

The top-level tests alone reach 1,015 of the 1,019 lines (99.6%) and 430 of the 436
branches (98.6%). The report keeps that figure next to the merged one in
``build/coverage/report_top_only.txt``.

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
     - 78
     - hit
   * - ``abort_check_c``
     - 76
     - hit
   * - ``abort_hold_c``
     - 10
     - hit
   * - ``abort_quiesce_c``
     - 31
     - hit
   * - ``abort_shift_c``
     - 146
     - hit
   * - ``abort_switch_c``
     - 29
     - hit
   * - ``apb_error_c``
     - 969
     - hit
   * - ``capture_disabled_partition_c``
     - 200
     - hit
   * - ``core_reset_in_session_c``
     - 300
     - hit
   * - ``launch_capture_pair_c``
     - 13,319
     - hit
   * - ``macro_hold_c``
     - 90,841
     - hit
   * - ``pe_force_in_window_c``
     - 941
     - hit
   * - ``quiesce_timeout_c``
     - 1
     - hit
   * - ``reset_release_order_c``
     - 395,242
     - hit
   * - ``scheduler_start_c``
     - 15
     - hit
   * - ``shift_length_max_c``
     - 13
     - hit
   * - ``shift_length_min_c``
     - 8,321
     - hit
   * - ``single_pulse_capture_c``
     - 1,297
     - hit
   * - ``window_settle_max_c``
     - 448
     - hit
   * - ``window_settle_min_c``
     - 8,441
     - hit

``quiesce_timeout_c`` is hit only once over all runs, so it is the point most easily
lost when a test changes. ``reset_release_order_c`` stays true from
the last release until the next reset assertion, which is why its count is large.

Exclusions
----------

The waivers are ``coverage_off`` lines in ``dv/coverage/coverage_waivers.vlt``, passed
to every coverage build. They name line ranges, so an edit above a range must move it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - lines
     - reason
   * - ``wkl_regs.sv`` 42 to 44
     - ``word_at`` is a constant function that turns the byte offsets of the register
       map into word addresses. It runs only at elaboration.
   * - ``wkl_seq.sv`` 376
     - The ``default`` arm of the phase case. ``phase_q`` only ever takes the ten
       named phases, and the arm covers the six unused codes of its 4-bit field.

Gaps
----

One branch is never reached. In ``wkl_seq.sv`` (line 228) the watchdog counter holds
at all ones instead of counting. That needs 1,048,575 cycles in one phase with no
phase change or pass end between them and the watchdog limit at 0 (off). In QUIESCE
the quiesce timeout, whose largest value is about the same count, ends the wait first,
and the other phases of every test are far shorter. The branch may be unreachable, but
we have not shown that, so it stays a gap rather than a waiver.

The table lists every point that the top-level tests miss, with the unit test that
reaches it and a top-level test that would.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - point
     - reached by
     - top-level test that would reach it
   * - ``wkl_regs.sv`` 159 to 163, the TAP request path
     - ``unit_regs_hybrid``
     - none until the hybrid build exists
   * - ``wkl_prpg.sv`` 47, the decompressor clear
     - ``unit_datapath``
     - none until the hybrid build exists
   * - ``wkl_cmp.sv`` 237, the dropped-entry count held at its maximum
     - ``unit_cmp``
     - a faulty session that drops more than 65,535 fail entries
   * - ``wkl_occ.sv`` 63, a settle field of 0
     - ``unit_occ``
     - none, because the register stores 0 as the minimum settle
   * - ``wkl_seq.sv`` 541, the load pattern shown at its maximum
     - ``unit_seq``
     - a session at the largest pattern count, with short chains to keep it quick
   * - ``wkl_seq.sv`` 228, the watchdog counter held
     - none
     - none known, as described above

Line and branch figures say nothing about expressions, toggles or state transitions.
Verilator's expression, toggle and FSM coverage were not run.

Running
-------

.. code-block:: sh

   make coverage

From a clean build folder the run takes about seven minutes on three cores, and
about four once the harness and unit builds are current. The merged data is ``build/coverage/merged.dat``, the lcov file
``build/coverage/coverage.info``, the table ``build/coverage/report.txt``, and
``build/coverage/annotated/`` holds every source with its counts. Each run's log is in
``build/coverage/logs/``.
