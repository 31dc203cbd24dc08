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
   * - mbist_registers
     - MBIST register reset values (March C- in the table) and stored saturation,
       unmapped gaps and read-only offsets, an MBIST start that the compare rule does
       not hold back, MARCH, COLLECT and COMMIT with every PE clock force on and scan
       enable low, a locked write, a chain shift that refuses starts, chain writes and
       CHAIN_SELECT, an abort in MARCH, and MBIST_SCHED.EVERY 2 over four scheduled
       starts. The memories are fault-free.
     - Memory BIST (Starting an MBIST session, Phases, Repair chain, Abort), Scheduler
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
   * - interval_handoff_full_push
     - Four clusters with chain 9 inverted fail every shift cycle of a two-interval
       session at L = 4, and both interval snapshots still reach the vote and the history.
     - Intervals and history
   * - check_length_lbist, hybrid_check_length_lbist (hybrid)
     - Sessions with N from 6 to 200, L from 1 to 256, settle 1 and 3, launch-capture
       and single pulse, with and without the golden check, reduced compare enables and
       reseeding. Each has its resets asserted on the edge that the CHECK length of
       the specification gives from the last shift pulses of pass N and of the pass
       that ends the interval before the last, including sessions in which the last
       vote waits for the one before it.
     - Result, Phases
   * - check_length_fail_push
     - The same with six clusters that fail every shift cycle, so that the push slots
       are full and entries are dropped. The resets come on the same edge as without
       failures.
     - Result, Cross-cluster compare
   * - check_length_abort
     - A CTRL.ABORT served on the edge on which RESTORE begins ends the session aborted,
       and one served on the edge after it leaves a passing session. Both assert the
       resets on the predicted edge.
     - Result, Abort
   * - check_length_watchdog
     - A WATCHDOG_LIMIT one below the number of edges from P + S to the start of RESTORE
       aborts the session in CHECK with ERROR.WATCHDOG, and one equal to it lets the
       session pass, at settle 1, 3 and 8.
     - Result, Abort
   * - hybrid_check_length_compressed (hybrid)
     - Compressed sessions at settle 1, 3, 8 and 20, one of them over two intervals,
       assert their resets on P + S + 5.
     - Compressed session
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
   * - sched_after_config_write
     - A scheduler attempt with an APB write served 3 edges before it to 2 edges
       after it, one session per offset. The writes clear or set GOLDEN_ENABLE, move
       COMPARE_ENABLE across three clusters with the golden check off, flip a seed
       parity bit through ERR_INJECT, and clear that error by a second flip or by
       rewriting the word. A write before the attempt decides it (a session or a
       counted skip), a locked write in the attempt's cycle or later fails once a
       session has started, and a flip in that cycle or later aborts the session with
       the parity class within 192 cycles. The parity alarm rises on the edge after
       the flip, and started sessions match the model.
     - Starting a session, Locking, Scheduler, Protected words and parity
   * - start_apb_after_config_write
     - The same writes with CTRL.START on the first APB access after them, one and two
       cycles later, and on the accesses before them. A START_ALLOWED read on the
       first access after the write already follows it.
     - Starting a session, Locking, Protected words and parity
   * - start_after_ack_fall
     - A release timeout leaves the acknowledge high, and an APB start or a scheduler
       attempt is served 2 edges before to 2 edges after the first edge that samples
       it low again. Only the starts served after that edge are accepted, and their
       sessions pass.
     - Starting a session, Phases
   * - quiesce_edge_start_sources
     - The quiesce request rises on the edge after BUSY for a CTRL.START and for a
       scheduler attempt, with the acknowledge 1, 2, 5 and 24 edges after it. The
       request stays high until the acknowledge, isolation rises two edges after the
       first edge that samples it, and every session matches the model.
     - Phases, Starting a session
   * - quiesce_edge_timeout
     - An acknowledge that never comes, at QUIESCE_TIMEOUT 0, 1, 2, 3, 5 and 4,096. The
       request rises on Q = BUSY + 1 and falls on Q + T (Q + 1 at 0), nothing else
       moves, BUSY falls two edges after the acknowledge is sampled low, and the
       session ends aborted with ERROR.WATCHDOG, ERROR.ABORT and one COUNT_ABORT.
     - Phases, Session end
   * - quiesce_edge_ack_deadline
     - At QUIESCE_TIMEOUT 3, 4, 7 and 20, an acknowledge first sampled on Q + T - 2
       gets into HOLD and the session passes as the model predicts, and one first
       sampled on Q + T - 1 times out with the request falling on Q + T.
     - Phases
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
   * - review2_parity_error_class
     - A parity error that appears while idle sets ERROR.PARITY, its alarm and the
       interrupt on the edge after the ERR_INJECT write, for seed and golden words. A
       standing error cleared by software stays clear, and another word, or the same
       word going away and coming back, sets it again. Scheduler attempts meeting the
       error are skipped. In mid-session the error also aborts, and in RESTORE it only
       sets the class.
     - Protected words and parity, Errors, interrupt and alarms
   * - review2_ack_stuck
     - An acknowledge that falls in the last cycle of the release wait ends the
       session normally, and one cycle later the session ends QUIESCE_TIMEOUT + 2
       edges after the request fell, aborted with the watchdog class. With the
       acknowledge held, starts from APB and the scheduler are refused, a failing
       cluster is fenced without a fail count, and a start works once it falls.
     - Phases, Starting a session
   * - review2_ack_stuck_abort
     - An abort in SHIFT with the acknowledge held: every other output is functional
       within 192 cycles, and the session ends through the release timeout.
     - Abort, Phases

Cover points
------------

The cover points are cover properties in a module bound into ``wkl_lbist`` next to the
port checker. They look only at the ports, the session configuration and the phase, and
they sample on the falling edge of ``clk_core``, where a partition pulse is seen through
a toggle flop on its gated clock. A capture window is the stretch in SHIFT or CAPTURE
with scan enable low on every partition, and it ends when scan enable rises again. An
abort counts for the phase that the session leaves for RESTORE or RELEASE while an
abort request (``CTRL.ABORT`` write, abort pin, or ``pll_lock`` low) is pending. A
watchdog or parity abort is not visible at the ports, so it does not count. The points
of stored-pattern sessions also read ``IMAGE_STATUS.CAUSE`` and ``SKIP_PERIODS`` as the
register file sees them, and the fetch unit's fill signal and buffer level. A fill counts
as ended by a full buffer when the level had reached the fill mark of 113 words (the
buffer less one burst, plus one), and by the end of the image when it had not. Every point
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
   * - ``stored_skipped_period_c``
     - ``SKIP_PERIODS`` counts up, so a shift period found the buffer empty and was
       skipped.
     - Skipped periods
   * - ``stored_header_refused_c``
     - ``IMAGE_STATUS.CAUSE`` is set to a header cause (WINDOW, IDENT, VERSION, FORMAT,
       SIZE or SETTINGS).
     - Header check
   * - ``stored_record_check_abort_c``
     - ``IMAGE_STATUS.CAUSE`` is set to CHECK.
     - Record check
   * - ``stored_crc_mismatch_c``
     - ``IMAGE_STATUS.CAUSE`` is set to CRC.
     - Trailer and result
   * - ``stored_error_response_c``
     - A beat with SLVERR or DECERR is accepted while a session runs.
     - Image errors
   * - ``stored_error_response_abort_c``
     - ``IMAGE_STATUS.CAUSE`` is set to SLVERR or DECERR.
     - Image errors
   * - ``stored_fill_full_c``
     - FILL ends in SHIFT after the buffer reached the fill mark.
     - Phases of a stored-pattern session
   * - ``stored_fill_image_end_c``
     - FILL ends in SHIFT with the buffer below the fill mark, because it holds the rest
       of the image.
     - Phases of a stored-pattern session

Compressed sessions
-------------------

The hybrid build has its own testbench binary, built from the same harness sources with
``WKL_HYBRID`` defined, and its tests are registered with ``WKL_HYBRID_TEST``. The PLL
model runs TCK near 50 MHz with a slowly drifting period, so its phase against
``clk_core`` keeps moving.

The compressed-session model runs every partition's chains on their own, because with
``ISO_OFF`` the clusters capture different values from the shared partition. For each
pattern it clears the ring generator, applies the init and shift words, loads the
phase shifter outputs, captures through the harness's capture function (three-valued,
with isolation as configured), and predicts every channel word of passes 1 to N with
the bits that an unmasked unknown value reaches. ``comp_model_reference`` checks it
against a plain cycle-by-cycle simulation that walks the frames by their counts and
shares only the capture function with the model.

The tester bus-functional model polls ``STATUS`` until the phase is SYNC, drives the
start word and then one word every four core cycles, and takes Z from its own
schedule. At every core edge it checks ``lbist_tester_strobe``, the output channels
(the model's word from P + 5 to P + 9 and 0 at every other time), and from Z to the
last shift pulse every partition pulse and scan enable against the frame table. A
session that ran to its end must have compared every channel word and seen exactly
2E (N + 1) + (I + L) N strobes. After an abort, a channel word must follow every shift
pulse that still falls and no other, and after a core reset every output is 0. Every
compressed session that runs to its end must leave result pass, no new error class,
FENCE and COUNT_FAIL unchanged, COUNT_RUN one higher, and every SIGNATURE, FIRST_FAIL,
VOTE_FAIL, HIST_STATUS and FAIL_STATUS at 0.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - comp_model_reference
     - The model agrees with the cycle-by-cycle simulation over 24 random
       configurations with X cells, faults, stuck isolation wires, masks and every
       compressed field past its saturation, and the frame example of the
       specification gives 70 periods and 46 words.
     - Compressed session, Decompressor, Mask stream, Output channels
   * - comp_config_regs
     - Reset values, saturation of MASK_ENTRIES and INIT_CYCLES, and both registers
       locked in SYNC.
     - Compressed configuration
   * - comp_patterns
     - Random words through five small configurations (E from 0 to 4, I up to 15,
       single pulse, partial CAPTURE_ENABLE, several CHAN_CLUSTER_ENABLE values).
     - Compressed session, Output channels
   * - comp_full_length
     - One session at L = 256.
     - Compressed session
   * - comp_unequal_lengths
     - Random chain lengths with L set to the longest.
     - Shift period, Output channels
   * - comp_unequal_lengths_no_mask
     - Random chain lengths with E = 0, at settle 1 and 8 in both capture modes, so the
       short chains unload the stimulus of pass N.
     - Decompressor, Output channels
   * - comp_settle
     - The grid holds at settle 1, 8 and 20 in both capture modes, with the start word
       delayed by 0 to 3 cycles and TCK at different phases.
     - Compressed session
   * - comp_lbist_mix
     - LBIST, compressed and LBIST sessions in a row with result, errors, counters
       and FENCE after each, also after a failing LBIST session that fenced a cluster.
     - Compressed configuration, Result
   * - comp_x_mask_stream
     - X cells of both classes masked by stream entries (with junk in bits 31 to 24)
       leave no unknown channel bit.
     - Mask stream
   * - comp_x_unmasked_fault
     - An unmasked cluster-class X beside a stuck-at in another chain of one cluster.
       The fault shows on the channels, and SIGNATURE, FIRST_FAIL and FENCE read 0
       during and after the session.
     - Output channels, Compressed configuration
   * - comp_all_masked
     - A cycle with every chain masked, and a session with every chain masked, give
       channel words of 0.
     - Mask stream
   * - comp_final_unload
     - X cells in the last pattern's response are masked by the mask-only frame of
       pass N, and pass N loads 0 into every chain.
     - Compressed session, Decompressor
   * - comp_odd_clusters
     - A defect in the same cell of all 16 clusters cancels with 16 or 8 clusters in
       CHAN_CLUSTER_ENABLE and shows with 15, 3 or 1.
     - Output channels
   * - comp_iso_off_wire
     - A stuck wire into one cluster's isolation cell shows with ISO_OFF, which keeps
       ``lbist_part_iso`` low through the session, and not with isolation on.
     - Compressed configuration, Integration rules
   * - comp_cube_cases
     - The encoded cubes in ``dv/tests/cases`` (L = 16, L = 32 over 24-cell chains with
       six init words, and L = 256 with 1,500 cells) are driven through the channels.
       After each load every specified cell holds its value in every cluster or in the
       shared partition, and the model loads the same values.
     - Decompressor
   * - comp_abort_register, comp_abort_pins
     - CTRL.ABORT, an ERR_INJECT parity error, the abort pin and a lock loss at grid
       points in SYNC, in mask, init and shift periods, at the launch edge, in the
       capture padding, in the mask-only frame and at the last shift pulse. Each ends
       aborted within 192 cycles with the predicted error classes, a committed launch
       gets its capture pulse, and an abort in RESTORE changes nothing.
     - Abort, Compressed session
   * - comp_reset_phases
     - A core reset at the same grid points, with the outputs at their reset values,
       channels and strobe at 0, and an access in the first cycle after reset.
     - Resets, Resets in the hybrid build
   * - comp_abort_before_sync
     - CTRL.ABORT and a core reset at every cycle from the start write to SYNC.
     - Abort, Resets
   * - comp_sync_watchdog
     - A start word that never comes ends the session through the watchdog, not
       before the limit.
     - Compressed session, Abort
   * - comp_abort_mask_stream
     - N = 2, L = 16, E = 4, I = 4, SETTLE 2 and CHAN_CLUSTER_ENABLE 0x0007, with stream
       entries over every shift cycle of cluster-class chains 10 and 41 and shared chains
       5 and 58. CTRL.ABORT on every edge from P - 3 to P of each shift pulse P of passes
       1 and 2, and on the four edges after the last pulse of each pass. The shift pulses
       up to A + 3 fall and no other, a launch among them gets its capture, and the word
       of each shift pulse reaches the channels masked as the model gives it. A session
       without an abort and aborts in an init and a mask period are the controls.
     - Abort, Mask stream, Output channels

TAP and the two masters
-----------------------

The TAP bus-functional model drives ``tms`` and ``tdi`` right after each falling edge
of ``tck`` and takes ``tdo`` as it stood at the rising edge. It follows the TAP state
on every rising edge, also while a test runs core cycles, checks ``tdo_en`` against
that state in every low phase, checks that ``tdo`` never changes at a rising edge, and
checks every Capture-IR value and the zero bits of every REG_ACCESS capture. Register
accesses from the TAP poll with OP 0 until the status is no longer PENDING. The
expected values come from the register map, the reference model and the rules of
section "Register access from the TAP", never from the design.

Tests that race a reset or an APB access against a TAP access place the event at a
core edge counted from the rising ``tck`` edge that entered Update-DR, and they sweep
that offset across the window in which the outcome changes. The specification's
"Update-DR edge" can be read as the edge that enters Update-DR or the one that leaves
it, so the sweeps take either outcome in the tck cycle between those two edges, and
require the defined one before and after it.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - tap_idcode_bypass
     - IDCODE after ``trst_n`` and after five TMS-high cycles from each of the 16
       states, with a 32-bit register. Every code other than IDCODE, REG_ACCESS and
       STATUS selects a one-bit BYPASS that captures 0. The STATUS TDR after reset
       and the 46-bit REG_ACCESS length.
     - TAP
   * - tap_reg_access
     - Reads and writes of ID, BUILD, the hybrid-only registers, seeds and goldens
       with clean parity, field widths and saturation, ERROR for read-only and
       unmapped offsets, OP 0 and 3, a locked write and a refused start during a
       session. A full scan right after a write issues its own access, and an update
       one shift cycle after the capture that follows a write is ignored while that
       write is outstanding (and would otherwise fail on ID).
     - TAP, Register access from the TAP, Locking
   * - tap_session
     - A passing session and one with a fault in cluster 5, configured, started,
       polled (STATUS TDR and STATUS) and read out through the TAP alone: signatures,
       first fail, vote, history, fail FIFO, RESULT, ERROR, FENCE and the counters
       against the model.
     - TAP, Register access from the TAP, Session
   * - tap_mbist_session
     - An MBIST session started and followed through the TAP: both start bits fail,
       the compare rule does not apply, a locked write fails, the STATUS TDR shows
       MARCH with MEMORY and CHAIN_BUSY clear, and the results read back.
     - TAP, Memory BIST
   * - tap_openocd
     - OpenOCD 0.12 over ``remote_bitbang`` (configuration in ``dv/tests/cases``) finds
       IDCODE 0x1574B001 in its chain scan, reads it again after ``trst``, and writes
       and reads GOLDEN_SHARED through REG_ACCESS. A missing ``openocd`` fails the test.
     - TAP
   * - tap_trst_mid_traffic
     - ``trst_n`` in the middle of a STATUS TDR shift and up to 40 core edges after the
       update of a TAP write, during a session and beside APB reads. The session
       passes as predicted, no APB access fails, and each write took effect once or
       not at all, as the status says.
     - Resets in the hybrid build
   * - tap_trst_after_update, tap_trst_long_after_update
     - H-02: ``trst_n`` at every core edge from 1 to 24 after the update of a write of
       0x89ABCDEF to GOLDEN_CLUSTER, from two old values, held for 1 to 4 cycles and
       for 200 to 400. GOLDEN_CLUSTER is exactly the old or the new value,
       PARITY_STATUS stays clean, and the status is NONE for a cancelled write and
       DISCARDED for one still outstanding at the reset.
     - Resets in the hybrid build
   * - tap_core_reset_mid_access
     - R2-3: core resets of 1, 2 and 5 cycles at every core edge from 1 to 40 after the
       update of a TAP write of GOLDEN_CLUSTER or CTRL.START. The access completes with
       CORE_RESET or OK and is never executed after the reset. A TAP reset and a core
       reset on one write end NONE or DISCARDED. The STATUS TDR during a reset, an
       access issued during a reset, and an IDCODE shift paused across two core
       resets.
     - Resets in the hybrid build
   * - tap_access_after_reset
     - A TAP access on the first ``tck`` edge after ``trst_n``, and an ERR_INJECT flip
       through the TAP whose update sweeps from 125 core edges before to 45 after the
       end of a core reset, beside an APB write in the first cycle after it. The flip
       happens exactly once when the status is OK and not at all with CORE_RESET.
     - Resets, Resets in the hybrid build
   * - tap_config_race
     - A TAP write of GOLDEN_CLUSTER swept across a session start from APB and from
       the scheduler. An OK write is used by the session, and an ERROR write changes
       nothing and the session uses the old value.
     - Register access from the TAP, Locking
   * - start_after_compare_write
     - A TAP write of CTRL.START beside an APB write of COMPARE_ENABLE (golden check
       off) ending 2 edges before to 2 edges after the edge on which the start alone
       is served. When the two meet, the start is served in the next cycle and sees
       the write, so a write to two clusters ends it with ERROR and no BUSY, and one to
       three clusters starts a session that matches the model. A later write is locked
       when the session has started.
     - Starting a session, Register access from the TAP, Locking
   * - start_after_parity_inject
     - The same with an ERR_INJECT flip of a seed parity bit, which refuses the start
       served after it and aborts a session started before it, and with the error
       cleared by rewriting the word or by a second flip, after which the start is
       accepted and the session passes.
     - Starting a session, Protected words and parity, Register access from the TAP
   * - start_after_rule_terms
     - The other terms of the compare rule: GOLDEN_ENABLE beside a TAP start, and
       COMP_CFG.COMPRESSED with two clusters and the golden check off beside a TAP
       start, a scheduler attempt and an APB start. A compressed session that starts
       is seen in SYNC and aborted there.
     - Starting a session, Compressed configuration, Locking
   * - start_apb_after_tap_write
     - The masters the other way round: TAP writes of COMPARE_ENABLE in both
       directions, an ERR_INJECT flip and a rewrite of the flipped word beside an APB
       CTRL.START at the same offsets. A TAP write served in the cycle before the
       start decides it, and one that meets the start is served after it and is locked
       once the session has started.
     - Starting a session, Register access from the TAP, Locking
   * - quiesce_edge_tap_start
     - REG_ACCESS writes of CTRL.START with acknowledge delays from 1 to 24 edges. The
       quiesce request rises on the edge after BUSY and stays high until the
       acknowledge, and every session matches the model.
     - Phases, Register access from the TAP
   * - tap_fifo_two_masters
     - H-03: the case of the review and 200 random LO and HI reads by the two masters
       in turn against the two-master rules, then 160 pairs of reads that meet (the
       results must fit one of the two orders), and history reads through each
       master's own HIST_INDEX, also beside a HIST_INDEX write by the other master.
     - Register access from the TAP
   * - tap_core_reset_seen
     - An outstanding TAP write meets a short or held core reset at every core edge of
       a TCK period, and a capture on the fifth rising edge reads CORE_RESET. The
       STATUS TDR shows CORE_RESET there and reads 0 in bits 11 to 0 once aged. After
       the release, a write issued on edge 3 completes with CORE_RESET and one issued
       on edge 6 or 7 is executed.
     - Resets in the hybrid build, TAP
   * - tap_status_snapshot_age
     - 500 STATUS TDR captures while APB writes change START_ALLOWED and
       ERROR.PARITY 1 to 16 TCK periods apart. Each bit shows a value held within the
       8 TCK periods before the capture edge.
     - TAP
   * - tap_tdo_edges
     - A random walk over the TAP states with core resets and ``trst_n`` pulses.
       ``tdo_en`` is high after a falling edge exactly in Shift-IR and Shift-DR, and
       neither ``tdo`` nor ``tdo_en`` changes at a rising edge or a core edge.
     - TAP
   * - tap_apb_same_cycle
     - APB and TAP writes and reads of IRQ_ENABLE swept around the cycle in which the
       TAP access arrives. A TAP access that meets an APB access is served in the next
       cycle, and the results follow that order.
     - Register access from the TAP
   * - tap_trst_on_acknowledge
     - ``trst_n`` falls on each of the eight rising edges after the issuing edge of a
       write, beside captures that show whether the write is still PENDING there. A
       reset while PENDING ends DISCARDED, and the write takes effect exactly once.
     - Resets in the hybrid build
   * - tap_core_reset_mid_traffic
     - A core reset alone during a session, with APB reads in flight and an IDCODE
       shift in progress. The shift and the last REG_ACCESS outcome survive, held reads
       complete in the first cycle after the reset, and a session through the TAP
       passes afterwards.
     - Resets, Resets in the hybrid build
   * - unit_tap_cdc_ack_reset
     - The crossing alone: ``trst_n`` within 200 ps of each of the 14 ``tck`` edges
       after the register file serves an access, and Test-Logic-Reset on rising edges
       1 to 7. The access is served exactly once, and the status is DISCARDED whenever
       the crossing still reported PENDING when the reset began.
     - Resets in the hybrid build

The proofs ``tap_cdc_access`` and ``tap_cdc_status`` (``make formal``) check the
crossing with both clocks and both resets free in every solver step: no access is lost
or served twice, every outcome is one that the reset table allows, and an outcome once
read holds. The section "TAP crossing" of the formal report lists each property and its
assertion in the bound checker.

Release wait and release stress
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - release_wait_small_timeout, hybrid_release_wait_small_timeout
     - With QUIESCE_TIMEOUT from 0 to 17 and the acknowledge one edge after the
       request, an acknowledge that falls on edge R + T_R ends the session without a
       release timeout, and one that falls on R + T_R + 1 ends it on R + T_R + 2,
       aborted with ERROR.WATCHDOG and ERROR.ABORT. Below 3 the session times out in
       QUIESCE and its release wait follows the same rule.
     - Phases
   * - release_wait_timeout_fenced
     - At QUIESCE_TIMEOUT 3 a cluster fault followed by the release timeout fences
       the cluster without COUNT_FAIL or ERROR.SIGNATURE. Aborts in SHIFT with the
       acknowledge falling on R + 16 and R + 17 end without and with ERROR.WATCHDOG,
       and every other output is functional within 192 cycles.
     - Phases, Abort
   * - release_wait_quiesce_timeout
     - The QUIESCE wait uses the register value. An acknowledge sampled by Q + T - 2
       gets through, one a cycle later makes the block withdraw the request T edges
       after it rose, and at 0 the session ends aborted with only the request moved.
     - Phases
   * - release_abort_early_settle
     - Aborts by CTRL.ABORT and by a parity error from QUIESCE into SHIFT at settle 1
       to 3 in both capture modes reach the functional-safe state within 192 cycles
       and never assert a partition reset on the edge where scan enable falls (V-02).
     - Phases, Abort
   * - release_stress, hybrid_release_stress
     - 700 (hybrid 300) back-to-back short sessions on a fixed seed, with random
       configuration, faults, acknowledge delays and holds inside and beyond the
       16-cycle rule, aborts from every source, core resets and register traffic.
       Each is checked against the model and the release and abort bounds and the
       start rules.
     - Phases, Abort, Starting a session, Resets

Session end
-----------

These tests follow the last edges of a session at the ports and registers, on the
memory BIST harness, for LBIST and MBIST sessions alike. Each takes E, H, R, L and D from
the port log (the first edge that samples the acknowledge high, the edge HOLD begins,
the request's fall, the first edge after it that samples the acknowledge low, and the
fall of ``lbist_soc_busy``), places register reads on chosen edges of identical
sessions, and compares them with the edges of the specification. The outcomes come
from the transaction-level models.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - mbist_end_hold_release_edges
     - At acknowledge delays of 1, 4 and 11 cycles and holds of 0, 3 and 15, HOLD
       begins on H = E + 1, the wrappers, macro write block and (LBIST) isolation engage
       on H + 1, and the next phase begins on H + 3 (START on M = H + 3). An LBIST
       RELEASE frees the wrappers and isolation on B + 1 and drops the request on
       B + 2, an MBIST RELEASE drops them all on B, and BUSY falls on L + 1. STATUS
       reads on H, H + 1, H + 3, H + 4, B, B + 1, D and D + 1 show the phases.
     - Phases, Phases of an MBIST session
   * - mbist_end_posting_edges
     - Seven outcome kinds (MBIST pass with a transient, repaired, fail and aborted in
       MARCH, LBIST pass, fail and aborted), each after a session with another result.
       Reads served on D, D + 1 and D + 2 of every outcome register: STATUS and
       MBIST_STATUS.RESULT change on D, ERROR, FENCE, IRQ_STATUS.DONE, COUNT_FAIL and
       COUNT_ABORT on D + 1, the alarm, fence and interrupt ports on D + 1, and the
       other counters and PASS2 earlier.
     - Session end
   * - mbist_end_read_after_busy
     - The same seven kinds, polled by back-to-back STATUS reads of which the first to
       see BUSY low is served on D + 1, D + 2 or D + 3 and shows the new RESULT. The
       read straight after it returns the whole outcome, register by register.
     - Session end
   * - mbist_hybrid_end_read_after_busy (hybrid)
     - The same seven kinds, polled through the TAP's REG_ACCESS register or APB and
       read straight after through the other master or the same one, at drawn
       acknowledge delays.
     - Session end, Register access from the TAP
   * - mbist_hybrid_end_status_tdr (hybrid)
     - 120 captures of the TAP's STATUS register placed from 10 edges before to 90
       after the end of aborted sessions. Every capture that shows BUSY low also shows
       RESULT aborted and the whole set of new error classes.
     - Session end, TAP
   * - mbist_end_abort_quiesce_hold
     - Every abort source taken on each edge from E - 2 to H + 3, in both session types,
       with the acknowledge held 0 or 9 cycles. Up to H the wrappers never engage and
       the request is low from the next edge. From H + 1 the controls are released on
       the next edge and the request on the one after, and BUSY falls on L + 1. Nothing
       is fenced, no START leaves, the fail map, FIFO and PASS2 stay, and the bound
       holds.
     - Abort, Memory BIST: Abort
   * - mbist_end_watchdog_hold
     - WATCHDOG_LIMIT 1, 2, 3, 4 and 0 in both session types after a session that left
       fails and a fence. Limits 1 and 2 abort in HOLD with the abort edge on H + 1 and
       H + 2, the release edges of an abort in HOLD and the outcome list of the
       specification (result aborted, the watchdog and abort classes alone, the counters,
       FENCE, the fail map, FIFO and PASS2 unchanged). At 3, 4 and 0 an MBIST session
       begins MARCH on H + 3 and completes as the model predicts, and an LBIST session
       reaches SWITCH.
     - Abort, Session outcome
   * - mbist_end_drain_sources
     - Every abort source taken on twelve edges across MARCH and COLLECT of a two-pass
       session at the default stage count. No operation leaves after A_s + 1, DISCARD
       leaves on A_s + 2, the active levels fall on A_s + 2K + 7, RELEASE drops its
       controls on A_s + 3K + 16, BUSY falls on L + 1 and the outcome ports follow on
       the next edge. The fail map, FIFO, PASS2, counters and fence match the model's
       session cut after A_s + 1, and the functional-safe state comes by
       A_s + 3K + 34. An abort on the edge before the first failing READ leaves shows
       its fail-map bit set on A_s + 2K + 7 and its FIFO entry on A_s + 2K + 9.
     - Memory BIST: Abort, Round trip
   * - mbist_end_collar_reset_in_march
     - A power-on reset of one partition's collars on chosen edges of a session that
       repairs a filter file and a shared bank. In HOLD it ends before START and the
       session runs from an empty repair. In MARCH, with the first failing READ still in
       the collar or its fail bit just past it, in pass 2 and before query 0, the collars
       sit out: only the fails already past the collar reach the fail map and the FIFO,
       the session fails with the memory class, the cluster is fenced (a shared bank
       fences nothing), their spares are counted neither kept nor released, and their
       chain segments show UNREPAIRABLE alone. After their last answer the model's
       outcome stands and only their committed repairs are lost.
     - Memory BIST: Abort, Repair state, Session outcome
   * - mbist_end_chain_retired
     - Chain updates that set and clear RETIRED on a filter file and a shared bank. A
       retired spare is not allocated, and a core reset and a fresh analysis keep it.
       Cleared, the spare is free from the next START. Set together with VALID, the
       spare serves its word at once in functional reads and in the next session.
     - Repair chain, Repair state

Memory BIST sessions
--------------------

These tests run on the harness with behavioural macros behind real collars: three
register files per cluster (filter 32 x 16 with two spares, ifmap 12 x 16 without
spares, psum 24 x 32 with four) and two single-port banks in the shared partition
(64 x 64 with two spares, 48 x 64 with three). The depths are small for speed. Faults
are set in the macro models from C++, and three bits of every spare word can be held
stuck by a force from the harness top on the collar's spare storage: bit
(p + 3k) mod W of spare k in partition p, which the older tests use, and the lowest and
the highest bit. The memory BIST model
predicts the command stream, every fail-map bit, FIFO entry and drop, the query answers,
the result, fence, memory class and counters, every committed repair and every macro
word.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - mbist_clean_pass
     - A fault-free session passes, with the exact command schedule, scan enable low and
       ``lbist_chain_scan_in`` unchanged throughout.
     - Memory BIST: Phases, Command schedule
   * - mbist_stuck_at, mbist_transition, mbist_coupling, mbist_decoder
     - Each fault type is found, logged, repaired and committed, and a functional read of
       the repaired address afterwards is served by the spare.
     - Compare and allocation, Commit, Functional access
   * - mbist_spares_exhausted
     - More failing addresses than spares: the extra address stays unrepaired in pass 1
       and its pass-2 fail makes the collar unrepairable.
     - Compare and allocation
   * - mbist_m01_commit_per_collar, mbist_m01_shared
     - One unrepairable collar does not hold back another collar's commit, and an
       unrepairable shared bank fences nothing (M-01).
     - Commit, Session outcome
   * - mbist_pe_gates_closed
     - With the harness's PE gates held closed, a session on fault-free memories passes
       (M-03).
     - Phases of an MBIST session
   * - mbist_transient_everywhere
     - A one-read corruption in every collar in one cycle uses no spare and is counted
       as transient (M-05).
     - Compare and allocation, Session outcome
   * - mbist_failing_spare
     - A failing spare of the starting repair is retired when a free spare takes its
       address and stays in service without one (M-05).
     - Compare and allocation
   * - mbist_spare_stuck_replaced
     - A stuck bit in a committed spare of a register file and of a shared bank fails in
       pass 1. The next free spare takes the address and the stuck one is retired, pass 2
       keeps the new spare because the macro word behind it is still stuck, and
       functional reads of both polarities are served by the new spare (M-05).
     - Compare and allocation, Commit, Functional access
   * - mbist_spare_stuck_no_free
     - The same with both spares committed. The stuck spare stays in service, its pass-2
       fail makes the collar unrepairable, the committed repair is unchanged and the
       stuck spare still serves its address. The cluster is fenced and the shared bank
       fences nothing.
     - Compare and allocation, Session outcome
   * - mbist_spare_retired_after_fresh
     - A spare retired for a stuck bit is left out of the fresh analyses that follow, so
       a second failing address finds no spare. After the collar's power-on reset the
       stuck spare is allocated again and fails in pass 2.
     - Repair state, Compare and allocation
   * - mbist_spare_bit_ends_replaced
     - The lowest and then the highest bit of a committed spare stuck, at both values
       across the 16-, 32- and 64-bit collars, with a free spare. The stuck spare is
       retired and the free one takes its address, kept where the macro cell is still
       stuck and released as transient where it has recovered. Functional reads of both
       polarities never see the stuck bit. A core reset and a fresh analysis keep the
       retired bit, and the power-on reset frees the spare for the next round.
     - Compare and allocation, Repair state, Functional access
   * - mbist_spare_bit_ends_no_free
     - The same stuck bits in a spare of a collar whose spares are all committed. The
       spare stays in service, its pass-2 fail makes the collar unrepairable with the
       committed repair unchanged, and a functional read returns the written word with
       the stuck bit at its value.
     - Compare and allocation, Session outcome, Functional access
   * - mbist_hybrid_spare_bit_ends_replaced, mbist_hybrid_spare_bit_ends_no_free (hybrid)
     - The two tests above on the hybrid build.
     - Compare and allocation
   * - mbist_extra_fail_transient
     - Two stuck cells take a filter file's spares and a third address fails once later
       in pass 1. It stays unrepaired, pass 2 reads it clean and the collar commits. In a
       psum file two stuck cells and two one-read corruptions take the four spares and a
       fifth address fails once. Pass 2 keeps two spares and releases two. The next
       session passes on the committed repairs.
     - Compare and allocation, Commit, Session outcome
   * - mbist_extra_fail_stuck
     - A filter file with a committed spare gets two more stuck cells. The second has no
       spare, fails in pass 2 and makes the collar unrepairable, its committed repair
       unchanged and its cluster fenced, while another cluster's filter file with a
       transient extra address commits both spares in the same session.
     - Compare and allocation, Commit, Session outcome
   * - mbist_extra_fail_shared
     - The shared banks: one runs out of its three spares and its extra address fails
       once, so it commits, and the other runs out of its two and its extra address is
       stuck, so it is unrepairable, raising the memory class and fencing nothing. A
       cluster's repair in the same session is committed.
     - Compare and allocation, Session outcome
   * - mbist_extra_fail_release_timeout
     - A release timeout after a session whose outcome is repaired, with a transient
       extra address and a released spare: the repairs stand and are counted, result
       aborted with only the watchdog and abort classes, COUNT_ABORT and not
       COUNT_FAIL, and no fence.
     - Session outcome, Phases of an MBIST session
   * - mbist_backgrounds_random
     - Every background and both address orders under a random march table.
     - March table, Backgrounds
   * - mbist_fifo_full
     - A full memory fail FIFO and every collar failing in one cycle, with the drops.
     - Memory fail FIFO
   * - mbist_release_timeout
     - The commit stands when the release times out, and the counters count it.
     - Session outcome
   * - mbist_scheduler
     - The scheduler's session types for several values of ``MBIST_SCHED.EVERY``.
     - Starting an MBIST session
   * - mbist_fresh_analysis
     - A second session with FRESH set starts from an empty pending repair, so the first
       session's spare is given up once its macro word has recovered.
     - Repair state
   * - mbist_tap_session (hybrid)
     - A session started and read back through the TAP.
     - Register access from the TAP

Memory BIST aborts, resets and the repair chain
-----------------------------------------------

These tests run on the harness with behavioural macros behind real collars and use the
memory BIST model for every completed session. An aborted session is checked against
the rules of the specification instead, because the model runs completed sessions only:
the aborted outcome follows the fail map read back, and every committed repair, read
through the chain, is the one from before the session. The drain edges are measured at
the collar command ports, the active levels, the PE clock force and the quiesce request,
for the harness's MBIST_STAGES. ``make test`` runs them at the default of 2. The abort,
chain and reset tests were also run by hand on harnesses built with
``TB_MBIST_STAGES=0`` and ``TB_MBIST_STAGES=8``, where the drain edges and the
192-cycle bound hold as they do at 2. The stage tests at the end of the table run in
``make test`` at 0 and 8 register stages only, each stage count on harnesses of its own
that hold these tests alone and have no coverage counters: an in-system harness for
the first two (``mbist_stages_k0`` and ``mbist_stages_k8``) and a hybrid harness for the
last two (``mbist_hybrid_stages_k0`` and ``mbist_hybrid_stages_k8``).

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - mbist_abort_every_phase
     - CTRL.ABORT at every offset of a four-word session with two passes. Before
       MARCH no collar sees a command. In MARCH and COLLECT no operation leaves after
       A + 1, DISCARD leaves on A + 2, the active levels fall on A + 2K + 7 and RELEASE
       begins on A + 3K + 16, nothing is committed and the fence and memory class follow
       the fail map. From COMMIT on the session completes as the model predicts. Every
       abort is functional-safe within 192 cycles and no scan enable rises.
     - Memory BIST: Abort, Command schedule
   * - mbist_abort_sources
     - The abort pin, a lost lock and a parity error in MARCH, each with its classes and
       the same drain.
     - Memory BIST: Abort
   * - mbist_core_reset_keeps_repairs
     - A core reset in pass 1, in pass 2 and in COLLECT keeps every committed repair and
       chain segment and clears the collars' session status. A functional access through
       a repaired collar and an APB access both work in the first cycle after reset.
     - Memory BIST: Abort, Resets
   * - mbist_collar_power_on_reset
     - A power-on reset of one partition's collars, then of all, clears their repairs and
       segments and nothing else. A functional access right after it reaches the macro,
       and the next session repairs again.
     - Repair state
   * - mbist_chain_save_restore
     - Every chain is saved, lost by a power-on reset and restored by shift and update.
       The restored spares serve their words and the next session commits nothing new.
     - Repair chain
   * - mbist_fresh_keeps_retired
     - A restored repair with a retired spare and a valid one, then a session with FRESH
       set: the failing words take free spares and the retired spare stays retired.
     - Repair state, Compare and allocation
   * - mbist_lbist_after_repair
     - An LBIST session after a repair leaves every chain segment and macro word as it
       was (M-02), with no active level or command during it. A collar outside the
       position mask sees the commands of an MBIST session with its active level low and
       its macro, fail bit and repair stay untouched.
     - Integration rules, Collar command
   * - mbist_scan_enable_low
     - During an MBIST session after an LBIST session every scan enable stays low and
       lbist_chain_scan_in keeps its value.
     - Phases of an MBIST session
   * - mbist_start_during_chain_shift
     - An APB and a scheduler start at every offset of a chain shift (M-04): refused
       while CHAIN_BUSY is high, accepted after it, and the bits shifted out match a
       copy of the chain kept by the test.
     - Repair chain, Starting an MBIST session
   * - mbist_edge_abort_at_march
     - CTRL.ABORT, the abort pin, a lost lock and a seed and a golden parity error, each
       taken by the sequencer from three edges before M to two edges after it. Up to M
       (an abort on M included) no START leaves and no active level rises, the wrappers,
       PE clock force and macro write block are released together and the request no
       earlier, nothing is fenced, and the fail map, PASS2 and the memory fail FIFO stay
       as the session before left them. After M the stream drains on the edges of the
       specification and the fail map, cleared on M, holds no READ. Then
       WATCHDOG_LIMIT 1 to 24: the watchdog ends a session only before MARCH, and every
       session that reaches MARCH completes.
     - Memory BIST: Abort, Phases of an MBIST session
   * - mbist_edge_abort_at_commit
     - The same sources taken from F - 3 to F + 1, on the edge the active levels fall and
       on R - 1 and R. Up to F - 2 DISCARD leaves on A + 2 and nothing commits. From
       F - 1 on the session completes as the model predicts, with COMMIT on F, the
       active levels falling on F + 2K + 5 and RELEASE on F + 3K + 14, and a parity
       error adds only its class. Every abort of both tests is functional-safe within
       192 cycles of its edge A.
     - Memory BIST: Abort, Command schedule, Session outcome
   * - mbist_edge_phase_every_cycle
     - STATUS read on every edge of scheduler-started sessions, with and without repair,
       from three sessions on a grid of three cycles each. IDLE up to the attempt,
       QUIESCE at least until the acknowledge is sampled and then HOLD, MARCH from M,
       COLLECT from the first query, COMMIT from COMMIT or DISCARD and RELEASE from its
       edge. BUSY, START_ALLOWED and MBIST follow the phase and ``lbist_soc_busy``, and
       RESULT keeps the previous session's value until BUSY falls.
     - Phases of an MBIST session, STATUS, Command schedule
   * - mbist_edge_release_ports
     - Every port on every edge from COMMIT to the end of a failing session with one
       repair. The active levels fall together on F + 2K + 5. On F + 3K + 14 the PE
       clock force, macro write block and quiesce request fall and the wrappers turn
       transparent, and nothing else moves. BUSY falls after the acknowledge, the fence,
       alarm and interrupt rise together and never before it, ERROR, FENCE and
       IRQ_STATUS agree with them on every edge read, and COUNT_REPAIR steps on the
       RELEASE edge.
     - Phases of an MBIST session, Session outcome, Errors, interrupt and alarms
   * - mbist_edge_start_counters
     - COUNT_RUN, COUNT_MBIST and COUNT_SKIP read on the edges around a scheduler attempt
       that is taken or refused (a session or a chain shift running, the pin high, the
       PLL unlocked), APB starts under the same conditions, and an APB start served on
       the edge of a scheduler attempt of either type: one session of the APB start's
       type, the attempt skipped, and at MBIST_SCHED.EVERY 2 no advance of the type
       count.
     - Starting a session, Starting an MBIST session, Scheduler, Counters
   * - mbist_tap_abort_phases (hybrid)
     - A TAP-started session aborted by a TAP write in QUIESCE, each pass, COLLECT,
       COMMIT and RELEASE, with the drain taken from the DISCARD edge.
     - Memory BIST: Abort
   * - mbist_tap_start_during_chain_shift (hybrid)
     - TAP starts updated at every offset around an APB chain shift (M-04): ERROR while
       the shift runs, and never a session begun inside it.
     - Repair chain
   * - mbist_stages_round_trip
     - A clean pass, then a repair of stuck cells in two cluster collars and a shared
       bank. The command schedule keeps the edges of the stage count, every fail bit and
       query answer enters the block 2K + 4 edges after its READ or QUERY left, the READ
       fails give the model's fail map, FIFO entries and drops, and the repaired
       addresses are served by their spares.
     - Memory BIST: Round trip, Command schedule, Status queries
   * - mbist_stages_abort_phases
     - CTRL.ABORT once in QUIESCE, in HOLD, at the first and last operation of each
       pass, on the PASS2 edge and the edge before it, while the last fail bits return,
       at the first and last query, on the last edge that discards, with COMMIT leaving
       on A + 1, in COMMIT and in RELEASE. The drain takes the exact edges of the stage
       count, the fail map, FIFO entries and PASS2 match the model's session cut after
       A + 1, and every abort is functional-safe within 192 cycles. An abort on the edge
       on which MARCH would begin keeps MARCH from beginning and is checked as one in
       HOLD. An LBIST session runs first, and ``lbist_chain_scan_in`` keeps the value it
       left through every MBIST session.
     - Memory BIST: Abort
   * - mbist_hybrid_stages_tap_abort (hybrid)
     - A session programmed and started through the TAP commits two repairs, and new
       stuck cells in the same collars then fail in every later session. TAP-started
       sessions are aborted in MARCH by a TAP write in each pass (A taken from the
       DISCARD) and by APB writes at the second operation, while the fail bits of pass 1
       return, on the edge before PASS2 and at the last operation of pass 2. The drain
       keeps the edges of the stage count, and the fail map, FIFO, PASS2, counters,
       classes and fence, read through the TAP after the first abort, match the model's
       session cut after A + 1. The committed repairs stay, and a last session matches
       the model in full.
     - Memory BIST: Abort, Register access from the TAP
   * - mbist_hybrid_stages_drain (hybrid)
     - The sweep of ``mbist_end_drain_sources`` at this stage count.
     - Memory BIST: Abort, Round trip

The collar also has its own testbench (``dv/unit/collar``). A reference model of the
collar, written from the specification, predicts every fail bit, query answer, chain
bit, functional read and macro access, and a checker bound to the collar compares them
in every cycle. Directed cases with hand-worked answers come first, then random
sessions with stuck bits and one-read corruptions, chain captures, shifts and updates,
functional traffic, commands with the active level low and each reset alone. It runs
at five sizes: 1R1W and single-port, zero, one, two and four spares, one to sixteen
words per row, and depths of 10, 16, 20, 24 and 300.

Memory BIST random and directed tests
-------------------------------------

These tests draw march tables, backgrounds, depths, position masks and faults from a
fixed seed. A drawn table begins with a write and every read expects the data last
written, so fault-free memories pass and each fail comes from a fault. Faults of all
six macro hook types, and in the in-system tests stuck bits in spare words, are placed
in random collars, and sessions follow each other on one bench so that committed
repairs carry over. An aborted session is predicted from the
session that would have completed: the fails of the operations that left by A + 1 form
the fail map and the FIFO, so the faults are drawn again when that session would drop a
fail. Pass 2 has no setting of its own. It runs whenever pass 1 saw a fail, and the
drawn faults give sessions with and without it.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - mbist_random_sessions
     - Ten random sessions in a row, repair on and off, fresh analysis now and then,
       ERROR and FENCE left set before some (a fenced cluster is tested again), collar
       power-on resets and functional traffic between sessions. Each is checked against
       the model in full, with every chain.
     - March table, Backgrounds, Command schedule, Compare and allocation, Commit
   * - mbist_random_aborts
     - CTRL.ABORT, the pin, a lost lock, a parity error and a quiesce timeout in every
       phase, each followed by a completed session. The fail map, FIFO, PASS2,
       counters, chains with the collars' status, drain edges and the 192-cycle bound
       are checked against the prediction.
     - Memory BIST: Abort, Session outcome
   * - mbist_abort_sweep_predicted
     - CTRL.ABORT at every edge of a short two-pass session, with the same prediction,
       across the PASS2 and COMMIT boundaries.
     - Memory BIST: Abort, Command schedule
   * - mbist_lbist_mixed
     - APB-started LBIST and MBIST sessions in random order, then the scheduler with
       MBIST_SCHED.EVERY at 2 or 3. LBIST sessions leave every MBIST register, chain
       and macro alone, and the counters add up the model's results.
     - Starting an MBIST session, Counters
   * - mbist_random_chain
     - Random chain images, saves and restores around collar power-on resets, sessions,
       a core reset between chain accesses, selects above 16, byte strobes and CHAIN_DATA
       during a shift, and APB starts racing each chain operation: refused exactly while
       CHAIN_BUSY is high, with the operation on the port from W_a + 1.
     - Repair chain
   * - mbist_core_reset_during_chain_operation
     - A core reset at every edge of a chain update and of a chain shift: the update
       counts only once it reached the collars, and the segments keep the shifts done.
     - Repair chain, Memory BIST: Abort
   * - mbist_core_reset_around_commit
     - A core reset on every edge around COMMIT: each collar keeps either its old or its
       new committed repair whole, switching once, K + 1 or K + 2 edges after COMMIT
       leaves (the specification does not give the commit's own edge).
     - Memory BIST: Abort, Commit
   * - mbist_collar_power_on_reset_in_session
     - A collar power-on reset in a retention pause: the cluster's collars sit out the
       rest of the session, which fails with the memory class and fences the cluster,
       their chain segments show UNREPAIRABLE with an empty repair, and another cluster
       keeps its repair.
     - Repair state, Memory BIST: Abort
   * - mbist_scheduler_same_cycle
     - A scheduler attempt meeting an APB MBIST start, a chain shift or an MBIST_DEPTH
       write within three cycles either way, the same cycle included, where the write
       is refused and the session runs over the old depth.
     - Starting an MBIST session, Repair chain, Locking
   * - mbist_repair_disabled
     - REPAIR clear: DISCARD, a kept spare fails its collar, only transients are counted,
       and the DONE and MEMORY interrupts follow their enables.
     - Session outcome, Errors, interrupt and alarms
   * - mbist_locking
     - Every L register refuses writes in MBIST and LBIST sessions, chain writes and
       starts fail, MBIST_SCHED, CHAIN_SELECT and IRQ_ENABLE take writes, and
       MBIST_START with ABORT aborts and fails.
     - Locking, Starting a session
   * - mbist_start_refusals
     - MBIST_START refused with the pin high, the lock lost, a parity error and the
       acknowledge high after a release timeout, and a skipped scheduler attempt that
       does not advance the session-type count.
     - Starting an MBIST session
   * - mbist_fifo_pop_during_session
     - MEM_FAIL_ENTRY read during a session, below and at a full FIFO: entries in
       order, and entries read plus drops account for every fail.
     - Memory fail FIFO
   * - mbist_drop_count_saturates
     - Every collar failing nearly every read saturates the drop count at 0xFFFF.
     - Memory fail FIFO
   * - mbist_watchdog_small_limit
     - A session with a long pause, unequal depths and two passes completes at
       WATCHDOG_LIMIT 4 and 16.
     - Session outcome (watchdog)
   * - mbist_register_fields
     - Field widths of the MBIST registers and COUNTER_CLEAR bits 4 to 6 one at a time.
     - Register map, Counters
   * - mbist_full_depth
     - Class depths of 4,096: the whole address range in both orders, each collar
       taking only its own depth.
     - Positions and classes, Command schedule
   * - mbist_duplicate_spares
     - Two spares on one address: the lower serves reads, both take writes, and a bad
       lower spare is retired while the higher stays in service. The new spare is kept
       only when the macro word behind the serving spare fails in pass 2.
     - Functional access, Compare and allocation
   * - mbist_chain_select_switch
     - A capture of one partition followed by a shift and update of another: each
       control reaches only the selected chain.
     - Repair chain
   * - mbist_register_edges
     - STATUS.PHASE, MBIST_STATUS.PASS2 and the fail map read on every edge around M,
       PASS2, the first query, DISCARD and RELEASE, and CHAIN_DATA, CHAIN_BUSY and
       START_ALLOWED around the end of a shift and of a capture.
     - Phases of an MBIST session, Command schedule
   * - mbist_abort_then_release_timeout
     - An abort in MARCH followed by a release timeout keeps the abort class, adds the
       watchdog class and counts one abort.
     - Session outcome, Phases
   * - mbist_hybrid_random_sessions (hybrid)
     - Random sessions programmed, started and read back through the TAP, through
       both masters access by access, and through APB with a TAP start, with
       COMP_CFG.COMPRESSED set for some, and chains saved through one master and
       restored through the other.
     - Register access from the TAP, Repair chain
   * - mbist_hybrid_fifo_two_masters (hybrid)
     - MEM_FAIL_ENTRY popped by APB and the TAP at once over three sessions of nearly
       one fail per cycle: no entry read twice or out of order, and entries read plus
       drops account for every fail.
     - Memory fail FIFO, Register access from the TAP
   * - mbist_hybrid_random_aborts (hybrid)
     - TAP writes of CTRL.ABORT at random edges, each followed by a completed session,
       with the outcome predicted as in mbist_random_aborts and A taken from the DISCARD.
     - Memory BIST: Abort

Stored-pattern sessions
-----------------------

The stored-pattern model reads the image as the block does, from the memory words, and
feeds the LBIST model with each record's stimulus through the decompressor and each
record's mask-stream entries on top of the static masks and windows. The response path
is then the LBIST one, so the model predicts every signature, history entry, fail
entry, first fail and vote of a stored-pattern session. It has no notion of time, and
skipped periods, which the specification says change no result, cannot change its
prediction. It also checks the header in the specification's order and gives the cause
and the bad address, finds the first bad record and stops the session before that
record's pass, and compares the trailer CRC, skipping the golden check and failing the
session on a mismatch as section "Trailer and result" says. For an abort it stops after
a given number of shift cycles of one pass, with the unloads of those cycles masked,
compacted and compared like any other. The test finds that count from the frame, as
the shift pulses of the schedule up to edge A + 3.

``stored_model_reference`` checks it against a plain cycle-by-cycle run of the image,
which decodes the header again, reads the records through a buffer that runs empty at
random (an empty period moves nothing), computes both CRCs its own way and shares only
the capture function with the model. It runs 24 random images with X cells, faults,
static masks, windows and stream entries, some with a bad record or a bad CRC, each
with and without the empty buffer. It also checks the CRC-32 and CRC-16 of "12345678",
the header checks and bad words of every cause, the worked example of the
specification, and the tests' own image builder against that example and against the
model's image writer.

The top-level tests run on the harness's AXI4 read slave, whose protocol monitor runs
in every test and fails it on any breach by the master (ARVALID or its payload changing
before ARREADY, a 4 KB crossing, more than 8 bursts or 128 beats owed, RREADY low with a
beat owed, a burst outside the window, ARCACHE or ARPROT other than IMAGE_CFG). Every
session that the model predicts is checked as in the LBIST tests, and also for
IMAGE_STATUS (cause and header accepted), the bad address, SKIP_PERIODS where a test
requires 0, ERROR with the image class, the counters and STATUS.STORED.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - stored_model_reference
     - The model agrees with the cycle-by-cycle run of the image, and with the worked
       example.
     - Image format, Frame, Record check, Trailer and result
   * - stored_smoke
     - One short session (4 patterns of 16 cells, one mask entry, latency 8) passes end
       to end with every register, counter and signature the model predicts, no skipped
       period, and every memory word of the image read once.
     - Stored-pattern sessions
   * - quiesce_edge_stored
     - The quiesce request of a passing session rises after the edge that takes the
       last header word and no later than the edge after the first data address, and
       stays high until the acknowledge. The specification ties the edge that accepts
       the header to no port event, so the test bounds Q and does not pin it.
     - Phases, Phases of a stored-pattern session, AXI4 read master
   * - stored_latency_1, stored_latency_256, stored_latency_1024
     - A full session of 64, 128 and 192 patterns from a memory of that latency, with
       random windows, static masks, stream entries, IMAGE_CFG and a window larger than
       the image, passes with no skipped period, and every memory word of the image is
       read exactly once in ascending order. The accelerator acknowledges on the first
       cycle, so the 1,024-cycle case is design review P-04.
     - AXI4 read master, Phases of a stored-pattern session, Skipped periods
   * - stored_latency_4000
     - The same image with a faulty cluster at latency 1 and at 4,000 with a random
       spread and gaps between beats: the slow run skips periods and leaves the same
       signatures, fail entries, first fails, votes and history as the unstalled one.
     - Skipped periods
   * - stored_no_mask_short_chains
     - Sessions with E = 0 and random chain lengths up to L, at settle 1 with a single
       pulse (no window cycle before pass N), at settle 8 and at settle 20, from a memory
       of latency 1: every result is compared with the model, which takes the stimulus
       of pass N as 0.
     - Decompressor, Phases of a stored-pattern session
   * - stored_frame_timing
     - The image of the worked example at S = 8: the shift pulses of passes 1 and 2 fall
       43 to 55 and 82 to 94 edges after the last shift pulse of pass 0.
     - Frame
   * - stored_fill_phase_full, stored_fill_phase_image_end
     - STATUS.PHASE read through APB shows FILL after SEED, and the first SHIFT or
       CAPTURE read comes with at least 113 image words returned, or with every word of
       an image of fewer words. The first image has 410 words at latency 1,024, the
       second 48 words at latency 600, and both sessions pass as the model predicts.
     - Phases of a stored-pattern session
   * - check_length_stored, hybrid_check_length_stored (hybrid)
     - Stored-pattern sessions whose trailer is in the buffer early, at latency 1, 300
       and 1,024, have their resets asserted as in an LBIST session. With the image's
       last words held back past pass N and then sent one at a time, or all K back to
       back, the resets come on the edge that the trailer bound gives from the edge of
       the last beat, at its lower or upper end where the specification says so. With
       a trailer CRC mismatch the golden check is skipped and RESTORE follows D by one
       edge.
     - Result, Trailer and result
   * - stored_faulty_cluster
     - A fault that appears in cluster 9 before the capture of pattern 90 is named by
       FIRST_FAIL (pattern 90), VOTE_FAIL (interval 1) and FENCE.
     - Response path
   * - stored_xmask_stream
     - X cells in both classes masked only by the image's mask stream, with no static
       mask or window. The model without the stream cannot predict the signatures,
       and with it every signature matches.
     - Response path, Mask stream
   * - stored_header_refused
     - A refused header of every kind (window past the top of the address space,
       identifier, version, reserved bits in four words, I and E out of range, an image
       over IMAGE_SIZE) and every response setting that differs from its register
       (design review P-03): the session ends from HEADER with the cause and bad address,
       aborted with the image and abort classes, the quiesce request never rises, no
       partition-facing output changes, and no burst past the header is issued.
     - Header check, Image errors
   * - stored_record_check
     - A mask bit of record 70 that would unmask an X cell, a wrong pattern number, a
       bad record 0, a bad mask-only record and a bad check word each abort with causes
       CHECK or NUMBER, no fail entry, no fence and the MISRs as the passes before the
       record left them (design review P-02).
     - Record check
   * - stored_crc_mismatch
     - A CRC mismatch with wrong goldens, with a faulty cluster and with GOLDEN_ENABLE
       clear fails the session with the image class, no golden check and the
       cross-cluster failures fenced. A good CRC with GOLDEN_ENABLE clear is the control.
     - Trailer and result
   * - stored_error_response
     - SLVERR and DECERR on header, record and trailer beats: cause, bad address, result
       aborted, the accelerator never requested for a header beat and functional-safe
       within the bound of the erroring beat otherwise, then a good session.
     - Image errors
   * - stored_silent_memory
     - A memory that stops answering from the start, after the header and in the
       pattern loop: the watchdog ends the session in HEADER, FILL and SHIFT, a
       stored-pattern start is refused while beats are owed, an LBIST session passes
       meanwhile, and after the drain a stored-pattern session passes.
     - Phases of a stored-pattern session, AXI4 read master
   * - stored_abort_phases
     - CTRL.ABORT at the first, middle and last cycle of every phase and at every cycle
       from HOLD to FILL, and three aborts while periods are being skipped: result
       aborted before RESTORE and pass after it, the functional-safe state within the
       bound, BUSY low within 4 cycles of an abort in HEADER, no burst after the abort
       beyond an address already offered, and later sessions pass.
     - Abort of a stored-pattern session
   * - stored_abort_handshake
     - CTRL.ABORT and the abort pin at every cycle from five before to two after three
       address handshakes, with ARREADY held low for three cycles, each followed by a
       session on another image that must read its own header (design review P-05).
     - Abort of a stored-pattern session, AXI4 read master
   * - stored_abort_mask_stream
     - N = 4, L = 8, I = 4, E = 2 and SETTLE 5, with the stream entry 0x00070029 in every
       record as the only mask, over chain 10, whose cells capture unknown values that
       differ between clusters. CTRL.ABORT at the same offsets around each shift pulse of
       passes 1 to 4. The shift pulses up to A + 3 fall and no other, a launch among them
       gets its capture, and FENCE, the fail FIFO, FIRST_FAIL, VOTE_FAIL and every
       SIGNATURE equal the model stopped after those pulses. A session without an abort
       and aborts in init and mask periods are the controls.
     - Abort, Response path, Mask stream
   * - stored_core_reset_drain
     - A core reset with 64 or more beats owed at latency 1,024, and one with a silent
       memory and an address offered: DRAIN reads 1 in the first cycle after the reset,
       a stored-pattern start is refused, an LBIST session passes, and after the drain
       the next stored-pattern session passes (design review P-01).
     - Resets of a stored-pattern session
   * - stored_bus_reset
     - A bus reset in HEADER, FILL, SHIFT and CHECK aborts with cause BUS_RESET, refuses
       starts while it lasts, and a start in the first cycle in which ``BUS_RESET`` reads
       0 again passes. In an LBIST session and while idle it changes nothing.
     - Resets of a stored-pattern session
   * - stored_abort_error_beat
     - A SLVERR beat accepted in the passes on edge X and a CTRL.ABORT taken on each edge
       from X - 3 to X + 3. The error is recorded (ERROR 0x28, cause 7, the beat's
       address) when the abort is taken on X or later, and dropped with its beat
       (ERROR 0x08, cause 0) when it is taken before X.
     - Requests that meet, Image errors, Abort
   * - stored_bus_reset_check_end
     - N = 2, L = 6, I = 4, E = 1 at a memory latency of 4. A CTRL.ABORT on each edge
       around the end of CHECK, then ``rst_axi_n`` falling before each edge from 24
       before to 10 after the last one on which the abort was still taken. Every session
       is either aborted with ERROR 0x28, cause 12 and COUNT_ABORT incremented, or
       completed with no cause and no error, and the aborted edges all come first.
     - Resets of a stored-pattern session, Image errors
   * - stored_error_beat_check_end
     - An image longer than the prefetch buffer, with the burst that holds the trailer
       answered late, so that a SLVERR on either trailer word arrives from 8 edges before
       CHECK to 80 after it, with the golden check on and off. CHECK waits for the
       trailer, so every case aborts with cause 7 and the beat's address.
     - Image errors, Trailer and result
   * - stored_scheduler
     - MBIST_SCHED.EVERY 2 and STORED_SCHED.EVERY 4 give LMLMSMLMSM over ten slots, each
       session passing, and with IMAGE_SIZE 0 the refused stored-pattern slot is used
       and counted in COUNT_SKIP.
     - Scheduler
   * - stored_hybrid_latency_1024, stored_hybrid_faulty_cluster, stored_hybrid_record_check
       (hybrid)
     - The tests of the same names in the hybrid build.
     - as above
   * - stored_hybrid_tap (hybrid)
     - A tester compressed session, a stored-pattern session started through the TAP
       with random words on the input channels, the output channels 0 and the strobe
       low throughout, ISO_OFF refusing the start from both masters, the STATUS TDR's
       IMAGE and STORED_ALLOWED bits, and a compressed session after it.
     - Stored-pattern sessions in the hybrid build
   * - stored_random_sessions, stored_hybrid_random_sessions (hybrid)
     - Eight short sessions on a fixed seed, with N from 1 to 130, L from 1 to 64, I from
       4 to 15 and E from 0 to 4, random chain lengths, static masks, window entries,
       capture settings, compare enables and stream entries, and a random image base
       and window. Each memory has a latency of 1 to 2,000 cycles with random gaps
       between beats and random ARREADY back-pressure, except every third, which stays
       inside the budget and must skip no period. Some sessions have a faulty cluster,
       and some an X cell that no register masks, covered by the mask stream alone.
       Every result is compared with the model, and every image word is read once, in
       order.
     - Stored-pattern sessions, Skipped periods, Response path
   * - stored_random_errors, stored_hybrid_random_errors (hybrid)
     - Each of eight faults twice, in random order, on random sessions: a bad header
       field or a register that the header does not repeat, a flipped mask bit, a wrong
       record number, a corrupted trailer golden or CRC word, an error response on a
       random beat, a bus reset, a core reset with beats owed, and an abort from
       CTRL.ABORT or the pin. The timed faults fall at a random cycle while at least
       eight image words are still to come, so the session is between HEADER and CHECK.
       The image faults are predicted in full by the model. The timed faults are
       checked for result, ERROR, cause, bad address, HEADER_OK where the beats read
       fix it, counters, FENCE, fail entries and the abort bound. After each, a clean
       random session must match the model, so no state leaks from one session into
       the next.
     - Image errors, Abort of a stored-pattern session, Resets of a stored-pattern
       session

Synthesized netlist
-------------------

``make gls`` (outside CI) synthesizes both builds as ``make synth`` does, and the
collar at each of the five sizes that the harness places (``make gls-collars``, with the
recipe and layout configuration of ``make synth-collar``). It then runs four checks on
each build's netlist, with the five collar netlists, the ASAP7 cell models and the
register-file macro model. Each collar netlist is renamed after its size (for example
``wkl_gls_collar_32x16``), and ``dv/gls/wkl_gls_collar.sv`` stands in for
``wkl_mbist_collar`` and places the netlist whose parameters match, so the harness
sources are the ones that ``make test`` builds. A collar with any other parameter set
stops the build.

``gls_reset_wkl_lbist_insys`` and ``gls_reset_wkl_lbist_hybrid`` start the block and
collar netlists from unknown values in Icarus. Every partition gets the collars of the
harness behind the harness's register stages, and the accelerator side of every collar
is idle. The collars' power-on reset is released two cycles before ``rst_core_n``. Every
block output must be at its reset value at the end of reset and known in both clock
phases for 64 cycles after it, with each partition clock equal to ``clk_core``. Among
them are the MBIST-active levels and the command valid bits, which must be 0, and the
repair-chain controls. Every collar's fail bit and macro enables must be known and 0,
and its chain output known, over the same samples. ``rst_axi_n`` is released three cycles
after ``rst_core_n``, and the AXI4 inputs stay idle. The read master's outputs must be at
their reset values, with ``lbist_axi_rready`` rising at the third edge after the bus reset
is released. After the 64 cycles a bus reset alone is applied for six cycles with
``rst_core_n`` high, and every output is checked through it and for 16 cycles after it.

``gls_sim_wkl_lbist_insys`` and ``gls_sim_wkl_lbist_hybrid`` run ``compare_one_fault``
of the harness on the netlist in Verilator, and ``gls_mbist_wkl_lbist_insys`` and
``gls_mbist_wkl_lbist_hybrid`` run ``mbist_stuck_at``. ``gls_stored_wkl_lbist_insys``
and ``gls_stored_wkl_lbist_hybrid`` run ``stored_smoke``, a stored-pattern session of four
patterns read through the harness's AXI4 memory and checked against the model, so the
fetch unit, the decompressor control and the stored-pattern frames run on gates in
both builds. The block netlist sits in the
harness top in place of the RTL, with the collar netlists and behavioural macros on
every partition. There the flops and clock gates use the project's functional models
(``dv/gls/asap7_seq_models.v``) and the combinational cells the library's models,
because Verilator turns the library's flop tables into blocking updates in no fixed
order, so flop-to-flop paths would race. A collar netlist has no spare array for the
harness to force, so these builds have no spare-word fault hooks, and no test that sets
a spare fault can run on them.

Cases for the hybrid build
--------------------------

These cases come from the review of the plan and wait for the hybrid build. Each will
become a top-level test when the TAP and the tester channels are built.

* A cube with clashing values in two clusters' copies of one cluster-class cell is
  reported as unencodable.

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

Cube encoding
-------------

``make encode`` draws 1,000 random cubes of 1,500 specified bits over the 31,744
distinct stimulus cells and encodes each for 16 channels at four init words with two
solvers that share only the constant tables. galois works on the 64-bit ring generator
state one shift cycle at a time. A forward pass keeps the states that meet the cube so
far as the solutions of a linear system, and a backward pass picks the channel word and
the predecessor state of every cycle. The second solver is a packed Gaussian
elimination over the whole system of 4,160 injected bits, the one that also writes the
encoded cube cases. Both must give every cube the same verdict, and every solution of
either must load its cube when its words are run through a plain bit-by-bit simulation
of the decompressor. Where the packed elimination finds a cube unencodable, galois also
checks that the rows it names cancel while their values do not. The figure is the
galois count, and the run fails below the target or on any disagreement.

=======================================  ============  ===========================
figure                                   target        measured by ``make encode``
=======================================  ============  ===========================
cubes that galois encodes                at least 95%  100.0% (1,000 of 1,000)
cubes on which the two solvers agree     every one     1,000 of 1,000
=======================================  ============  ===========================

Pattern fetch unit
------------------

``unit_fetch`` tests ``wkl_fetch`` on its own, built with its bound checkers, at the
default address width of 40 bits, and ``unit_fetch_a32`` runs the same tests at the
smallest width of 32 bits. A C++
bench drives the unit's ports from its port list. The harness's AXI4 read slave model
serves the bus from a sparse memory, with a programmable read latency, random gaps
between beats, random ARREADY back-pressure or a fixed ARREADY wait, error responses on
chosen words and a silent mode, and it resets with ``rst_axi_n``. Its protocol monitor
fails a test at the first rule that the master breaks: ARVALID withdrawn or its payload
changed before ARREADY, a burst that crosses 4 KB, leaves the window or is not INCR of
8-byte beats on ID 0, more than 8 bursts or 128 beats owed, RREADY low while a beat is
owed, or ARVALID high in the bus reset. The bench also checks after every edge that the
drain flag follows the offered address and the owed beats of that edge and the two
before it, that the bus reset status follows the pin as its synchronizer allows, and
that nothing crosses the bus before the drain stage leaves a bus reset.

A stand-in for the sequencer and the decompressor control starts the session, waits for
the header verdict and the fill, and then walks the frame that the accepted header gives:
one request in the first cycle of every mask, init and shift period, a retry in the next
period when no word is there, the first shift period of each pass skipped (and told to
the unit as a skipped period) while its record is not checked, a capture window between
passes, and the trailer verdict after the final unload. It aborts on the unit's image
error and on its own time limits, and ends every session with the clear. Images come
from the model's image writer, and the expected bursts, words, verdicts, causes and bad
addresses from the interface specification.

Every run starts from random flop values with both resets low. A flop whose random
value already holds its reset net low sees no falling edge in simulation and takes its
reset value on the first clock edge, so the bound checkers and the bus monitor do not
judge that first edge. They run on every edge after it.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it shows
     - specification section
   * - axi_slave_model
     - The slave model against a plain C++ master: the latency of the first beat,
       beats in order under gaps and back-pressure, the fixed ARREADY wait, error
       responses on chosen beats, a silent memory that answers late, and a bus reset
       that drops what is owed. The monitor catches each broken rule alone and passes 8
       bursts of 16 beats at a 4 KB boundary.
     - AXI4 read master
   * - image_model_example
     - The image writer gives the worked example word by word, and random images of
       every field extreme read back by bit position with their check words, padding
       and CRC-32. Each corruption helper breaks exactly its own check.
     - Image format, Worked example
   * - fetch_header_accept
     - Headers with random response settings are accepted at bases on and off 4 KB
       boundaries (the header split in two bursts), with spare window, with noise in
       every register field that the check must ignore, with window entries that mask
       nothing, and with a window that ends exactly at the top of the address space.
       Every word of the image is read once, in the bursts the specification gives,
       and no data burst comes before the header is accepted.
     - AXI4 read master, Header check
   * - fetch_header_refusals
     - Each cause of the header check (WINDOW, IDENT, VERSION, FORMAT, SIZE, SETTINGS)
       with its bad address, every reserved field, the order of the checks when two
       fail, and the lowest failing word. A refused header delivers no word and is
       followed by no data burst.
     - Header check, Image errors
   * - fetch_stream_order
     - Images at the extremes of N, L, I and E deliver exactly the mask, init and shift
       words of the frame in record order, never the pattern number, check word,
       padding or the unused words of record N.
     - Frame, Image format
   * - fetch_record_check
     - A flipped mask bit, a wrong check word and a wrong pattern number, in record 0, a
       middle record and record N: causes CHECK and NUMBER with their bad addresses, an
       abort, and no word after the record's mask words. Every case runs again with the
       sequencer aborting in the cycle after the bad record shows, and the cause must
       still be recorded.
     - Record check, Image errors
   * - fetch_trailer_crc
     - A change in a shift word, an init word, a mask word with its check word resealed,
       an unused word of record N, padding, either golden or the CRC word fails the
       trailer check with cause CRC and no abort, with the goldens as stored.
     - Trailer and result, Image errors
   * - fetch_latency_1, fetch_latency_256, fetch_latency_1024
     - At a read latency of 1, 256 and 1,024 cycles with one beat per cycle, the fill
       waits for 113 words or the whole image and no period is skipped after it.
     - AXI4 read master, Phases of a stored-pattern session, Skipped periods
   * - fetch_latency_4000
     - At 4,000 cycles periods are skipped, the words stay right and SKIP_PERIODS
       counts every skipped request.
     - Skipped periods
   * - fetch_gaps_backpressure
     - Random gaps between beats, ARREADY low 70% of the time and a latency spread of
       300 cycles, with images at random bases.
     - AXI4 read master
   * - fetch_error_responses
     - SLVERR and DECERR on header words 0, 7 and 15, on records 0, 3 and N and on both
       trailer words: the cause and the beat's address one edge after its handshake,
       and an abort for every beat after the header.
     - Image errors
   * - fetch_silent_memory
     - A memory that takes the header address and never answers keeps the drain busy
       after the abort until it answers. One that falls silent in the loop starves it,
       and a bus reset then empties the drain stage.
     - AXI4 read master, Skipped periods, Resets of a stored-pattern session
   * - fetch_abort_in_flight
     - Aborts in the header wait, the fill, the loop and the trailer wait at a latency
       of 1,024 cycles: no burst after the abort, every owed beat accepted and dropped
       (in half the cases with error responses, which raise nothing), the drain empty
       after the last, and the next image at the same base read right.
     - Abort of a stored-pattern session
   * - fetch_core_reset_owed
     - P-01: a core reset alone in the loop at a latency of 1,024 cycles, with about
       four bursts owed, and one while the header address waits for ARREADY. The address stays offered, the beats are dropped, and
       a session started in the first cycle after the drain empties reads a new image
       at the same base.
     - Resets of a stored-pattern session
   * - fetch_bus_reset
     - A bus reset alone in the header wait, the fill, the loop and the trailer wait:
       cause BUS_RESET with bad address 0, an abort, nothing on the bus until the
       drain stage leaves reset, and a session started as soon as the bus reset status
       reads 0 again.
       A bus reset while idle with beats owed empties the drain stage and is no error.
     - Resets, Resets of a stored-pattern session
   * - fetch_abort_around_handshake
     - P-05: an abort on each edge from 7 before to 3 after the handshake of a data
       burst whose address waits 4 cycles for ARREADY. The address stays until its
       handshake, a handshake on the abort edge is owed, and the next session passes.
     - Abort of a stored-pattern session
   * - fetch_abort_on_header_accept
     - An abort taken one edge before, on and one edge after the edge on which the
       header is accepted. The abort wins on and before that edge: no verdict after it,
       HEADER_OK clear and no data burst.
     - Requests that meet, Abort of a stored-pattern session
   * - fetch_first_cycle_after_reset
     - A session started in the first cycle after a core reset, and in the first cycle
       in which the bus reset status reads 0 again after a bus reset of one to three
       cycles.
     - Resets, Resets of a stored-pattern session
   * - fetch_levels_after_reset
     - After the power-on reset, and after a core reset that follows a complete
       session, no header verdict, fill, record verdict, trailer verdict or abort shows
       for eight cycles before the next start.
     - Resets
   * - fetch_error_on_abort_edge
     - An abort taken one edge before, on and one edge after the acceptance of an error
       beat, on header word 15 and on a data beat, and around the edge on which a record
       with a wrong pattern number is found bad. On and after that edge the cause and
       the bad address are recorded on the next edge, and the cause-set flag is high in
       the cycle after the abort edge. A session started in the cycle after an abort
       that ends HEADER on the last header beat runs clean.
     - Requests that meet, Abort, Image errors
   * - fetch_bus_reset_at_end
     - A bus reset seen two and one edges before the end of the session aborts it with
       cause BUS_RESET. Seen on the end edge or later, it leaves no cause, no error and
       no abort pulse, and the session completes.
     - Image errors, Abort

Every test ends with the monitor's verdict and the drain checks, and a test with several
cases runs them all and names every one that failed. ``make test-unit_fetch-NAME`` runs
one test. Run by hand with ``+fetch_trace``, the binary prints the ports at every edge.
