Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through it and reported the faults they could show. A second
reading of the plan added cases R2-1 to R2-5. Each row gives the failing case, its
severity, the fix now in the specification, and the test or run that covers it. Test
names refer to the top-level tests (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-01
     - The shared partition's per-cluster flops hold different PRPG bits, so clusters
       capture different inputs and good clusters split in the comparator from
       pattern 0.
     - high
     - Per-partition input isolation (``lbist_part_iso``). Every cluster input from
       outside passes through an isolation cell on the cluster's own chains, driven
       from its scan value during a session.
     - ``compare_isolation``
   * - DR-02
     - With a rotated channel compactor, a cluster-class X reaches all 16 tester
       channels and every cluster MISR.
     - high
     - Channel j is the XOR of compactor bit j over the partitions, with disjoint
       weight-3 columns for the cluster class and the shared partition. Compressed
       mode holds the MISRs, comparator, vote and fence off.
     - Hybrid build, not yet built. The column property is checked by
       ``check_gf2.py`` in ``make test``.
   * - DR-03
     - Sampling scan-out after the pulse never observes cell 0, and mask windows are
       one cycle off.
     - medium
     - Scan-out is sampled one core cycle before each shift pulse, so shift cycle k
       observes cell k.
     - ``chain_first_last_cell``, ``chain_x_cell0_window``
   * - DR-04
     - One interval counter cannot time both the reseed (load side) and the snapshot
       (unload side) when R is 1.
     - medium
     - The snapshot is triggered by the response tag and the reseed by the load-side
       pass count.
     - ``session_reseed_attribution``
   * - DR-05
     - The accelerator resumes with its scan state destroyed and its macros
       overwritten by random write enables.
     - medium
     - The specification states what a session destroys. Macro writes are blocked from
       HOLD to the end of RESTORE, and the done interrupt tells the driver to reload.
     - Port checker: macro write block high at every shift and capture pulse.
   * - DR-06
     - A core reset alone in mid-session leaves partitions in scan state.
     - high
     - ``rst_core_n`` also resets the accelerator (integration rule), and every
       partition-facing output resets to its functional value.
     - ``reset_every_phase``, ``reset_mid_transfer``
   * - DR-07
     - An abort before the clock switch leaves the wrappers engaged or meets a stale
       acknowledge.
     - high
     - Undo in reverse order, stay busy until the acknowledge falls, and raise a new
       request only while it is low.
     - ``abort_quiesce``, ``abort_every_cycle``, ``review_abort_slow_quiesce``
   * - DR-08
     - Unmasked X in compressed mode reaches the MISRs and comparator, and the final
       unload has no mask cycles.
     - high
     - As DR-02, plus a mask-only frame before the final unload.
     - Hybrid build, not yet built.
   * - DR-09
     - Without a majority, the vote and the golden check compare nothing, and a faulty
       cluster among two is never fenced.
     - medium
     - Every enabled cluster's final signature is checked against the golden value.
       No-majority history entries are flagged. A start with the golden check off and
       fewer than three clusters is refused.
     - ``compare_two_clusters``, ``compare_split_8_8``
   * - DR-10
     - Abort sources treated as events let a start slip through after lock loss or
       with a standing parity error.
     - medium
     - The pin, a low ``pll_lock`` and a parity error are levels that refuse a start and
       abort a session. An abort wins over a start in the same cycle.
     - ``start_refused``, ``abort_pin``, ``abort_pll_lock``, ``abort_parity``
   * - DR-11
     - Cubes drawn over the 1,024 port chains clash on shared cluster cells and almost
       never encode.
     - high
     - Cubes are defined over the 31,744 distinct stimulus cells.
     - Hybrid build, not yet built.
   * - DR-12
     - Behavioural good clusters beside one netlist cluster disagree at pattern 0.
     - high
     - Record the fault-free netlist captures and replay them for the good clusters.
     - Reference cluster, not yet built.
   * - DR-13
     - Full-length fault sessions do not fit in CI.
     - medium
     - Fault runs stop after the vote of the first failing interval, and CI runs a
       fixed-seed sample.
     - Reference cluster, not yet built.
   * - DR-14
     - At settle 22 a 4,096-pattern session exceeds 4,400,000 cycles.
     - medium
     - Settle is saturated to 20, and the abort bound is computed at that value.
     - ``session_full_settle20``, ``abort_every_cycle_single_pulse``, ``session_clock_options``
   * - DR-15
     - 1,024 chains cannot have distinct weight-3 columns on 16 outputs.
     - medium
     - Columns are distinct over the 124 stimulus-distinct chains.
     - ``check_gf2.py`` in ``make test``.
   * - R2-1
     - A mapped-out cluster with a stuck output still drives the shared partition's
       inputs, so the shared signature fails in every later session.
     - medium
     - Shared-partition inputs from clusters also pass through isolation cells on the
       shared chains, and ``lbist_part_iso`` covers all 17 partitions.
     - ``review_shared_isolation``
   * - R2-2
     - Tester channels XOR all 16 clusters, so a defect common to every cluster
       cancels and escapes the screen.
     - high
     - A channel cluster-enable register, and patterns applied with an odd number of
       clusters enabled.
     - Hybrid build, not yet built. The rule is in the specification.
   * - R2-3
     - A short core reset during a TAP access clears the acknowledge before TCK sees
       it, and the core executes the still-high request a second time.
     - high
     - After a core reset the core ignores a TAP request until it has been seen low,
       and the TCK side completes the pending access with a reset status.
     - Hybrid build, not yet built. The rule is in the specification.
   * - R2-4
     - An abort while waiting for a slow acknowledge cannot withdraw the request, so
       the 512-cycle abort bound fails.
     - high
     - An abort withdraws the request at once, and the accelerator must drop its
       acknowledge within 16 cycles after the request falls (integration rule). The
       bound is 192 cycles.
     - ``review_abort_slow_quiesce``
   * - R2-5
     - With isolation on in every mode, the wires into the clusters are never tested.
     - medium
     - A compressed-mode setting turns cluster input isolation off for interconnect
       patterns.
     - Hybrid build, not yet built. The rule is in the specification.
