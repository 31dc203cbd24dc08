// Bound checker for wkl_seq
module wkl_seq_checker
  import wkl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_seq_abort,
    input logic                             sync_abort_pin,
    input logic                             sync_pll_lock,
    input logic                             regs_seq_parity_error,
    input logic                             start_allowed,
    input logic                             start_accept,
    input logic                             watchdog_fire,
    input logic                             release_timeout,
    input logic                             compressed,
    input logic                             decomp_synced,
    input logic                             ack_stale,
    input logic                             released,
    input logic           [TIMER_WIDTH-1:0] quiesce_timeout,
    input phase_e                           seq_phase,
    input phase_e                           status_phase,
    input seq_occ_t                         seq_occ,
    input logic                             occ_pass_end,
    input logic                             seq_prpg_load,
    input logic                             seq_session_clear,
    input logic                             tag_valid,
    input logic                             tag_observe,
    input logic                             tag_compare,
    input logic                             tag_last_shift,
    input logic                             tag_interval_end,
    input logic                             snapshot_valid,
    input logic                             cmp_seq_vote_busy,
    input session_event_t                   seq_report_event,
    input logic                             lbist_soc_busy,
    input logic                             mbist_session,
    input logic                             start_mbist,
    input logic                             mbist_start_allowed,
    input logic                             mbist_start,
    input logic                             mbist_discard,
    input logic                             mbist_committing,
    input logic                             stored_session,
    input logic                             start_stored,
    input logic                             stored_start_allowed,
    input logic                             image_abort,
    input logic                             header_refused,
    input logic                             fetch_start,
    input logic                             fetch_clear,
    input logic                             abort_accept,
    input logic                             report_image
);

  logic abort_level;
  logic abort_any;

  assign abort_level = sync_abort_pin || !sync_pll_lock || regs_seq_parity_error;
  assign abort_any   = abort_level || regs_seq_abort || watchdog_fire || image_abort;

  function automatic logic legal_edge(phase_e from, phase_e to);
    unique case (from)
      PHASE_IDLE:    return to inside {PHASE_QUIESCE, PHASE_HEADER};
      PHASE_HEADER:  return to inside {PHASE_QUIESCE, PHASE_IDLE};
      PHASE_QUIESCE: return to inside {PHASE_HOLD, PHASE_RELEASE};
      PHASE_HOLD:    return to inside {PHASE_SWITCH, PHASE_RELEASE, PHASE_MARCH};
      PHASE_SWITCH:  return to inside {PHASE_SEED, PHASE_RESTORE};
      PHASE_SEED:    return to inside {PHASE_SHIFT, PHASE_SYNC, PHASE_FILL, PHASE_RESTORE};
      PHASE_FILL:    return to inside {PHASE_SHIFT, PHASE_RESTORE};
      PHASE_SYNC:    return to inside {PHASE_SHIFT, PHASE_RESTORE};
      PHASE_SHIFT:   return to inside {PHASE_CAPTURE, PHASE_CHECK, PHASE_RESTORE};
      PHASE_CAPTURE: return to inside {PHASE_SHIFT, PHASE_RESTORE};
      PHASE_CHECK:   return to == PHASE_RESTORE;
      PHASE_RESTORE: return to == PHASE_RELEASE;
      PHASE_RELEASE: return to == PHASE_IDLE;
      PHASE_MARCH:   return to inside {PHASE_COLLECT, PHASE_COMMIT};
      PHASE_COLLECT: return to == PHASE_COMMIT;
      PHASE_COMMIT:  return to == PHASE_RELEASE;
      default:       return 1'b0;
    endcase
  endfunction

  // Phase walk, as STATUS.PHASE shows it
  phase_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_session ? status_phase inside {PHASE_IDLE, PHASE_QUIESCE, PHASE_HOLD, PHASE_MARCH,
                                           PHASE_COLLECT, PHASE_COMMIT, PHASE_RELEASE} :
      stored_session ? status_phase inside {PHASE_IDLE, PHASE_HEADER, PHASE_QUIESCE, PHASE_HOLD,
                                            PHASE_SWITCH, PHASE_SEED, PHASE_FILL, PHASE_SHIFT,
                                            PHASE_CAPTURE, PHASE_CHECK, PHASE_RESTORE,
                                            PHASE_RELEASE} :
                      status_phase inside {PHASE_IDLE, PHASE_QUIESCE, PHASE_HOLD, PHASE_SWITCH,
                                           PHASE_SEED, PHASE_SYNC, PHASE_SHIFT, PHASE_CAPTURE,
                                           PHASE_CHECK, PHASE_RESTORE, PHASE_RELEASE});

  phase_edge_a :
  assert property (@(posedge clk) disable iff (!rst_n) status_phase != $past(
      status_phase
  ) |-> legal_edge(
      $past(status_phase), status_phase
  ));

  // Port phase stays in MARCH through COLLECT and COMMIT
  port_follows_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_phase inside {PHASE_COLLECT, PHASE_COMMIT} ? seq_phase == PHASE_MARCH :
                                                          seq_phase == status_phase);

  seed_one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_SEED |=> seq_phase != PHASE_SEED);

  // Start
  start_only_when_allowed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept |-> (start_mbist ? mbist_start_allowed :
                        start_stored ? stored_start_allowed : start_allowed) && !regs_seq_abort &&
      !abort_level);

  start_event_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_report_event.start == start_accept);

  start_to_quiesce_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> seq_phase == ($past(
      start_stored && !start_mbist
  ) ? PHASE_HEADER : PHASE_QUIESCE) && lbist_soc_busy);

  allowed_only_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_allowed || mbist_start_allowed || stored_start_allowed |-> seq_phase == PHASE_IDLE);

  no_start_on_stale_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) ack_stale |-> !start_allowed);

  // Busy and clock controller controls
  busy_matches_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_soc_busy == (seq_phase != PHASE_IDLE));

  idle_functional_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_IDLE |-> !seq_occ.test_mode && !seq_occ.run);

  test_mode_phases_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ.test_mode == (seq_phase inside {PHASE_SWITCH, PHASE_SEED, PHASE_SYNC, PHASE_FILL,
                                              PHASE_SHIFT, PHASE_CAPTURE, PHASE_CHECK}));

  run_in_loop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ.run == (seq_phase inside {PHASE_FILL, PHASE_SHIFT, PHASE_CAPTURE}));

  last_pass_in_loop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ.last_pass |-> seq_phase inside {PHASE_SHIFT, PHASE_CAPTURE});

  // Abort is taken in the cycle it is seen
  abort_before_switch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_QUIESCE, PHASE_HOLD} && abort_any |=> seq_phase == PHASE_RELEASE);

  abort_after_switch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_SWITCH, PHASE_SEED, PHASE_SYNC, PHASE_FILL, PHASE_SHIFT,
                        PHASE_CAPTURE, PHASE_CHECK} && abort_any |=> seq_phase == PHASE_RESTORE &&
      !seq_occ.test_mode);

  // Nothing has been switched in HEADER, so an abort or a refused header ends the session
  abort_in_header_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_HEADER && (abort_any || header_refused) |=>
      seq_phase == PHASE_IDLE && !lbist_soc_busy && seq_report_event.done &&
      seq_report_event.result == RESULT_ABORTED);

  // Release wait
  // Cycles in RELEASE with the stale acknowledge high, counted apart from the sequencer's
  // own timer. The timeout must fire exactly in the cycle after max(T, 16) such cycles.
  localparam int unsigned StaleCountWidth = TIMER_WIDTH + 1;

  logic [StaleCountWidth-1:0] stale_cycles_q;
  logic [StaleCountWidth-1:0] release_wait;

  assign release_wait = (quiesce_timeout > TIMER_WIDTH'(ACK_RELEASE_CYCLES)) ?
      StaleCountWidth'(quiesce_timeout) : StaleCountWidth'(ACK_RELEASE_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_cycles_q <= '0;
    end else if (seq_phase != PHASE_RELEASE || !ack_stale) begin
      stale_cycles_q <= '0;
    end else if (stale_cycles_q != '1) begin
      stale_cycles_q <= stale_cycles_q + 1'b1;
    end
  end

  release_timeout_not_early_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_timeout |-> ack_stale && stale_cycles_q >= release_wait);

  release_timeout_not_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_RELEASE && ack_stale && !released && stale_cycles_q >= release_wait |->
      release_timeout);

  // A stuck acknowledge ends RELEASE after the timeout
  release_timeout_ends_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_timeout |-> seq_phase == PHASE_RELEASE && ack_stale ##1
      seq_phase == PHASE_IDLE && seq_report_event.done &&
      seq_report_event.result == RESULT_ABORTED &&
      seq_report_event.errors[ERROR_WATCHDOG] && seq_report_event.errors[ERROR_ABORT]);

  // Seed load and session clear
  session_clear_in_seed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_session_clear |-> seq_phase == PHASE_SEED &&
      (seq_prpg_load == (!compressed && !stored_session)));

  reseed_after_pass_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_prpg_load && !seq_session_clear |-> $past(
      occ_pass_end
  ));

  // Response tag
  tag_interval_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_interval_end |-> tag_valid && tag_last_shift && tag_compare);

  tag_compare_is_lbist_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid |-> tag_compare == (tag_observe && !compressed));

  // Compressed sessions
  // The configuration is locked for the session, so the mode seen in the first cycle of
  // the session holds. The start cycle itself still shows the previous session's type,
  // which clears the mode after a stored-pattern session.
  logic start_q;
  logic compressed_session_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q              <= 1'b0;
      compressed_session_q <= 1'b0;
    end else begin
      start_q <= start_accept;
      if (start_q) begin
        compressed_session_q <= compressed && !mbist_session;
      end
    end
  end

  mode_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase != PHASE_IDLE && !mbist_session && !start_q |-> compressed == compressed_session_q);

  sync_only_compressed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_SYNC |-> compressed_session_q);

  seed_to_sync_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_SEED && !abort_any |=> seq_phase == (stored_session ? PHASE_FILL :
                                                             compressed_session_q ? PHASE_SYNC :
                                                             PHASE_SHIFT));

  sync_leaves_on_start_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_SYNC && !abort_any |=> seq_phase == ($past(
      decomp_synced
  ) ? PHASE_SHIFT : PHASE_SYNC));

  no_reseed_compressed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      compressed_session_q && seq_phase != PHASE_IDLE |-> !seq_prpg_load && !snapshot_valid);

  compressed_no_fence_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done && compressed_session_q && !mbist_session |->
      seq_report_event.failed_clusters == '0 && seq_report_event.result != RESULT_FAIL &&
      !seq_report_event.errors[ERROR_SIGNATURE]);

  // Snapshot hand-off
  snapshot_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_valid |-> !cmp_seq_vote_busy);

  snapshot_one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_valid |=> !snapshot_valid);

  // Result
  done_after_release_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_report_event.done |-> ($past(
      seq_phase
  ) == PHASE_RELEASE || ($past(
      seq_phase
  ) == PHASE_HEADER && stored_session)) && seq_phase == PHASE_IDLE && !lbist_soc_busy &&
      seq_report_event.result != RESULT_NONE);

  done_one_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done |=> !seq_report_event.done);

  aborted_has_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done && seq_report_event.result == RESULT_ABORTED |->
      seq_report_event.errors[ERROR_ABORT]);

  fail_has_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done && seq_report_event.result == RESULT_FAIL |->
      (mbist_session ? !seq_report_event.errors[ERROR_SIGNATURE] :
       (seq_report_event.errors[ERROR_SIGNATURE] || stored_session)) &&
      !seq_report_event.errors[ERROR_ABORT]);

  pass_is_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done && seq_report_event.result == RESULT_PASS |->
      seq_report_event.errors == '0 && seq_report_event.failed_clusters == '0);

  // MBIST sessions
  mbist_start_enters_march_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_start |-> seq_phase == PHASE_HOLD && mbist_session ##1 seq_phase == PHASE_MARCH);

  march_only_after_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      seq_phase == PHASE_MARCH
  ) |-> $past(
      mbist_start
  ));

  mbist_discard_in_run_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_discard |-> status_phase inside {PHASE_MARCH, PHASE_COLLECT});

  mbist_no_scan_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mbist_session |-> !seq_occ.test_mode && !seq_prpg_load && !seq_session_clear);

  mbist_type_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> mbist_session == $past(
      start_mbist
  ));

  // Stored-pattern sessions
  stored_type_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> stored_session == $past(
      start_stored && !start_mbist
  ));

  stored_phases_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_HEADER, PHASE_FILL} |-> stored_session);

  fetch_start_with_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_start |-> start_accept && start_stored ##1 seq_phase == PHASE_HEADER);

  fetch_clear_stored_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_clear |-> stored_session);

  // The fetch unit records an aborting cause only when its abort is taken
  image_abort_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) image_abort |-> abort_accept);

  image_never_with_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_report_event.done && seq_report_event.result == RESULT_PASS |-> !report_image);

  no_seed_stored_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_session && seq_phase != PHASE_IDLE |-> !seq_prpg_load);

  watchdog_not_in_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      watchdog_fire |-> !(mbist_session && mbist_committing));

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        seq_phase,
        status_phase,
        seq_occ,
        seq_prpg_load,
        seq_session_clear,
        snapshot_valid,
        seq_report_event.start,
        seq_report_event.done,
        lbist_soc_busy
      }
  ));

endmodule

bind wkl_seq wkl_seq_checker seq_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_seq_abort       (regs_seq_abort),
    .sync_abort_pin       (sync_abort_pin),
    .sync_pll_lock        (sync_pll_lock),
    .regs_seq_parity_error(regs_seq_parity_error),
    .start_allowed        (start_allowed),
    .start_accept         (start_accept),
    .watchdog_fire        (watchdog_fire),
    .release_timeout      (release_timeout),
    .compressed           (compressed),
    .decomp_synced        (decomp_synced),
    .ack_stale            (quiesce_seq.ack_stale),
    .released             (quiesce_seq.released),
    .quiesce_timeout      (regs_cfg.quiesce_timeout),
    .seq_phase            (seq_phase),
    .status_phase         (seq_regs_status.phase),
    .seq_occ              (seq_occ),
    .occ_pass_end         (occ_seq.pass_end),
    .seq_prpg_load        (seq_prpg_load),
    .seq_session_clear    (seq_session_clear),
    .tag_valid            (seq_resp_tag.valid),
    .tag_observe          (seq_resp_tag.observe),
    .tag_compare          (seq_resp_tag.compare),
    .tag_last_shift       (seq_resp_tag.last_shift),
    .tag_interval_end     (seq_resp_tag.interval_end),
    .snapshot_valid       (seq_cmp_snapshot.valid),
    .cmp_seq_vote_busy    (cmp_seq_vote_busy),
    .seq_report_event     (seq_report_event),
    .lbist_soc_busy       (lbist_soc_busy),
    .mbist_session        (mbist_q),
    .start_mbist          (start_mbist),
    .mbist_start_allowed  (mbist_start_allowed),
    .mbist_start          (seq_mbist.start),
    .mbist_discard        (seq_mbist.discard),
    .mbist_committing     (mbist_seq.committing),
    .stored_session       (stored_q),
    .start_stored         (start_stored),
    .stored_start_allowed (stored_start_allowed),
    .image_abort          (image_abort),
    .header_refused       (header_refused),
    .fetch_start          (seq_fetch_start),
    .fetch_clear          (seq_fetch_clear),
    .abort_accept         (abort_accept),
    .report_image         (seq_report_image)
);
