Top-level test plan
===================

The top-level tests drive the in-system build through its ports alone. The harness
runs the Verilated top with behavioural chains, an accelerator model and the APB
bus-functional model, and every expected value comes from the transaction-level
reference model or directly from the interface specification. We wrote the model and
the tests from the specification without reading the RTL.

Reference model
---------------

The model runs one session pass by pass. It builds the stimulus of a pass from the
constant tables, loads it into the chain contents, applies the harness's capture
function (three-valued, isolation on), and compacts the observed bits of every shift
cycle into each partition's MISR. From the compactor words it derives the cycle
compare, the fail entries with the four-slot and FIFO rules, the first-fail registers,
the interval snapshots, the vote, the history, the golden check, the result and the
fence mask. Clusters with the same capture behaviour share one set of chain contents,
so even the 4,096-pattern sessions spend nearly all their time in the simulation.

Unknown cells are carried next to the values. When an unmasked unknown bit reaches a
MISR or the compare, the model marks that signature or cycle as unpredictable and
computes it with the unknown taken as 0. A test can then show that the design's
signature differs from that guess.

``model_cycle_reference`` checks the model against a plain cycle-by-cycle simulation
of the same session, in which every cluster has its own chains, the ring generator and
phase shifter are evaluated row by row and the majority is counted per bit position.
The two share only the capture function. It runs 24 random small sessions with faults,
X cells, masks, reseeding, low-toggle mode, single-pulse capture and reduced compare
and capture enables.

Running
-------

Every test is a ``WKL_TEST`` in ``dv/tests`` and a target ``test-NAME`` of ``make test``.
Tests run from a fixed seed (``TB_SEED``, default 1), with assertions and the bound
checkers on, and from random initial flop values. Tests that fail because of an open
design issue are listed in ``dv/known_issues.txt`` with a reason, and the run reports
them without failing.

Tests
-----

Every check against the model compares, at the end of the session, STATUS, ERROR,
FENCE and ``lbist_soc_fence``, IRQ_STATUS.DONE, every SIGNATURE whose value is
predictable, every FIRST_FAIL and VOTE_FAIL, HIST_STATUS, HIST_NO_MAJORITY, every
history entry, FAIL_STATUS and every entry popped from the fail FIFO. Every test also
ends with no rule breach seen by the accelerator model (quiesce handshake, wrappers,
ordered reset, isolation and macro write block at every test pulse).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - regs_map
     - Reset values, the width of every named field, byte strobes, errors for
       read-only and unmapped offsets, write-only reads, ERROR write-1-to-clear per
       byte, the alarm outputs and the interrupt enable.
     - APB slave, Register map, Errors, interrupt and alarms
   * - model_cycle_reference
     - The reference model agrees with an independent cycle-level simulation.
     - Stimulus, Response path, Cross-cluster compare, Intervals and history
   * - session_small
     - A session of 70 patterns at L = 32 with two intervals passes with goldens from
       the model, and every signature and history entry matches.
     - Session, Result
   * - session_back_to_back
     - Two sessions in a row with different seeds and lengths both pass, and the
       counters count both.
     - Session, Counters
   * - session_full_settle8, session_full_settle20
     - A 4,096-pattern session at L = 256 passes and takes at most 4,400,000 core
       cycles from the start write to BUSY low, at settle 8 and at the maximum settle.
     - Capture window, Configuration fields
   * - session_clock_options
     - Single-pulse capture, PE force in capture and settle values 1, 20, 31 and 0
       (stored saturated) give the predicted signatures.
     - Capture window, Configuration fields
   * - session_low_toggle
     - Low-toggle mode at one half, one quarter and one eighth.
     - Stimulus
   * - session_reseed
     - Reseeding every interval (R = 1) over more than eight reseeds, and every second
       interval.
     - Stimulus
   * - session_reseed_attribution
     - With R = 1, a fault that the harness adds before the capture of pattern 127 is
       attributed to pattern 127 by FIRST_FAIL and to interval 1 by VOTE_FAIL, although
       the reseed for interval 2 lands in the same capture window.
     - Stimulus, Intervals and history
   * - session_history_unrecorded
     - 130 intervals at L = 1. The history keeps 128 entries and flags the rest, and a
       fault that appears in interval 129 is attributed to it by the vote.
     - Intervals and history
   * - session_capture_enable
     - Partitions clear in CAPTURE_ENABLE unload the stimulus they were loaded with.
     - Capture window
   * - session_random
     - Random lengths, patterns, settle, masks, reseeding and toggle rates.
     - Session
   * - session_random_mix
     - Random configurations with faults, X cells under static masks derived from the
       model, random windows, and random compare, capture and macro-bound enables.
     - Session, Response path, Cross-cluster compare
   * - chain_stimulus
     - The chain contents after every load and every capture equal the model's, so
       the stimulus reaches each chain in the right cycle and order.
     - Shift period, Stimulus
   * - timing_capture_window
     - At the ports, shift pulses come every four cycles on every partition and scan-in
       is stable two cycles on each side of them. Every capture window follows the
       edge table of the specification at settle 1, 3, 8 and 20 in both capture modes,
       with partial CAPTURE_ENABLE and MACRO_BOUND, and PE force in capture on and off.
     - Shift period, Capture window
   * - chain_unequal_lengths
     - Chains of lengths 1 to 256 in one session, and L longer than every chain.
     - Shift period
   * - chain_first_last_cell
     - A stuck-at in cell 0 fails only shift cycle 0 and one in cell L-1 only shift
       cycle L-1, also on a chain of length 1.
     - Shift period
   * - chain_x_cell0_window
     - An X in cell 0 is masked by a window on shift cycle 0 alone.
     - Response path, Mask window entry
   * - xmask_static
     - Every chain that can hold an unknown after launch-capture is masked statically,
       and the session passes.
     - Response path
   * - xmask_window
     - Window entries on exactly the X cells' shift cycles, and entries that mask
       nothing (chain above 59, LAST below FIRST, not valid).
     - Mask window entry
   * - xmask_all_masked_cycle
     - Cycles with every chain masked give a word of 0 and still step the MISRs, and a
       session with every chain masked leaves signatures of 0.
     - Response path
   * - xmask_unmasked_x_seen
     - An unmasked X gives signatures that the model could not predict, and the
       session fails.
     - Response path
   * - compare_one_fault
     - A fault in one cluster gives the predicted fail entries, first fail, vote,
       golden mismatch, fence, ERROR.SIGNATURE and alarm.
     - Cross-cluster compare, Result
   * - compare_fault_random
     - Faults in random clusters over several sessions, FENCE and ERROR cleared by
       software between them.
     - Cross-cluster compare, Result
   * - compare_fifo_overflow
     - The FIFO keeps the first 64 entries and counts the rest as dropped.
     - Cross-cluster compare, Fail entry
   * - compare_slots_per_cycle
     - Six clusters failing in one cycle push four entries in ascending cluster order
       and drop two.
     - Cross-cluster compare
   * - compare_fifo_pop_during_session
     - Once the FIFO is full, pops slower than the pushes meet pushes on a full FIFO.
       Entries read plus entries dropped equal the entries offered, in the predicted
       order.
     - Fail entry
   * - compare_two_clusters
     - With two clusters enabled every cycle is a no-majority entry and only the
       golden check fences, and a start with the golden check off is refused.
     - Cross-cluster compare, Starting a session
   * - compare_ties
     - Four clusters with the same fault in two tie, and nothing is attributed.
     - Cross-cluster compare, Intervals and history
   * - compare_split_8_8
     - The same fault in clusters 0 to 7 splits the clusters 8/8, the vote has no
       majority and the golden check fences clusters 0 to 7. Capture disabled in
       clusters 0 to 7 gives the same split.
     - Intervals and history, Result
   * - compare_isolation
     - The harness's shared partition splits clusters when isolation is off, and a
       session with isolation on at every capture pulse shows no fail.
     - Integration rules, Cross-cluster compare
   * - abort_every_cycle
     - A CTRL.ABORT at every cycle of a short launch-capture session, including
       between launch and capture. Each session ends aborted before the pattern loop
       is over and passes from RESTORE on, no launch pulse goes without its capture
       pulse, and the functional-safe state is reached within 192 cycles.
     - Abort
   * - abort_every_cycle_single_pulse
     - The same at every second cycle with single-pulse capture at settle 20.
     - Abort
   * - abort_quiesce
     - Aborts in every cycle of the quiesce phase with a random acknowledge delay and
       hold.
     - Abort, Phases
   * - abort_pin, abort_pll_lock
     - The abort pin and a lock loss in mid-session, the STATUS bits, a refused start
       while the level stands, and a passing session after it falls.
     - Abort, Starting a session
   * - abort_watchdog
     - The watchdog in a shift pass, a limit of 0, and the quiesce timeout, which
       moves no test control. The functional-safe bound is taken from the first shift
       pulse plus the limit, a few cycles after the watchdog's own start, so that
       check is slightly lenient.
     - Abort, Phases
   * - abort_parity
     - ERR_INJECT in mid-session on seed and golden words aborts with the parity
       class, and the error stands until the word is rewritten.
     - Protected words and parity, Abort
   * - start_refused
     - A start is refused while the pin, the unlocked PLL or a parity error stands,
       and with START and ABORT in one write. An abort while idle does nothing.
     - Starting a session
   * - start_while_busy
     - A start while busy and in RESTORE fails, locked registers refuse writes during
       a session, and the interrupt follows DONE.
     - Starting a session, Locking, Errors, interrupt and alarms
   * - start_config_race
     - A PATTERNS write around a scheduler start is used when it lands before the
       start and refused in the start cycle and later.
     - Locking
   * - start_apb_meets_scheduler
     - An APB start meeting a scheduler attempt starts one session, and the scheduler
       counts the skip.
     - Starting a session, Scheduler
   * - start_scheduler_skip
     - The scheduler fires during sessions and counts its skipped attempts, and
       COUNTER_CLEAR clears the counters.
     - Scheduler, Counters
   * - reset_every_phase
     - A core reset at every cycle of a short session returns every partition-facing
       output to its reset value, an access in the first cycle after reset works, and
       a following session passes.
     - Resets
   * - reset_mid_transfer
     - A core reset in the setup and access phases of APB transfers during a session.
     - Resets, APB slave

   * - review_shared_isolation
     - A mapped-out cluster with a fault on a cell that feeds the shared partition
       leaves the shared signature and the golden shared check untouched, because the
       shared partition's isolation cells are on during the session.
     - Partitions and chains, Integration rules
   * - review_abort_slow_quiesce
     - An abort while a slow acknowledge is awaited withdraws the request at once, and
       aborts in every cycle after the acknowledge reach the functional-safe state
       within 192 cycles.
     - Abort

Cover points
------------

The cover points are cover properties in a module bound into ``wkl_lbist`` next to the
port checker. They look only at the ports, the session configuration and the phase, and
they sample on the falling edge of ``clk_core``, where a partition pulse is seen through
a toggle flop on its gated clock. A capture window is the stretch in SHIFT or CAPTURE
with scan enable low on every partition, and it ends when scan enable rises again. An
abort counts for the phase that the session leaves for RESTORE or RELEASE while an
abort request (``CTRL.ABORT`` write, abort pin, or ``pll_lock`` low) is pending. A
watchdog or parity abort is not visible at the ports, so it does not count. Every point
must be hit by the top-level tests for sign-off.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover point
     - what it shows
     - specification section
   * - ``launch_capture_pair_c``
     - A capture window with exactly two pulses, launch and capture.
     - Capture window
   * - ``single_pulse_capture_c``
     - A window with exactly one pulse in single-pulse mode.
     - Capture window
   * - ``window_settle_min_c``
     - A window with pulses at a settle of 1.
     - Capture window
   * - ``window_settle_max_c``
     - A window with pulses at a settle of 20.
     - Capture window
   * - ``capture_disabled_partition_c``
     - A window in which some partitions pulse and a partition clear in
       ``CAPTURE_ENABLE`` receives no pulse.
     - Capture window
   * - ``macro_hold_c``
     - ``lbist_part_macro_hold`` high on some partition.
     - Capture window
   * - ``pe_force_in_window_c``
     - ``lbist_clu_pe_clk_force`` high in a window with ``PE_FORCE_CAPTURE`` set.
     - Capture window
   * - ``shift_length_min_c``
     - A shift pass ends with L = 1.
     - Shift period
   * - ``shift_length_max_c``
     - A shift pass ends with L = 256.
     - Shift period
   * - ``abort_quiesce_c``
     - An abort in QUIESCE goes to RELEASE.
     - Abort
   * - ``abort_hold_c``
     - An abort in HOLD goes to RELEASE.
     - Abort
   * - ``abort_switch_c``
     - An abort in SWITCH goes to RESTORE.
     - Abort
   * - ``abort_shift_c``
     - An abort in SHIFT goes to RESTORE.
     - Abort
   * - ``abort_capture_c``
     - An abort in CAPTURE goes to RESTORE.
     - Abort
   * - ``abort_check_c``
     - An abort in CHECK goes to RESTORE.
     - Abort
   * - ``quiesce_timeout_c``
     - QUIESCE ends in RELEASE with no abort request, so the timeout ended the wait.
     - Phases
   * - ``core_reset_in_session_c``
     - ``rst_core_n`` asserted while a session runs.
     - Resets
   * - ``scheduler_start_c``
     - A session starts with no ``CTRL.START`` write in the four cycles before.
     - Scheduler
   * - ``apb_error_c``
     - An APB access completes with ``apb_pslverr`` high.
     - APB slave
   * - ``reset_release_order_c``
     - After all partition resets were asserted, the shared partition is released
       first and then clusters 0 to 15 in turn, with no release out of order.
     - Phases

Cases for the hybrid build
--------------------------

These cases come from the review of the plan and wait for the hybrid build. Each will
become a top-level test when the TAP and the tester channels are built.

* A compressed pattern with one unmasked cluster-class X and a fault in another chain
  shows the fault on the output channels, and no MISR, comparator entry or fence bit
  changes.
* A compressed run whose last pattern needs a mask gets it from the mask-only frame
  before the final unload.
* A cube with clashing values in two clusters' copies of one cluster-class cell is
  reported as unencodable.
* A defect common to every cluster, applied with an odd number of clusters in the
  channel cluster-enable register, shows on the channels.
* A core reset of a few cycles while a TAP register access waits for its acknowledge
  completes that access once with a reset status and never executes it a second time.
* With the compressed-mode isolation-off setting, a stuck wire from the shared
  partition into one cluster shows on the channels.

Measured session length
-----------------------

The two full-size tests print the session length from the edge that ends the start
write to the edge on which BUSY is seen low. At seed 1 they measured the following.

=========================================  ======  ===================  ================
make target                                settle  core cycles          limit
=========================================  ======  ===================  ================
``make test-session_full_settle8``         8       4,256,938            4,400,000
``make test-session_full_settle20``        20      4,355,254            4,400,000
=========================================  ======  ===================  ================
