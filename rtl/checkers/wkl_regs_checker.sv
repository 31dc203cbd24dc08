// Bound checker for wkl_regs
module wkl_regs_checker
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        apb_request_valid,
    input logic                                        apb_granted,
    input reg_req_t                                    tap_regs_req,
    input logic                                        tap_granted,
    input logic                                        report_regs_sched_allowed,
    input logic                                        session_busy,
    input logic                                        start_allowed,
    input logic             [    FAIL_COUNT_WIDTH-1:0] fifo_count,
    input cfg_t                                        regs_cfg,
    input logic                                        regs_seq_start,
    input logic                                        regs_seq_abort,
    input logic                                        regs_cmp_fifo_pop,
    input logic                                        access_valid,
    input logic                                        access_write,
    input logic                                        access_error,
    input logic                                        report_write_any,
    input logic             [ NUM_PROTECTED_WORDS-1:0] parity_status,
    input logic                                        regs_seq_config_ok,
    input logic                                        regs_seq_parity_ok,
    input logic                                        regs_report_parity_rise,
    input logic                                        fail_hi_read,
    input logic                                        served_copy_valid,
    input logic                                        served_copy_stale,
    input tap_core_status_t                            cdc_status_source,
    input tap_core_status_t                            regs_cdc_status,
    input logic                                        regs_seq_mbist,
    input logic                                        mbist_start_allowed,
    input mbist_cfg_t                                  regs_mbist_cfg,
    // Only the request pulses are read
    /* verilator lint_off UNUSEDSIGNAL */
    input regs_mbist_t                                 regs_mbist,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                        mbist_chain_busy,
    input logic             [MEM_FAIL_COUNT_WIDTH-1:0] mbist_fifo_count,
    input logic                                        regs_seq_stored,
    input logic                                        stored_start_allowed,
    input logic                                        regs_seq_stored_ok,
    input image_cfg_t                                  regs_image_cfg
);

  logic image_size_ok;

  assign image_size_ok = regs_image_cfg.size >= IMAGE_SIZE_WIDTH'(IMAGE_HEADER_BYTES);

  logic config_lock;

  assign config_lock = session_busy || report_regs_sched_allowed;

  // Register bus grants
  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_granted && tap_granted));

  apb_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_granted == apb_request_valid);

  tap_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_granted |-> tap_regs_req.valid && !apb_request_valid);

  if (HYBRID) begin : g_tap
    // The requester holds its request until taken, and an APB access can hold it back for
    // one cycle only, since APB needs a setup cycle between accesses.
    tap_request_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        tap_regs_req.valid && !tap_granted |=> tap_regs_req.valid && $stable(
        tap_regs_req
    ));

    tap_request_taken_a :
    assert property (@(posedge clk) disable iff (!rst_n) tap_regs_req.valid |-> ##[0:1] tap_granted);
  end else begin : g_no_tap
    tap_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n) tap_regs_req == '0 && !tap_granted);
  end

  // Locking and failed writes
  config_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) config_lock |=> $stable(regs_cfg));

  mbist_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) config_lock |=> $stable(regs_mbist_cfg));

  image_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) config_lock |=> $stable(regs_image_cfg));

  image_failed_write_no_change_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && access_error |=> $stable(
      regs_image_cfg
  ));

  mbist_failed_write_no_change_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && access_error |=> $stable(
      regs_mbist_cfg
  ));

  // Chain operations start only between sessions and chain operations
  chain_request_allowed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mbist.chain_capture || regs_mbist.chain_update || regs_mbist.chain_shift |->
      !config_lock && !mbist_chain_busy && access_valid && access_write && !access_error);

  chain_request_one_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_mbist.chain_capture, regs_mbist.chain_update, regs_mbist.chain_shift}
  ));

  mem_fifo_pop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mbist.fifo_pop |-> mbist_fifo_count != '0 && access_valid && !access_write);

  failed_write_no_change_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && access_error |=> $stable(
      regs_cfg
  ));

  failed_write_not_forwarded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_write && access_error |-> !report_write_any);

  settle_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cfg.settle >= SETTLE_WIDTH'(SETTLE_MIN) && regs_cfg.settle <= SETTLE_WIDTH'(SETTLE_MAX));

  // Session control
  start_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_start |-> (regs_seq_mbist ? mbist_start_allowed :
                          regs_seq_stored ? stored_start_allowed : start_allowed) &&
      !regs_seq_abort && !access_error);

  start_one_type_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_start |-> !(regs_seq_mbist && regs_seq_stored));

  control_from_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_start || regs_seq_abort |-> access_valid && access_write);

  // Hybrid configuration, saturated as stored
  if (HYBRID) begin : g_comp_cfg
    comp_cfg_in_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_cfg.init_cycles >= INIT_CYCLES_WIDTH'(INIT_CYCLES_MIN) &&
        regs_cfg.mask_entries <= MASK_ENTRIES_WIDTH'(MASK_ENTRIES_MAX));
  end else begin : g_no_comp_cfg
    comp_cfg_fixed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !regs_cfg.compressed && !regs_cfg.iso_off && regs_cfg.mask_entries == '0 &&
        regs_cfg.init_cycles == INIT_CYCLES_WIDTH'(INIT_CYCLES_DEFAULT) &&
        regs_cfg.chan_cluster_enable == '1);
  end

  // Parity: every new bit of PARITY_STATUS is reported
  parity_rise_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 regs_report_parity_rise == ((parity_status & ~$past(
      parity_status
  )) != '0));

  // Fail FIFO
  pop_with_entries_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_cmp_fifo_pop |-> fifo_count != '0 && access_valid && !access_write);

  // A master whose copy is out of date pops nothing
  no_pop_from_stale_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_hi_read && served_copy_valid && served_copy_stale |-> !regs_cmp_fifo_pop);

  hi_read_pops_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_hi_read && fifo_count != '0 && !(served_copy_valid && served_copy_stale) |->
      regs_cmp_fifo_pop);

  // Start permission flops
  // Nothing in simulation changes a protected word but a write, so the flops must always
  // equal the parity check and the compare rule on the stored configuration.
  int   compare_count;
  logic config_ok_expected;

  assign compare_count = $countones(regs_cfg.compare_enable);
  assign config_ok_expected = (parity_status == '0) &&
      (regs_cfg.compressed || regs_cfg.golden_enable || (compare_count >= 3));

  config_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_config_ok == config_ok_expected);

  parity_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_parity_ok == (parity_status == '0));

  // A stored-pattern start takes the compare rule without the compressed exemption
  stored_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_seq_stored_ok == ((parity_status == '0) && image_size_ok && !regs_cfg.iso_off &&
                             (regs_cfg.golden_enable || (compare_count >= 3))));


  // TAP status: START_ALLOWED and the error classes one cycle behind, and BUSY, PHASE and
  // RESULT two, so that BUSY falls in the snapshot with the outcome's classes
  tap_core_status_t cdc_source_q1;
  tap_core_status_t cdc_source_q2;
  tap_core_status_t cdc_status_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cdc_source_q1 <= '0;
      cdc_source_q2 <= '0;
    end else begin
      cdc_source_q1 <= cdc_status_source;
      cdc_source_q2 <= cdc_source_q1;
    end
  end

  always_comb begin
    cdc_status_expected = cdc_source_q2;
    cdc_status_expected.start_allowed = cdc_source_q1.start_allowed;
    cdc_status_expected.errors = cdc_source_q1.errors;
  end

  cdc_status_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cdc_status == cdc_status_expected);

endmodule

bind wkl_regs wkl_regs_checker #(
    .HYBRID(HYBRID)
) regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .apb_request_valid(apb_regs_req.valid),
    .apb_granted(regs_apb_rsp.ready),
    .tap_regs_req(tap_regs_req),
    .tap_granted(regs_tap_rsp.ready),
    .report_regs_sched_allowed(report_regs_sched_allowed),
    .session_busy(seq_regs_status.busy),
    .start_allowed(seq_regs_status.start_allowed),
    .fifo_count(cmp_regs_status.count),
    .regs_cfg(regs_cfg),
    .regs_seq_start(regs_seq_start),
    .regs_seq_abort(regs_seq_abort),
    .regs_cmp_fifo_pop(regs_cmp_fifo_pop),
    .access_valid(access_valid),
    .access_write(access_write),
    .access_error(access_error),
    .parity_status(parity_status),
    .regs_seq_config_ok(regs_seq_config_ok),
    .regs_seq_parity_ok(regs_seq_parity_ok),
    .regs_report_parity_rise(regs_report_parity_rise),
    .fail_hi_read(fail_hi_read),
    .served_copy_valid(u_copies.served_copy_valid),
    .served_copy_stale(u_copies.served_copy_stale),
    .cdc_status_source({
      seq_regs_status.start_allowed,
      report_regs_status.errors,
      seq_regs_status.result,
      seq_regs_status.phase,
      seq_regs_status.busy
    }),
    .regs_cdc_status(regs_cdc_status),
    .report_write_any       (regs_report_write.irq_enable_write ||
                             regs_report_write.sched_period_write ||
                             regs_report_write.done_clear ||
                             (regs_report_write.error_clear != '0) ||
                             (regs_report_write.fence_clear != '0) ||
                             (regs_report_write.counter_clear != '0) ||
                             regs_report_memory_clear || regs_report_mbist_sched_write ||
                             (regs_report_mbist_counter_clear != '0) ||
                             regs_report_image_clear || regs_report_stored_sched_write),
    .regs_seq_mbist(regs_seq_mbist),
    .mbist_start_allowed(seq_regs_mbist_allowed),
    .regs_mbist_cfg(regs_mbist_cfg),
    .regs_mbist(regs_mbist),
    .mbist_chain_busy(mbist_regs_status.chain_busy),
    .mbist_fifo_count(mbist_regs_status.fifo_count),
    .regs_seq_stored(regs_seq_stored),
    .stored_start_allowed(seq_regs_stored_allowed),
    .regs_seq_stored_ok(regs_seq_stored_ok),
    .regs_image_cfg(regs_image_cfg)
);
