// Session sequencer
//
// The phase register walks a session from the quiesce request through the pattern loop to
// the release, and every unit follows it. The clock controller times each pass, and we
// count passes on its pass_start pulses to tag the response path, time the reseeds and
// mark the last pass. A compressed session loads no seed and waits in SYNC for the
// tester's start word, and it has no snapshots, golden check or fence. An MBIST session
// goes from HOLD to MARCH, where the MBIST controller runs its passes, queries and commit
// with the clocks left functional, and on to RELEASE. A stored-pattern session has the
// fetch unit check the image header in HEADER before the quiesce request, waits in FILL
// for the prefetch buffer after SEED, and takes the trailer's verdict and goldens in
// CHECK. An abort is acted on in the cycle it is seen, and the result with its error
// classes and failed clusters is posted once the accelerator has been released.

module wkl_seq
  import wkl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  cfg_t                                  regs_cfg,
    input  logic                                  regs_seq_start,
    input  logic                                  regs_seq_mbist,
    input  logic                                  regs_seq_stored,
    input  logic                                  regs_seq_abort,
    input  logic                                  report_seq_sched_start,
    input  logic                                  report_seq_sched_mbist,
    input  logic                                  report_seq_sched_stored,
    input  logic                                  sync_abort_pin,
    input  logic                                  sync_pll_lock,
    input  logic                                  regs_seq_parity_error,
    input  logic                                  regs_seq_config_ok,
    input  logic                                  regs_seq_parity_ok,
    input  logic                                  regs_seq_stored_ok,
    output seq_occ_t                              seq_occ,
    input  occ_seq_t                              occ_seq,
    input  sample_t                               occ_sample,
    output tag_t                                  seq_resp_tag,
    output phase_e                                seq_phase,
    output logic                                  seq_prpg_load,
    output prpg_t                                 seq_prpg_seed,
    output logic                                  seq_session_clear,
    input  tag_t                                  misr_seq_tag,
    input  signature_t     [  NUM_PARTITIONS-1:0] misr_seq_signature,
    output snapshot_t                             seq_cmp_snapshot,
    input  vote_t                                 cmp_seq_vote,
    input  cluster_mask_t                         cmp_seq_failed,
    input  logic                                  cmp_seq_busy,
    input  logic                                  cmp_seq_vote_busy,
    input  quiesce_seq_t                          quiesce_seq,
    input  logic                                  decomp_synced,
    input  logic                                  regs_seq_hist_read,
    input  logic           [HIST_INDEX_WIDTH-1:0] regs_seq_hist_index,
    input  master_e                               regs_seq_hist_master,
    output seq_status_t                           seq_regs_status,
    output session_event_t                        seq_report_event,
    output logic                                  lbist_soc_busy,
    // Memory BIST sessions
    output seq_mbist_t                            seq_mbist,
    input  mbist_seq_t                            mbist_seq,
    input  logic                                  mbist_seq_chain_busy,
    output logic                                  seq_mbist_session,
    output logic                                  seq_quiesce_release,
    output logic                                  seq_mbist_start_allowed,
    output mbist_result_e                         seq_regs_mbist_result,
    output logic                                  seq_report_memory,
    output logic                                  seq_report_mbist_start,
    // Stored-pattern sessions
    output logic                                  seq_fetch_start,
    output logic                                  seq_fetch_abort,
    output logic                                  seq_fetch_clear,
    input  logic                                  fetch_seq_header_done,
    input  logic                                  fetch_seq_header_ok,
    input  logic                                  fetch_seq_trailer_done,
    input  logic                                  fetch_seq_trailer_ok,
    input  image_goldens_t                        fetch_seq_goldens,
    input  logic                                  fetch_seq_abort,
    input  logic                                  fetch_seq_cause_set,
    input  logic                                  fetch_seq_drain_busy,
    input  logic                                  fetch_seq_bus_reset,
    input  logic                                  occ_seq_frame_begin,
    input  logic                                  occ_seq_period_taken,
    output logic                                  seq_stored_session,
    output logic                                  seq_stored_start_allowed,
    output logic                                  seq_regs_header_ok,
    output logic                                  seq_report_image
);

  localparam int unsigned PassWidth = PATTERN_WIDTH + 1;
  localparam int unsigned IntervalBits = $clog2(INTERVAL_PATTERNS);
  localparam logic [IntervalBits-1:0] IntervalLastPattern = IntervalBits'(INTERVAL_PATTERNS - 1);

  phase_e phase_q;
  phase_e phase_next;
  logic   phase_change;
  logic   in_session;
  logic   in_loop;

  assign in_session = (phase_q != PHASE_IDLE) && (phase_q != PHASE_RESTORE) &&
      (phase_q != PHASE_RELEASE);
  assign in_loop = (phase_q == PHASE_SHIFT) || (phase_q == PHASE_CAPTURE);

  // HEADER belongs to stored-pattern sessions only
  logic in_header;

  assign in_header = (phase_q == PHASE_HEADER);

  // MBIST run, and its last part, in which an abort changes nothing
  logic mbist_run;
  logic mbist_closing;

  assign mbist_run = (phase_q == PHASE_MARCH);
  assign mbist_closing = mbist_run && (mbist_seq.committing || mbist_seq.done);

  // The configuration is locked from the start to the return to IDLE, so the mode holds
  // for the whole session. The core clears COMPRESSED in the configuration that it hands
  // a stored-pattern session, and puts the header's frame in it.
  logic compressed;
  logic stored_q;

  assign compressed = regs_cfg.compressed;

  // Start qualification
  // The register file's flop covers the parity check and the compare rule. A stale
  // acknowledge refuses the start, so a session never begins with a handshake that the
  // accelerator has not finished.
  // An MBIST start skips the compare rule, and a repair-chain operation refuses both. A
  // stored-pattern start also waits for the drain stage to owe nothing and to be out of
  // the bus reset.
  logic start_allowed;
  logic start_accept;
  logic start_common;
  logic mbist_start_allowed;
  logic stored_start_allowed;
  logic start_mbist;
  logic start_stored;

  assign start_common = (phase_q == PHASE_IDLE) && !sync_abort_pin && sync_pll_lock &&
      !quiesce_seq.ack_stale && !mbist_seq_chain_busy;
  assign start_allowed = start_common && regs_seq_config_ok;
  assign mbist_start_allowed = start_common && regs_seq_parity_ok;
  assign stored_start_allowed = start_common && regs_seq_stored_ok && !fetch_seq_drain_busy &&
      !fetch_seq_bus_reset;
  assign start_mbist = regs_seq_start ? regs_seq_mbist : report_seq_sched_mbist;
  assign start_stored = regs_seq_start ? regs_seq_stored : report_seq_sched_stored;
  assign start_accept = (regs_seq_start || report_seq_sched_start) &&
      (start_mbist ? mbist_start_allowed : start_stored ? stored_start_allowed : start_allowed) &&
      !regs_seq_abort;

  // Start decodes for the ports
  // The scheduler's start arrives late in the cycle and start_accept fans out across the
  // unit, so the starts that leave the unit are decoded again, with each request meeting
  // terms that do not depend on it.
  logic regs_start_ok;
  logic sched_start_ok;
  logic regs_stored_ok;
  logic sched_stored_ok;
  logic port_start;
  logic port_fetch_start;

  assign regs_start_ok = !regs_seq_abort && (regs_seq_mbist ? mbist_start_allowed :
      regs_seq_stored ? stored_start_allowed : start_allowed);
  assign sched_start_ok = !regs_seq_start && !regs_seq_abort && (report_seq_sched_mbist ?
      mbist_start_allowed : report_seq_sched_stored ? stored_start_allowed : start_allowed);
  assign regs_stored_ok = !regs_seq_abort && regs_seq_stored && !regs_seq_mbist &&
      stored_start_allowed;
  assign sched_stored_ok = !regs_seq_start && !regs_seq_abort && report_seq_sched_stored &&
      !report_seq_sched_mbist && stored_start_allowed;
  assign port_start = (regs_seq_start && regs_start_ok) ||
      (report_seq_sched_start && sched_start_ok);
  assign port_fetch_start = (regs_seq_start && regs_stored_ok) ||
      (report_seq_sched_start && sched_stored_ok);

  // Session type, kept after the session for STATUS.MBIST and STATUS.STORED
  logic mbist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_q  <= 1'b0;
      stored_q <= 1'b0;
    end else if (start_accept) begin
      mbist_q  <= start_mbist;
      stored_q <= start_stored && !start_mbist;
    end
  end

  // Abort sources
  logic   watchdog_fire;
  logic   quiesce_timeout;
  logic   release_timeout;
  logic   abort_request;
  logic   abort_accept;
  error_t abort_errors;
  logic   image_abort;

  // The fetch unit's abort covers an error response, a bad record and a bus reset
  assign image_abort = stored_q && fetch_seq_abort;
  assign abort_request = regs_seq_abort || sync_abort_pin || !sync_pll_lock ||
      regs_seq_parity_error || watchdog_fire || image_abort;
  assign abort_accept = in_session && abort_request && !mbist_closing;

  always_comb begin
    abort_errors = '0;
    abort_errors[ERROR_ABORT] = 1'b1;
    abort_errors[ERROR_PARITY] = regs_seq_parity_error && in_session;
    abort_errors[ERROR_WATCHDOG] = watchdog_fire || quiesce_timeout || release_timeout;
  end

  // Pass counting
  logic first_pass_q;
  logic [PassWidth-1:0] pass_q;
  pattern_t unload_pattern_q;
  logic observe_q;
  logic last_pass_q;
  logic pass_before_last;
  logic pass_start;
  logic pass_end;
  logic pass_end_q;

  assign pass_start = in_loop && occ_seq.pass_start;
  assign pass_end = in_loop && occ_seq.pass_end;
  assign pass_before_last = (pass_q == {1'b0, regs_cfg.patterns_m1});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pass_q     <= 1'b1;
      pass_q           <= '0;
      unload_pattern_q <= '1;
      observe_q        <= 1'b0;
      last_pass_q      <= 1'b0;
    end else if (seq_session_clear) begin
      first_pass_q     <= 1'b1;
      pass_q           <= '0;
      unload_pattern_q <= '1;
      observe_q        <= 1'b0;
      last_pass_q      <= 1'b0;
    end else if (pass_start) begin
      first_pass_q     <= 1'b0;
      pass_q           <= first_pass_q ? '0 : pass_q + 1'b1;
      unload_pattern_q <= first_pass_q ? '1 : pass_q[PATTERN_WIDTH-1:0];
      observe_q        <= !first_pass_q;
      last_pass_q      <= !first_pass_q && pass_before_last;
    end
  end

  // Response tag
  // A compressed session observes its unloads on the channels only, so compare stays low
  // and no interval ends.
  logic tag_compare;

  assign tag_compare = observe_q && !compressed;

  always_comb begin
    seq_resp_tag = '0;
    seq_resp_tag.valid = occ_sample.valid;
    seq_resp_tag.observe = observe_q;
    seq_resp_tag.compare = tag_compare;
    seq_resp_tag.last_shift = occ_sample.last;
    seq_resp_tag.interval_end = occ_sample.valid && occ_sample.last && tag_compare &&
        ((unload_pattern_q[IntervalBits-1:0] == IntervalLastPattern) || last_pass_q);
    seq_resp_tag.pattern = unload_pattern_q;
    seq_resp_tag.shift = occ_sample.shift;
  end

  // Reseed schedule
  logic interval_boundary;
  logic reseed_due;
  logic [RESEED_WIDTH-1:0] reseed_countdown_q;
  logic [SEED_INDEX_WIDTH-1:0] reseed_index_q;
  logic [SEED_INDEX_WIDTH-1:0] seed_select;
  logic session_clear_q;

  // With a shift length of 1 a pass starts and ends in the same cycle, so we decide on the
  // reseed one cycle after pass_end, when pass_q already names the pass that ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_end_q <= 1'b0;
    end else begin
      pass_end_q <= pass_end;
    end
  end

  assign interval_boundary = pass_end_q && in_loop && !last_pass_q && !pass_before_last &&
      (pass_q[IntervalBits-1:0] == IntervalLastPattern) && (regs_cfg.reseed_interval != '0) &&
      !compressed && !stored_q;
  assign reseed_due = interval_boundary && (reseed_countdown_q == RESEED_WIDTH'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseed_countdown_q <= '0;
    end else if (seq_session_clear || reseed_due) begin
      reseed_countdown_q <= regs_cfg.reseed_interval;
    end else if (interval_boundary) begin
      reseed_countdown_q <= reseed_countdown_q - 1'b1;
    end
  end

  // Index of the seed that the next reseed loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reseed_index_q <= SEED_INDEX_WIDTH'(1);
    end else if (seq_session_clear || reseed_due) begin
      reseed_index_q <= seq_session_clear ? SEED_INDEX_WIDTH'(1) : reseed_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_clear_q <= 1'b0;
    end else begin
      session_clear_q <= (phase_next == PHASE_SEED) && (phase_q != PHASE_SEED);
    end
  end

  // The decompressor clears the ring itself in compressed and stored-pattern sessions
  assign seq_prpg_load = (session_clear_q && !compressed && !stored_q) || reseed_due;
  assign seed_select = session_clear_q ? '0 : reseed_index_q;
  assign seq_prpg_seed = regs_cfg.seeds[seed_select];
  assign seq_session_clear = session_clear_q;

  // Acknowledge timeouts
  // QUIESCE_TIMEOUT bounds the wait for the acknowledge to rise in QUIESCE, and in RELEASE
  // the time it stays high after the request has fallen. Without the second bound a stuck
  // acknowledge would hold the block busy for good, since the watchdog is off in RELEASE.
  // The release wait is at least ACK_RELEASE_CYCLES whatever the register holds, because an
  // accelerator within its rules may take that long to drop the acknowledge.
  localparam logic [TIMER_WIDTH-1:0] ReleaseWaitMin = TIMER_WIDTH'(ACK_RELEASE_CYCLES);

  logic [TIMER_WIDTH-1:0] ack_wait_cycles_q;
  logic release_entry;
  logic quiesce_entry;
  logic ack_wait_enable;
  logic [TIMER_WIDTH-1:0] ack_wait_cycles_next;

  // A stored-pattern session enters QUIESCE from HEADER, the others with the start
  assign quiesce_entry = (start_accept && !start_stored) ||
      (in_header && (phase_next == PHASE_QUIESCE));
  assign release_entry = phase_change && (phase_next == PHASE_RELEASE);
  assign ack_wait_enable = quiesce_entry || release_entry || (phase_q == PHASE_QUIESCE) ||
      ((phase_q == PHASE_RELEASE) && quiesce_seq.ack_stale);
  assign ack_wait_cycles_next = quiesce_entry ? TIMER_WIDTH'(1) : release_entry ? '0 :
      ack_wait_cycles_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_cycles_q <= '0;
    end else if (ack_wait_enable) begin
      ack_wait_cycles_q <= ack_wait_cycles_next;
    end
  end

  assign quiesce_timeout = (phase_q == PHASE_QUIESCE) && !quiesce_seq.acked &&
      (ack_wait_cycles_q >= regs_cfg.quiesce_timeout);
  assign release_timeout = (phase_q == PHASE_RELEASE) && quiesce_seq.ack_stale &&
      !quiesce_seq.released && (ack_wait_cycles_q >= regs_cfg.quiesce_timeout) &&
      (ack_wait_cycles_q >= ReleaseWaitMin);

  // Watchdog
  logic [TIMER_WIDTH-1:0] watchdog_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_count_q <= '0;
    end else if (phase_q == PHASE_IDLE || phase_change || pass_end ||
                 (mbist_run && mbist_seq.progress) || (stored_q && occ_seq_period_taken)) begin
      watchdog_count_q <= '0;
    end else if (watchdog_count_q != '1) begin
      watchdog_count_q <= watchdog_count_q + 1'b1;
    end
  end

  // The quiesce wait has its own timeout, so the watchdog leaves QUIESCE alone, and it
  // leaves an MBIST session alone once the commit has gone out. It acts in HEADER and FILL
  // and restarts on every period that a stored-pattern session takes.
  assign watchdog_fire = in_session && (phase_q != PHASE_QUIESCE) && !mbist_closing &&
      (regs_cfg.watchdog_limit != '0) && (watchdog_count_q == regs_cfg.watchdog_limit);

  // Golden signature check
  logic in_check;
  logic check_complete;
  logic history_drained;
  cluster_mask_t golden_failed;
  logic shared_mismatch;

  assign in_check = (phase_q == PHASE_CHECK);

  logic trailer_failed;

  wkl_seq_check u_check (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_check_clear          (start_accept),
      .seq_check_active         (in_check),
      .regs_compressed          (compressed),
      .regs_golden_enable       (regs_cfg.golden_enable),
      .regs_compare_enable      (regs_cfg.compare_enable),
      .regs_golden_cluster      (regs_cfg.golden_cluster),
      .regs_golden_shared       (regs_cfg.golden_shared),
      .seq_check_stored         (stored_q),
      .fetch_check_trailer_done (fetch_seq_trailer_done),
      .fetch_check_trailer_ok   (fetch_seq_trailer_ok),
      .fetch_check_goldens      (fetch_seq_goldens),
      .history_check_drained    (history_drained),
      .misr_check_signature     (misr_seq_signature),
      .check_seq_complete       (check_complete),
      .check_seq_failed         (golden_failed),
      .check_seq_shared_mismatch(shared_mismatch),
      .check_seq_trailer_failed (trailer_failed)
  );

  // Header verdict
  // An abort that meets the verdict wins, so the header is taken only without one.
  logic header_refused;
  logic header_accepted;

  assign header_refused = in_header && fetch_seq_header_done && !fetch_seq_header_ok;
  assign header_accepted = in_header && fetch_seq_header_done && fetch_seq_header_ok &&
      !abort_request;

  // Ends of HEADER and CHECK
  // These are named once for the phase register, the session end and the fetch clear,
  // so that synthesis does not rebuild the clear from phase_next, which also carries the
  // late start decode of IDLE.
  logic header_end;
  logic check_end;

  assign header_end = in_header && (abort_request || header_refused);
  assign check_end  = in_check && (abort_request || check_complete);

  // Phase register
  always_comb begin
    phase_next = phase_q;
    case (phase_q)
      PHASE_IDLE: begin
        if (start_accept) begin
          phase_next = start_stored ? PHASE_HEADER : PHASE_QUIESCE;
        end
      end
      // Nothing has been switched yet, so a refusal or an abort ends the session here
      PHASE_HEADER: begin
        if (header_end) begin
          phase_next = PHASE_IDLE;
        end else if (header_accepted) begin
          phase_next = PHASE_QUIESCE;
        end
      end
      PHASE_QUIESCE: begin
        if (abort_request || quiesce_timeout) begin
          phase_next = PHASE_RELEASE;
        end else if (quiesce_seq.acked) begin
          phase_next = PHASE_HOLD;
        end
      end
      PHASE_HOLD: begin
        if (abort_request) begin
          phase_next = PHASE_RELEASE;
        end else if (quiesce_seq.held) begin
          phase_next = mbist_q ? PHASE_MARCH : PHASE_SWITCH;
        end
      end
      // The controller drains an abort itself and ends with done either way
      PHASE_MARCH: begin
        if (mbist_seq.done) begin
          phase_next = PHASE_RELEASE;
        end
      end
      PHASE_SWITCH: begin
        if (abort_request) begin
          phase_next = PHASE_RESTORE;
        end else if (occ_seq.ready) begin
          phase_next = PHASE_SEED;
        end
      end
      PHASE_SEED: begin
        if (abort_request) begin
          phase_next = PHASE_RESTORE;
        end else begin
          phase_next = stored_q ? PHASE_FILL : compressed ? PHASE_SYNC : PHASE_SHIFT;
        end
      end
      // The clock controller starts pass 0 on the fetch unit's fill level and shows the
      // first period's begin, so SHIFT is shown from that edge
      PHASE_FILL: begin
        if (abort_request) begin
          phase_next = PHASE_RESTORE;
        end else if (occ_seq_frame_begin) begin
          phase_next = PHASE_SHIFT;
        end
      end
      PHASE_SYNC: begin
        if (abort_request) begin
          phase_next = PHASE_RESTORE;
        end else if (decomp_synced) begin
          phase_next = PHASE_SHIFT;
        end
      end
      PHASE_SHIFT, PHASE_CAPTURE: begin
        if (abort_request) begin
          phase_next = PHASE_RESTORE;
        end else if (occ_seq.done && last_pass_q) begin
          phase_next = PHASE_CHECK;
        end else begin
          phase_next = occ_seq.capture ? PHASE_CAPTURE : PHASE_SHIFT;
        end
      end
      PHASE_CHECK: begin
        if (check_end) begin
          phase_next = PHASE_RESTORE;
        end
      end
      PHASE_RESTORE: begin
        if (quiesce_seq.restored) begin
          phase_next = PHASE_RELEASE;
        end
      end
      PHASE_RELEASE: begin
        if (quiesce_seq.released || release_timeout) begin
          phase_next = PHASE_IDLE;
        end
      end
      default: phase_next = PHASE_IDLE;
    endcase
  end

  assign phase_change = (phase_next != phase_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (phase_change) begin
      phase_q <= phase_next;
    end
  end

  // Clock controller controls
  logic test_mode_q;
  logic run_q;
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_mode_q <= 1'b0;
      run_q       <= 1'b0;
      busy_q      <= 1'b0;
    end else if (phase_change) begin
      test_mode_q <= (phase_next == PHASE_SWITCH) || (phase_next == PHASE_SEED) ||
          (phase_next == PHASE_SYNC) || (phase_next == PHASE_SHIFT) ||
          (phase_next == PHASE_CAPTURE) || (phase_next == PHASE_CHECK) ||
          (phase_next == PHASE_FILL);
      run_q <= (phase_next == PHASE_SHIFT) || (phase_next == PHASE_CAPTURE) ||
          (phase_next == PHASE_FILL);
      busy_q <= (phase_next != PHASE_IDLE);
    end
  end

  always_comb begin
    seq_occ           = '0;
    seq_occ.test_mode = test_mode_q;
    seq_occ.run       = run_q;
    seq_occ.last_pass = last_pass_q && run_q;
  end

  // Session outcome
  logic aborted_q;
  error_t errors_q;
  logic failed_q;
  logic session_cleared_q;
  logic done_q;
  result_e result_q;
  result_e outcome_result;
  error_t outcome_errors;
  error_t event_errors_q;
  cluster_mask_t event_failed_q;
  logic event_memory_q;
  mbist_result_e mbist_status_result_q;
  cluster_mask_t failed_clusters;
  logic session_done;
  logic aborted;
  error_t errors;

  logic release_done;

  assign release_done = (phase_q == PHASE_RELEASE) && (quiesce_seq.released || release_timeout);
  assign session_done = release_done || header_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
      errors_q  <= '0;
    end else if (start_accept) begin
      aborted_q <= 1'b0;
      errors_q  <= '0;
    end else if (abort_accept || quiesce_timeout || release_timeout || header_refused) begin
      aborted_q <= 1'b1;
      errors_q  <= errors_q | abort_errors;
    end
  end

  // IMAGE_STATUS.HEADER_OK, set as the session leaves HEADER for QUIESCE
  logic header_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ok_q <= 1'b0;
    end else if ((start_accept && start_stored) || header_accepted) begin
      header_ok_q <= header_accepted;
    end
  end

  // MBIST controller hand-off
  // START goes out with the edge that enters MARCH, and DISCARD is asked for once, on the
  // first abort accepted in MARCH or COLLECT. The outcome comes back with done.
  mbist_result_e mbist_result_q;
  cluster_mask_t mbist_fence_q;
  logic mbist_memory_q;
  logic mbist_enter;

  // The HOLD to MARCH step, written out rather than decoded from phase_next, because the
  // controller fans the pulse out to every march counter late in the cycle.
  assign mbist_enter = (phase_q == PHASE_HOLD) && mbist_q && quiesce_seq.held && !abort_request;

  always_comb begin
    seq_mbist         = '0;
    seq_mbist.start   = mbist_enter;
    seq_mbist.discard = mbist_run && abort_accept && !aborted_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_result_q <= MBIST_RESULT_NONE;
      mbist_fence_q  <= '0;
      mbist_memory_q <= 1'b0;
    end else if (start_accept || (mbist_run && mbist_seq.done)) begin
      mbist_result_q <= start_accept ? MBIST_RESULT_NONE : mbist_seq.result;
      mbist_fence_q  <= start_accept ? '0 : mbist_seq.fence;
      mbist_memory_q <= !start_accept && mbist_seq.memory;
    end
  end

  assign failed_clusters = mbist_q ? mbist_fence_q : (session_cleared_q && !compressed) ?
      (cmp_seq_failed | golden_failed) : '0;

  // A release timeout ends the session in the cycle it fires, and so does an abort or a
  // refused header in HEADER, so the outcome takes them beside the registers they also
  // set. An abort that met the MBIST commit on its way out was ignored by the controller,
  // which then reports a completed session.
  logic abort_ignored;

  assign abort_ignored = mbist_q &&
      (mbist_result_q inside {MBIST_RESULT_PASS, MBIST_RESULT_REPAIRED, MBIST_RESULT_FAIL});
  assign aborted = (aborted_q && !abort_ignored) || release_timeout || header_end;
  assign errors = (abort_ignored ? '0 : errors_q) |
      ((release_timeout || header_end) ? abort_errors : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_cleared_q <= 1'b0;
    end else if (start_accept || seq_session_clear) begin
      session_cleared_q <= seq_session_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (start_accept || check_complete) begin
      failed_q <= !start_accept && ((|failed_clusters) || shared_mismatch);
    end
  end

  // A trailer CRC mismatch fails the session without the signature class
  logic crc_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_failed_q <= 1'b0;
    end else if (start_accept || check_complete) begin
      crc_failed_q <= !start_accept && trailer_failed;
    end
  end

  always_comb begin
    outcome_errors = errors;
    if (aborted) begin
      outcome_result = RESULT_ABORTED;
    end else if (failed_q) begin
      outcome_result = RESULT_FAIL;
      outcome_errors[ERROR_SIGNATURE] = 1'b1;
    end else if (crc_failed_q) begin
      outcome_result = RESULT_FAIL;
    end else if (mbist_q && (mbist_result_q == MBIST_RESULT_FAIL)) begin
      outcome_result = RESULT_FAIL;
    end else begin
      outcome_result = RESULT_PASS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= session_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q       <= RESULT_NONE;
      event_errors_q <= '0;
      event_failed_q <= '0;
      event_memory_q <= 1'b0;
    end else if (session_done) begin
      result_q       <= outcome_result;
      event_errors_q <= outcome_errors;
      event_failed_q <= failed_clusters;
      event_memory_q <= mbist_q && mbist_memory_q;
    end
  end

  // MBIST_STATUS.RESULT changes with MBIST sessions only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_status_result_q <= MBIST_RESULT_NONE;
    end else if (session_done && mbist_q) begin
      mbist_status_result_q <= aborted ? MBIST_RESULT_ABORTED : mbist_result_q;
    end
  end

  always_comb begin
    seq_report_event                 = '0;
    seq_report_event.start           = port_start;
    seq_report_event.done            = done_q;
    seq_report_event.result          = result_q;
    seq_report_event.errors          = event_errors_q;
    seq_report_event.failed_clusters = event_failed_q;
  end

  assign seq_report_memory = event_memory_q;
  // ERROR.IMAGE goes with the end of every stored-pattern session that recorded an image
  // cause. The fetch unit's cause-set level also counts an error that it judges in the
  // cycle after an abort stopped it, so it is complete when the event goes out.
  assign seq_report_image = stored_q && fetch_seq_cause_set;

  // Fetch unit hand-off
  // The start goes out with the edge that enters HEADER. The abort follows the accepted
  // abort and the quiesce timeout, and the end of the session stops the unit in every
  // other case.
  assign seq_fetch_start = port_fetch_start;
  assign seq_fetch_abort = stored_q && (abort_accept || quiesce_timeout);
  assign seq_fetch_clear = stored_q && (release_done || header_end || check_end);
  assign seq_report_mbist_start = start_accept && start_mbist;

  // Snapshots and history
  logic [VOTED_COUNT_WIDTH-1:0] intervals_voted;
  logic [HIST_COUNT_WIDTH-1:0] history_count;
  logic history_unrecorded;
  logic [HIST_DEPTH-1:0] history_no_majority;
  logic [HIST_WIDTH-1:0] history_data;
  logic [HIST_WIDTH-1:0] history_data_tap;
  logic history_enable;

  assign history_enable = in_loop || (phase_q == PHASE_CHECK);

  wkl_seq_history u_history (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_history_clear          (seq_session_clear),
      .seq_history_enable         (history_enable),
      .regs_patterns_m1           (regs_cfg.patterns_m1),
      .misr_seq_tag               (misr_seq_tag),
      .misr_seq_signature         (misr_seq_signature),
      .seq_cmp_snapshot           (seq_cmp_snapshot),
      .cmp_seq_vote               (cmp_seq_vote),
      .cmp_seq_busy               (cmp_seq_busy),
      .cmp_seq_vote_busy          (cmp_seq_vote_busy),
      .regs_seq_hist_read         (regs_seq_hist_read),
      .regs_seq_hist_index        (regs_seq_hist_index),
      .regs_seq_hist_master       (regs_seq_hist_master),
      .history_seq_drained        (history_drained),
      .history_seq_intervals_voted(intervals_voted),
      .history_seq_count          (history_count),
      .history_seq_unrecorded     (history_unrecorded),
      .history_seq_no_majority    (history_no_majority),
      .history_seq_data           (history_data),
      .history_seq_data_tap       (history_data_tap)
  );

  // Status
  // The phase register stays in MARCH while the controller runs. COLLECT and COMMIT are
  // shown from the controller's own flags, so that the phase changes on the edges that
  // the queries and the commit leave. The other units get the phase register itself,
  // because none of them tells the three apart and the flags arrive late in the cycle.
  phase_e phase_shown;

  assign phase_shown = !mbist_run ? phase_q : mbist_closing ? PHASE_COMMIT :
      mbist_seq.collecting ? PHASE_COLLECT : PHASE_MARCH;

  always_comb begin
    seq_regs_status                  = '0;
    seq_regs_status.phase            = phase_shown;
    seq_regs_status.busy             = busy_q;
    seq_regs_status.result           = result_q;
    seq_regs_status.start_allowed    = start_allowed;
    seq_regs_status.load_pattern     = pass_q[PATTERN_WIDTH] ? '1 : pass_q[PATTERN_WIDTH-1:0];
    seq_regs_status.intervals_voted  = intervals_voted;
    seq_regs_status.hist_count       = history_count;
    seq_regs_status.hist_unrecorded  = history_unrecorded;
    seq_regs_status.hist_no_majority = history_no_majority;
    seq_regs_status.hist_data        = history_data;
    seq_regs_status.hist_data_tap    = history_data_tap;
  end

  assign seq_phase = phase_q;
  assign lbist_soc_busy = busy_q;
  assign seq_mbist_session = mbist_q;
  assign seq_quiesce_release = mbist_run && mbist_seq.done;
  assign seq_mbist_start_allowed = mbist_start_allowed;
  assign seq_stored_session = stored_q;
  assign seq_stored_start_allowed = stored_start_allowed;
  assign seq_regs_header_ok = header_ok_q;
  assign seq_regs_mbist_result = mbist_status_result_q;

  // Configuration fields read by other units
  logic unused_cfg;
  assign unused_cfg = ^{
      regs_cfg.shift_length_m1,
      regs_cfg.settle,
      regs_cfg.single_pulse,
      regs_cfg.pe_force_capture,
      regs_cfg.low_toggle,
      regs_cfg.capture_enable,
      regs_cfg.macro_bound,
      regs_cfg.static_mask_cluster,
      regs_cfg.static_mask_shared,
      regs_cfg.windows,
      regs_cfg.iso_off,
      regs_cfg.mask_entries,
      regs_cfg.init_cycles,
      regs_cfg.chan_cluster_enable,
      occ_seq.functional,
      mbist_seq.marching
  };

endmodule
