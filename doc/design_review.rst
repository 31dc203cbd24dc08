Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it and reported the faults they could show. A second reading of
the plan added cases R2-1 to R2-5, and a review of the hybrid build added the H cases,
and a review of the memory BIST plan the M cases. The S cases are eight points of the
memory BIST rules that the architecture settles, each given as the case it decides. The
V cases were found while closing releases 1.0.0, 1.0.1, 1.1.0 and 1.2.0, by the proofs,
by new tests, by the layout runs, by reading the synthesized netlists and by reading the
RTL.
A review of the stored-pattern plan added the P cases.
Each row gives the failing case, its severity, the fix now in the specification, and the
test or run that covers it. Test names refer to the tests of ``make test``.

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
     - ``comp_x_unmasked_fault``. The column property is checked by ``check_gf2.py``
       in ``make test``.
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
     - ``comp_x_unmasked_fault``, ``comp_final_unload``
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
     - ``make encode`` reports a port-chain cube whose clusters 0 and 5 ask one cell
       for opposite values as unencodable, and counts the random port-chain cubes
       that clash (1,000 of 1,000).
   * - DR-12
     - Behavioural good clusters beside one netlist cluster disagree at pattern 0.
     - high
     - Record the fault-free netlist captures and replay them for the good clusters.
     - ``make fault-coverage`` grades the reference cluster netlist and writes each
       detected fault's first detecting pattern, and ``ref_cluster_netlist`` checks
       the RTL captures against the netlist. ``attrib_sample`` and ``make
       attribution`` put the netlist in one cluster slot beside 15 clusters that
       replay kyupy's fault-free captures. The fault-free control shows no fail entry,
       first fail or vote fail, over four intervals in ``attrib_sample`` and over the
       whole 4,096-pattern session in ``make attribution``.
   * - DR-13
     - Full-length fault sessions do not fit in CI.
     - medium
     - Fault runs stop after the vote of the first failing interval, and CI runs a
       fixed-seed sample.
     - ``attrib_sample`` runs 12 faults, three first detected in each of intervals 0
       to 3, in about 40 s after a two-minute build. ``make attribution`` runs 2,000
       of the detected faults in two processes in about 35 minutes.
   * - DR-14
     - At settle 22 a 4,096-pattern session exceeds 4,400,000 cycles.
     - medium
     - Settle is saturated to 20, and the abort bound is computed at that value.
     - ``session_full_settle20``, ``abort_every_cycle_single_pulse``, ``session_clock_options``
   * - DR-15
     - 1,024 chains cannot have distinct weight-3 columns on 16 outputs.
     - medium
     - Columns are distinct over the 124 stimulus-distinct chains. Within each
       partition no column times x^t equals another in the MISR for t from 1 to
       16,384 (one interval). No column is then a shifted copy of another, and
       single errors in two chains of one interval cannot cancel in its snapshot.
     - ``check_gf2.py`` in ``make test`` (``compactor_columns``,
       ``compactor_alias``), ``make attribution``.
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
     - ``comp_odd_clusters``
   * - R2-3
     - A short core reset during a TAP access clears the acknowledge before TCK sees
       it, and the core executes the still-high request a second time.
     - high
     - After a core reset the core ignores a TAP request until it has been seen low,
       and the TCK side completes the pending access with a reset status.
     - ``tap_core_reset_mid_access``, ``tap_access_after_reset``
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
     - ``comp_iso_off_wire``
   * - H-01
     - The gap between passes is odd for every settle value, so the channel strobe
       drifts against a tester that supplies a word every four core cycles, and the
       start moves with the TCK crossing and the quiesce acknowledge.
     - high
     - The capture window of a compressed session is padded to whole shift periods,
       and the session waits in SYNC for a start word that fixes the grid.
     - ``comp_settle``, ``comp_patterns``
   * - H-02
     - ``trst_n`` 6 ns after the Update-DR of a write to GOLDEN_CLUSTER clears the
       request and data flops while the core's synchronized request is still high,
       so a half-cleared word lands with fresh parity.
     - high
     - TRST and Test-Logic-Reset leave an outstanding request and its data alone. The
       TCK side drops it once acknowledged, discards the response and reports
       DISCARDED.
     - ``tap_trst_after_update``, ``tap_trst_long_after_update``, ``tap_trst_mid_traffic``,
       and the proof ``tap_cdc_access`` with ``trst_n`` and ``rst_core_n`` free in
       every step
   * - H-03
     - APB and the TAP interleave FAIL_ENTRY_LO and FAIL_ENTRY_HI reads, so one master
       gets another entry's HI half and pops an entry nobody read. A HIST_INDEX
       written by one master redirects the other's history reads.
     - medium
     - Each master reads through its own holding register and pops only if no pop
       came since its LO read, and each master has its own history index.
     - ``tap_fifo_two_masters``
   * - H-04
     - After an LBIST session, a compressed session fails its golden check on MISRs
       that compressed mode holds at 0, counts a fail and fences every cluster.
     - medium
     - A compressed session skips the golden check and ends with result pass and no
       error class, and the start rule on ``COMPARE_ENABLE`` does not apply.
     - ``comp_lbist_mix``
   * - H-05
     - Cluster chain 1 at shift cycle k + 2 always equals chain 9 XOR chain 19 at
       shift cycle k, so LBIST never loads some values into those cells and about one
       random cube in a hundred cannot be encoded.
     - medium
     - The table generator rejects every linear dependency of four or fewer
       phase-shifter outputs within 32 shift cycles of the free-running ring, which
       also rules them out in compressed mode.
     - ``check_gf2.py`` in ``make test`` checks both modes, and ``make encode``
       encodes 1,000 of 1,000 random cubes (986 with the earlier tables).
   * - V-01
     - With ``QUIESCE_TIMEOUT`` below 16, the release wait times out an accelerator
       that drops its acknowledge within the 16 cycles that the integration rules
       allow. At 4, an acknowledge that falls on edge R + 16 ends a good session
       aborted with ERROR.WATCHDOG.
     - medium
     - The release wait uses max(``QUIESCE_TIMEOUT``, 16). The QUIESCE wait keeps
       the register value.
     - ``unit_seq``, ``release_wait_small_timeout``, ``release_wait_timeout_fenced``,
       ``release_wait_quiesce_timeout``, ``hybrid_release_wait_small_timeout``
   * - V-02
     - At settle 1, an abort while scan enable is high asserts the partition resets
       on the edge on which scan enable falls.
     - medium
     - The clock controller leaves scan mode only after at least one quiet cycle.
     - ``release_abort_early_settle``, ``release_stress``, ``hybrid_release_stress``
   * - V-03
     - A core reset clears the TCK request side at any time. A REG_ACCESS capture on
       that edge can take a mix of PENDING and the stored status, and an orphan's
       DISCARDED can settle into a mix of status bits.
     - medium
     - The TAP reads the request side through a copy taken on the falling edge of
       ``tck``, and DISCARDED from an orphan is kept in a flop of its own.
     - Found by reading. Two-state simulation cannot show a mix of bits, so no test
       reproduces the failure. ``unit_tap_cdc`` and the TAP tests run on the fixed
       design.
   * - V-04
     - A TAP reset orphans an access, the core serves it, and a core reset falls
       before the TCK side sees the acknowledge. REG_ACCESS reads NONE, then PENDING,
       then DISCARDED, and an Update-DR in that window can complete with the old read
       data.
     - high
     - The result side takes an acknowledge only while the falling-edge copy of the
       request side is busy, and that copy also holds off new accesses.
     - proof ``tap_cdc_status``, ``unit_tap_cdc``
   * - V-05
     - A core reset within about two TCK periods after the serve leaves OK or ERROR
       for an access whose effect the reset has removed.
     - high
     - PENDING is held two rising edges of ``tck`` past the handshake, and a core
       reset seen during the hold turns the outcome into CORE_RESET.
     - proof ``tap_cdc_status``, ``unit_tap_cdc_seed9``, ``tap_core_reset_seen``
   * - V-06
     - A TAP reset after the TCK side took the acknowledge, while REG_ACCESS still
       reads PENDING, leaves NONE where DISCARDED is specified.
     - medium
     - Orphan flags are raised on both ``tck`` edges against the acknowledge and the
       hold, and PENDING lasts until a flag has been taken.
     - ``unit_tap_cdc_ack_reset``, ``tap_trst_on_acknowledge``
   * - V-07
     - Before clock-tree synthesis, ``make synth`` shows hold slack of -21.9 ps at the
       fast corner on the history RAM's write data and the macro hold outputs.
     - medium
     - The layout flow repairs hold after clock-tree synthesis, with a 20 ps margin
       for the change that detailed routing makes.
     - ``make pnr-occ`` meets hold at both corners (+10.0 ps at BC). ``make
       pnr-seq`` meets it too, with +6.8 ps at BC on the history RAM's write data
       after detailed routing (8.5 ps short in a run made before the margin was set).
   * - V-08
     - After clock-tree synthesis the register file missed setup by 237.8 ps on a
       one-cycle path from the parity check of the protected words through the
       sequencer's start permission and the start refusal to ``apb_pslverr``. With
       that path fixed it missed by 245.6 ps from the scheduler start, which waits
       for the register decode, through the configuration lock to ``apb_pslverr``.
     - medium
     - The parity check and the compare rule are registered in the register file
       from the values that the words take at the coming edge
       (``regs_seq_config_ok``), and the lock takes the scheduler's attempt as the
       start permission allows it, before an APB or TAP start of the same cycle
       takes precedence (``report_regs_sched_allowed``). Neither changes an outcome
       at the ports.
     - ``make pnr-regs`` (met once the APB response was registered, V-10), bound checker assertion
       ``config_ok_a``, ``sched_after_config_write``, ``start_after_compare_write``,
       ``start_after_parity_inject``, ``start_after_rule_terms``,
       ``start_apb_after_config_write``, ``start_apb_after_tap_write``
   * - V-09
     - A configuration write in the cycle of a refused scheduler attempt was not
       specified, and a lock that ignored the start permission refused it without
       any test failing.
     - low
     - The specification says that a refused scheduler attempt locks nothing, and
       the test expects the write to be accepted.
     - ``sched_after_config_write``, which fails on a copy whose lock ignores the
       start permission
   * - V-10
     - After clock-tree synthesis the register file missed setup by 62.5 ps from the
       TAP request through the shared read mux to ``apb_prdata``. The block's ports
       are timed against the ideal clock at the pin, while the flops that drive them
       sit about 250 ps down the clock tree, so a response formed in the access cycle
       could not meet the port budget.
     - medium
     - Every APB access takes one wait state. The register file still serves the
       request in the first access-phase cycle, and its read data and error are
       registered, so ``apb_pready``, ``apb_prdata`` and ``apb_pslverr`` leave flops.
       Every ordering rule between APB, TAP and session starts keeps its cycle.
     - ``make pnr-regs``, ``make gls`` (the read of ``ID`` after reset),
       ``regs_map``, ``tap_apb_same_cycle``, the start-edge tests and the bound
       checker of ``wkl_apb``
   * - V-11
     - Synthesis merged the clock controller's 17 scan-enable copies into one flop in
       each of its two output stages, and its 16 PE clock-force copies likewise. One
       flop then drove every partition's ``lbist_part_se`` across the die, although
       the stages are built per partition so that the last one sits beside the
       partition's clock gate. ``make synth`` checked only the stimulus and MBIST
       command copies, so nothing failed.
     - medium
     - Every scan-enable and PE clock-force copy of both stages carries ``keep``, as
       the stimulus and MBIST command copies do. Nothing changes at the ports in any
       cycle. Each copy now needs hold buffers of its own, so the unit's layout is
       allowed them up to half its instances, as the memory BIST controller's is.
     - ``make synth``, whose report follows each port bit to its two flops and fails
       unless all 17 partitions have their own (the report gave 0 of 17 on the
       unit's netlist before the fix), ``make pnr-occ``, ``unit_occ``,
       ``unit_occ_seed5``, proof ``occ``
   * - V-12
     - The memory BIST integration left nets between layout units that are formed in
       logic at the default 400 ps budget, which assumes a flop at the port. The
       sequencer missed setup by 852 ps on the MBIST start count after the scheduler
       start, and by 65 to 160 ps on the start permission, the release and the phase
       in the status and to the other units. The MBIST start pulse left the controller
       85 ps short for its fan-out to the march counters. The register file formed its
       chain commands, MBIST_SCHED and the memory error decodes after the request, and
       after a first budget its chain commands still missed by 33 ps through the lock
       that follows the scheduler's attempt. One budget named the permission by the
       sequencer's port only, so the register file's side kept the default.
     - medium
     - The other units take the sequencer's phase register itself, and only
       STATUS.PHASE shows COLLECT and COMMIT. The MBIST start is written as the HOLD to
       MARCH condition, the register file's start and abort decodes are held at
       900 ps, and every memory BIST net formed in logic has a budget under the name
       of each unit's port. The chain commands take the lock at their last gate.
       Nothing changes at the ports in any cycle.
     - ``make pnr-seq``, ``make pnr-regs``, ``make pnr-quiesce``,
       ``mbist_edge_phase_every_cycle``, ``mbist_register_edges``, the sequencer
       checker's ``port_follows_status_a`` and ``march_only_after_start_a``
   * - V-13
     - ``lbist_part_iso`` and ``lbist_part_macro_wblock`` each left the quiesce unit
       from one flop that drove all 17 partitions, so in layout one level crossed the
       die in one cycle, where the architecture asks for a flop per partition as for
       the stimulus and clock controller outputs. ``make synth`` checked no quiesce
       output, so nothing failed.
     - medium
     - Each partition takes both levels from flops of its own, which carry ``keep``
       and take the same next value and enable as the unit's write-block flop. Nothing
       changes at the ports in any cycle. The names and widths of the ports are
       unchanged.
     - ``make synth``, whose report follows each bit of the two ports to its flop and
       fails unless every partition has two flops of its own (the line ``Quiesce output
       copies: 17 of 17 intact``). Its one run on the in-system build read 16 of 17,
       because the unit's own write-block flop had been merged into partition 4's
       copy. That flop now carries ``keep`` as well, and the run has not been repeated.
       ``unit_quiesce``, ``unit_quiesce_seed3``, proof ``quiesce``, and the quiesce
       checker's ``iso_all_or_none_a`` and ``wblock_all_or_none_a``
   * - V-14
     - A collar's power-on reset in MARCH cleared its repair and session state, and
       the collar went on with the march. The writes it missed during the reset made
       later reads fail, so the fail map and FIFO showed fails at good words, and such
       a fail in pass 2 made the collar unrepairable and fenced a good cluster. A
       reset in pass 2 after the last read of a word that a spare had served let the
       session pass with the repair lost and the word unrepaired.
     - high
     - The collar sits out until the next START. It takes no READ, WRITE, PASS2 or
       COMMIT, and answers UNREPAIRABLE through flops on the core reset alone, also
       while the reset is held. The session fails the collar and fences its cluster,
       and no fail comes from it after the reset.
     - ``unit_collar`` and the other collar unit tests (the reset released in pass 1,
       and held over the queries), the collar proofs, the collar checker's
       ``lost_no_test_access_a`` and ``lost_no_commit_a``. At the top level
       ``mbist_end_collar_reset_in_march`` (a reset before START, around the first
       failing READ, in pass 2, before query 0 and after the last answer, in a cluster
       and in the shared partition) and ``mbist_collar_power_on_reset_in_session`` (in a
       retention pause)
   * - V-15
     - The TAP's STATUS snapshot took ``BUSY`` from the same edge as the error classes,
       which the reporting unit posts one edge after ``BUSY`` falls. A capture from
       that edge showed ``BUSY`` low beside the previous session's classes.
     - low
     - ``BUSY``, ``PHASE`` and ``RESULT`` pass one more flop into the snapshot, so a
       capture that shows ``BUSY`` low holds the whole outcome.
     - Found by reading. The register checker's ``cdc_status_a`` asserts the new timing
       in every cycle of ``unit_regs``, ``unit_regs_hybrid`` and the hybrid tests.
       ``tap_status_snapshot_age`` passes with it. ``mbist_hybrid_end_status_tdr``
       captures STATUS at 120 offsets after the end of aborted sessions, but no test
       can place a capture on that edge, because the snapshot runs on the crossing's
       own schedule.
   * - V-16
     - The memory BIST controller's 561 collar fail and chain inputs go straight into
       flops, and block inputs were given the ideal clock with a 40 ps minimum delay.
       Hold repair put about 10,000 buffers into the unit, and its detailed route did
       not converge.
     - medium
     - The minimum delay of every block input includes the smallest clock insertion
       delay measured among the layout units (38.9 ps) plus the fastest clock to output
       (32.2 ps), because the flop that drives it sits behind a clock tree too. Nets
       between units keep 40 ps, since their delays are referred to a flop of the unit.
       The controller's own tree is later than the smallest, so 8,672 hold buffers
       remain.
     - ``make pnr-mbist`` (routed with no violation, setup and hold met at both
       corners), and ``make pnr`` of every unit whose inputs changed
   * - V-17
     - In a stored-pattern session with E = 0, the frame of pass N opens with a shift
       period. Its ring clear was issued in that period and landed after the hold bits
       had sampled the ring for shift cycle 0, so the chains shorter than L unloaded a
       stimulus that was not 0. With every chain 16 cells except cluster-class chain 7
       (9 cells) and shared chain 3 (12 cells), L = 16, I = 4 and N = 1, SIGNATURE0 read
       0x07791728 where 0x07589728 was expected, and the session failed with every
       cluster fenced. A skipped first period hid the fault.
     - high
     - The clear of such a frame is issued from the pulse phase of the last shift period
       of pass N - 1, so it meets the ring advance of the last shift word, which reaches
       no chain, and wins over it. This holds at settle 1 with a single pulse, where no
       window cycle lies between the two passes. A tester compressed session is not
       affected, because its frame of pass N opens with capture periods.
     - ``stored_no_mask_short_chains``, ``stored_random_sessions``,
       ``stored_hybrid_random_sessions``, ``comp_unequal_lengths_no_mask``, the
       decompressor checker's ``clear_apart_from_step_a``
   * - V-18
     - A record whose check word is wrong reported an ``IMAGE_BAD_ADDR`` one memory word
       too high when E is odd. The check word then sits in the last channel word of its
       memory word, so the head of the prefetch buffer had moved on by the time the
       check was seen. With E = 3 the address read 0x1F3870B2D8 where 0x1F3870B2D0 was
       expected.
     - low
     - The address of the word holding the check word is kept when the check word is
       taken, as the pattern number's is.
     - ``stored_random_errors``, ``stored_hybrid_random_errors``
   * - V-19
     - With four or more clusters failing in every shift cycle, every word fills all four
       push slots and the comparator's busy flag never falls between passes at settle 1
       with a single pulse. The sequencer handed snapshots over only while that flag was
       low, so each new interval end overwrote the pending snapshot. With N = 66 and
       L = 4, ``HIST_STATUS`` read 1, ``PROGRESS[31:16]`` read 1 and the four failing
       clusters were voted failing in interval 1 instead of 0.
     - high
     - The comparator gives the vote's busy flag on its own, and the sequencer hands a
       snapshot over as soon as the vote is free, since the vote keeps its own copy of
       the signatures. The full busy flag still tells the sequencer when the first fails
       are final.
     - ``unit_cmp``, ``unit_seq``, the checkers' ``snapshot_when_free_a`` and
       ``snapshot_when_idle_a`` and ``no_snapshot_overrun_a`` in every top-level test,
       and ``interval_handoff_full_push``.
   * - V-20
     - The clock uncertainty was set on every clock before ``tck`` was created, so every
       TCK-to-TCK path was signed off against no uncertainty, and the TAP unit's hold
       slack of +17.6 ps at BC was not checked against the 20 ps that every other clock
       must meet.
     - medium
     - The uncertainty is set once every clock exists.
     - ``make pnr-tap`` (hold +17.2 ps at BC with the uncertainty)
   * - V-21
     - After an abort the shift pulse decided in the first cycle of RESTORE still falls,
       on edge A_s + 3, but the decompressor cleared its mask-stream entries on A_s + 1,
       before X-control matched that pulse's tag. With an unknown value in chain 10 of
       every cluster that the image masks, a stored-pattern session aborted three edges
       before a shift pulse of pass 1 fenced good clusters (``FENCE`` 0x929c) or pushed
       a no-majority entry, and in a compressed session ``lbist_tester_chan`` carried
       0xb53b where the masked word was 0x9439.
     - high
     - The entries stay one cycle after the session phase ends and clear on A_s + 2,
       after the last tag has been matched. A mask word strobed after the phase change
       writes no entry.
     - ``unit_decomp`` and ``unit_decomp_seed7`` (sessions aborted 3, 2 and 1 edges
       before a shift pulse of pass 1, with the stream checked at every tag), the
       decompressor checker's ``idle_outside_session_a`` and ``stream_held_a``
   * - V-22
     - In a stored-pattern session a beat with ``axi_lbist_rresp`` 2 is accepted on the
       edge that takes a ``CTRL.ABORT``. The fetch unit judged the registered beat
       against its running flag, which the abort had already cleared, so the session
       ended with ``ERROR`` 0x08 and cause 0 instead of 0x28, cause SLVERR and the beat's
       address.
     - medium
     - A beat, a record verdict and a trailer verdict are judged against the running
       state of the edge that registered them, so an error found on the edge of an
       abort is recorded one edge later. The unit's cause-set flag counts that error
       already, so a session that the abort ends in HEADER still reports
       ``ERROR.IMAGE``, and a start in the next cycle is not stopped by the old beat.
     - ``unit_fetch`` (``fetch_error_on_abort_edge``)
   * - V-23
     - A bus reset seen on the last edge of CHECK (N = 2, L = 6, I = 4, E = 1, 4 cycles
       of latency) recorded cause BUS_RESET and raised the fetch unit's abort, which
       reached the sequencer after CHECK and was dropped. The session passed with
       ``ERROR`` 0x20 and cause 12. An error response or a bad record whose abort
       arrives after CHECK took the same path.
     - high
     - An error that aborts is recorded only when the sequencer takes its abort, or
       another abort, no later than its edge A_s. One found while the session ends
       without an abort changes nothing, and the unit raises its abort only when the
       sequencer will take it. The sequencer also stops the unit on a quiesce timeout.
     - ``unit_fetch`` (``fetch_bus_reset_at_end``), the sequencer checker's
       ``image_abort_taken_a`` and ``image_never_with_pass_a``, and the fetch checker's
       ``cause_set_recorded_a`` in every top-level test
   * - V-24
     - The fetch unit's bus reset flag was set asynchronously by the drain stage's reset
       and read with no synchronizer by ``running_q``, ``abort_q``, ``error_seen_q`` and
       ``cause_q``, and by the stored-pattern start permission together with the drain
       flag, which fell with the same reset. A fall of ``rst_axi_n`` whose effect reached
       one core edge inside its capture window could stop ``running_q`` without raising
       ``abort_q``, and the session then hung quiesced until the watchdog, or for good
       with ``WATCHDOG_LIMIT`` = 0. The two cones settled about 137 ps apart in a plain
       ASAP7 mapping.
     - high
     - The bus reset level and the drain flag reach the core side only through two-flop
       synchronizers without reset. The bus reset synchronizer samples the drain stage's
       reset, which is held until two edges after the pin rises, so a glitch is still
       seen. The drain flag also counts the takes of the last two edges. The beat and
       the take acknowledge leave drain stage flops that the bus reset does not clear.
     - ``reset_crossing``, which fails on the previous RTL. Zero-delay simulation
       cannot show the split. ``stored_bus_reset``, ``unit_fetch`` (``fetch_bus_reset``,
       ``fetch_first_cycle_after_reset``) and the checker's ``drain_flag_a`` and
       ``start_after_drain_a`` run on the fixed design.
   * - V-25
     - ``cache_q``, ``prot_q`` and the burst request were cleared by the core reset and
       read directly by the drain stage, which the core reset does not clear. A core
       reset just before a hand-off edge could raise ARVALID with ARCACHE and ARPROT at
       0 (a secure access) and hold that burst until its handshake.
     - medium
     - The planner loads the whole payload into flops without reset on the edge of the
       plan and raises the request on the next. The request clears synchronously and
       stays up until the edge after the take, so no drain stage flop reads a flop that
       the core reset clears asynchronously.
     - ``reset_crossing``, which fails on the previous RTL, and proof ``fetch_drain``
       (ARVALID and its payload hold until the handshake across a core reset).
       ``unit_fetch`` (``fetch_core_reset_owed``) and ``stored_core_reset_drain`` run
       on the fixed design.
   * - V-26
     - The netlist reset check sized the alarm port at five bits, left ``rst_axi_n``
       and every AXI4 port of the read master unconnected, and so passed a netlist whose
       ``lbist_axi_arvalid`` was unknown.
     - medium
     - The check drives ``rst_axi_n`` with its own release and once alone, holds the
       AXI4 inputs idle, and checks every AXI4 output and all six alarm bits.
     - ``make gls`` (``gls_reset_wkl_lbist_insys``, ``gls_reset_wkl_lbist_hybrid``)
   * - V-27
     - The layout of the stored-pattern version found port budgets that no unit could
       meet. The register file's stored-pattern decodes had the default budget of a
       flop-launched net (about 330 ps short), and the sequencer's fetch start and
       clear followed the wide start decode and the phase decode (about 250 ps short).
     - medium
     - The decodes take the budgets of their memory BIST counterparts. The sequencer
       decodes its start and fetch-clear ports on their own, from terms that do not
       depend on the late scheduler start, and the drain flag, a gate over flops of the
       fetch unit, is due 100 ps earlier. The ends of HEADER and CHECK are named terms
       that the phase register, the session end and the fetch clear share, so that
       synthesis does not rebuild the clear from the next-phase logic.
     - ``make pnr-regs``, ``make pnr-seq``, ``make pnr-fetch``
   * - M-01
     - Cluster 3's collar has three failing addresses and two spares, and cluster 5's
       collar fails at one address and takes a spare. An all-or-nothing commit keeps
       cluster 5's repair out, and cluster 5 is not fenced because it is not
       unrepairable, so it runs jobs on a word that has just failed. An unrepairable
       shared bank would block every repair for the life of the part.
     - high
     - Every collar whose second pass was clean commits its own pending repair on
       COMMIT. Every cluster with a collar that is failed (unrepairable, or a kept
       spare with repair disabled, or any fail in an aborted session) is fenced and
       raises the memory class. A failed shared-partition collar raises the class and
       fences nothing.
     - ``mbist_m01_commit_per_collar``, ``mbist_m01_shared``, the collar proofs
       (``formal``)
   * - M-02
     - A scanned command stage loads valid and write during shift and writes the macro
       below the bound logic, and a scanned repair-match flop makes a repaired cluster
       capture differently from the others.
     - high
     - No collar flop and no stage on a collar path is a scan cell (an integration
       rule), stage valid bits reset with ``rst_core_n``, and a collar takes commands
       only while its own MBIST-active level is high, which is low outside MBIST
       sessions.
     - ``mbist_lbist_after_repair`` (every collar's repair and every macro word
       unchanged by an LBIST session, and a collar outside the position mask ignoring
       every command)
   * - M-03
     - An idle PE's zero-skip gate stops its register file's clock during an MBIST
       session, so writes are lost and the result depends on the last job's data.
     - medium
     - The PE clock force is on in every cluster from HOLD until RELEASE of an MBIST
       session, and drops with the wrappers on release and abort.
     - ``mbist_pe_gates_closed``, bound checker of ``wkl_lbist`` (force held for the
       whole session)
   * - M-04
     - A scheduler start two cycles into a 32-cycle repair-chain shift switches the
       session on while the chain moves, and a later update commits misaligned
       addresses.
     - medium
     - A chain capture, shift or update makes ``STATUS.CHAIN_BUSY`` high, and a start
       from any source is refused until it ends. A chain write in the cycle a session
       starts is refused.
     - ``mbist_start_during_chain_shift`` (APB and scheduler),
       ``mbist_tap_start_during_chain_shift``
   * - M-05
     - A supply droop corrupts one read in every collar at once and every collar gives
       away a spare for good, and a committed spare that develops a stuck bit makes its
       collar unrepairable with a free spare left.
     - medium
     - In pass 2 the macro word behind every new spare is compared as well, and the
       spare is kept only when that word fails again, otherwise it is released and
       counted as transient. A pass-1 fail on a spare of the starting repair retires it
       when a free spare takes its address.
     - ``mbist_transient_everywhere``, ``mbist_failing_spare``,
       ``mbist_spare_stuck_replaced``, ``mbist_spare_stuck_no_free``, ``unit_collar``,
       ``unit_collar_shared_address``
   * - S-01
     - A filter file with two spares fails at three addresses in pass 1, the third once
       only, after both spares are taken. A collar marked unrepairable as soon as pass 1
       runs out of spares fences a cluster whose pass 2 is clean.
     - high
     - A new failing address with no spare left stays unrepaired in pass 1, and its
       pass-2 reads decide. A failing read in pass 2 is the only way a collar becomes
       unrepairable.
     - ``mbist_extra_fail_transient``, ``mbist_extra_fail_stuck``,
       ``mbist_extra_fail_shared``, ``mbist_extra_fail_release_timeout``,
       ``mbist_spares_exhausted``, ``mbist_m01_commit_per_collar``, ``mbist_m01_shared``,
       ``unit_collar``
   * - S-02
     - A psum file's four spares go to two stuck cells and two one-read corruptions in
       pass 1. Pass 2 reads through the new spares and finds all four words good, so
       keeping every new spare spends two spares on words that never failed again.
     - medium
     - In pass 2 a READ of an address held by a new spare also compares the macro word
       behind it. The spare is kept only when that word fails again, and released and
       counted in ``COUNT_TRANSIENT`` otherwise.
     - ``mbist_extra_fail_transient``, ``mbist_transient_everywhere``,
       ``mbist_spare_bit_ends_replaced``, ``mbist_duplicate_spares``,
       ``unit_collar_shared_address``
   * - S-03
     - A spare retired for a stuck bit comes back with a fresh analysis on the tester or
       a core reset, takes the next failing address and fails again in pass 2, so the
       collar is unrepairable with a good spare unused.
     - medium
     - START_FRESH clears the pending VALID bits and keeps every RETIRED bit. The
       committed repair, retired bits included, survives every core reset and clears
       only with the collar's power-on reset or a repair-chain update that software makes.
     - ``mbist_spare_bit_ends_replaced``, ``mbist_spare_retired_after_fresh``,
       ``mbist_fresh_keeps_retired``, ``mbist_fresh_analysis``, ``unit_collar``
   * - S-04
     - The accelerator writes a repaired address and reads it back. A read served by the
       macro returns the failing word, and a write steered to the spare alone puts the
       address match into the macro's write path.
     - high
     - A read of an address held by a spare in service returns the spare word, and a
       write goes to both the spare and the macro word. The match is formed from the
       address in the access cycle and registered, so the read path gains only a
       multiplexer.
     - ``mbist_stuck_at`` (both polarities read back over a stuck macro cell, and every
       macro word compared with the model after the writes), ``mbist_transition``,
       ``mbist_duplicate_spares``, ``mbist_spare_bit_ends_no_free``, ``unit_collar``
   * - S-05
     - A committed spare develops a stuck bit. Left in service it makes the collar
       unrepairable with a spare still free, and retired with no free spare it hands a
       word that has just failed back to the macro.
     - medium
     - A pass-1 fail on a spare of the starting repair retires it only when a free spare
       takes its address. With no free spare it stays in service and pass 2 decides as in
       S-01.
     - ``mbist_failing_spare``, ``mbist_spare_stuck_replaced``,
       ``mbist_spare_stuck_no_free``, ``mbist_spare_bit_ends_replaced``,
       ``mbist_spare_bit_ends_no_free``, ``mbist_hybrid_spare_bit_ends_replaced``,
       ``mbist_hybrid_spare_bit_ends_no_free``, ``mbist_duplicate_spares``, ``unit_collar``
   * - S-06
     - An MBIST session that lets ``lbist_chain_scan_in`` follow the PRPG, or raises a
       scan enable, shifts the accelerator's flops during a session that promises to
       leave them alone.
     - medium
     - ``lbist_chain_scan_in`` keeps its last value for the whole session and every
       ``lbist_part_se`` stays low.
     - ``mbist_scan_enable_low``, ``mbist_clean_pass`` and the other session tests that
       check the command schedule, and ``mbist_stages_abort_phases`` (aborted sessions
       at 0 and 8 stages)
   * - S-07
     - The acknowledge stays high after RELEASE drops the request, and the session
       times out after the collars have committed. A result or counters that ignore the
       commit leave software with repairs it never counted.
     - medium
     - The committed repairs stand and ``COUNT_REPAIR`` and ``COUNT_TRANSIENT`` count
       them. The session follows the LBIST rule for a release timeout (result aborted,
       ``ERROR.WATCHDOG`` and ``ERROR.ABORT``, ``COUNT_ABORT`` and not ``COUNT_FAIL``),
       and the fence and ``ERROR.MEMORY`` are those of the completed outcome.
     - ``mbist_release_timeout``, ``mbist_extra_fail_release_timeout``,
       ``mbist_abort_then_release_timeout``
   * - S-08
     - An abort in MARCH at 8 register stages, with fail bits still on their way back. A
       drain not derived from ``MBIST_STAGES`` either drops the active levels before the
       last fail bits return or leaves RELEASE on no fixed edge.
     - medium
     - No operation or query leaves after edge A + 1, DISCARD leaves on A + 2, the active
       levels fall on A + 2K + 7 and RELEASE begins on A + 3K + 16, which is 40 cycles
       after the abort at K = 8, inside the 192-cycle bound.
     - ``mbist_stages_abort_phases`` (run by ``mbist_stages_k0`` and
       ``mbist_stages_k8``, with the fail map, FIFO and PASS2 predicted),
       ``mbist_abort_every_phase``, ``mbist_abort_sweep_predicted``,
       ``mbist_random_aborts``, ``mbist_tap_abort_phases``
   * - P-01
     - A core reset with 64 to 128 read beats owed. A fetch unit that forgets them
       hands the stale beats to the next session's header read, which raises a false
       image error, and an asynchronous reset drops ARVALID before its handshake.
     - high
     - The address handshake and the owed count sit in a drain stage on the bus reset
       ``rst_axi_n``, never on ``rst_core_n``. A raised ARVALID stays up until its
       handshake. A stored-pattern start is refused while beats are owed, and LBIST and
       MBIST starts do not wait.
     - ``stored_core_reset_drain``, ``stored_silent_memory``, ``stored_bus_reset``,
       ``unit_fetch`` (``fetch_core_reset_owed``)
   * - P-02
     - A flipped bit in a record's mask words unmasks an X cell, six clusters see 1 and
       ten see 0, the six are fenced and the X enters every cluster MISR before the
       trailer CRC can tell.
     - high
     - Each record carries its pattern number and a check word over its mask words,
       tested during its init periods. A bad record holds the first shift period of its
       pass and aborts with the image class before any tag of the unload exists.
     - ``stored_record_check``, ``stored_hybrid_record_check``, ``unit_fetch`` (``fetch_record_check``)
   * - P-03
     - A static mask bit left set from LBIST use masks more than the pattern tool
       assumed, so every cluster fails the trailer's golden signature and all are fenced.
     - high
     - The header repeats every setting that shapes the response, and the header check
       refuses a mismatch with the locked registers before the quiesce request.
     - ``stored_header_refused``, ``unit_fetch`` (``fetch_header_refusals``)
   * - P-04
     - At 1,024 cycles of latency and a quick acknowledge, the pattern loop starts about
       50 cycles after the header and skips some 240 periods of the first frame.
     - medium
     - The data bursts follow the header burst at once, and FILL waits until the buffer
       holds 113 words or the rest of the image, under the watchdog.
     - ``stored_latency_1024``, ``stored_hybrid_latency_1024``
   * - P-05
     - An abort that drops ARVALID before ARREADY, or an owed count that stops on the
       abort and misses a handshake in the abort cycle, so the next header read receives
       a stale burst.
     - medium
     - An abort only stops new bursts. An offered address stays until its handshake,
       and the owed count follows every handshake and last beat, the abort cycle
       included.
     - ``stored_abort_handshake``, ``unit_fetch`` (``fetch_abort_around_handshake``)
