// Cover points of the top-level test plan, bound into wkl_lbist
//
// Like the port checker, every point is sampled on the falling edge of clk_core, so a
// partition pulse is seen through a toggle flop on its gated clock and the ports read
// the values that followed the last rising edge.

module wkl_lbist_cover
  import wkl_pkg::*;
(
    input logic                                       clk_core,
    input logic                                       rst_core_n,
    input logic                                       pll_lock,
    input logic                                       soc_lbist_abort,
    input logic                                       apb_psel,
    input logic                                       apb_penable,
    input logic                                       apb_pwrite,
    input logic            [      REG_ADDR_WIDTH-1:2] apb_word_addr,
    input logic            [                     1:0] apb_ctrl_bits,
    input logic                                       apb_pstrb_low,
    input logic                                       apb_pready,
    input logic                                       apb_pslverr,
    input logic            [      NUM_PARTITIONS-1:0] lbist_part_clk,
    input logic            [      NUM_PARTITIONS-1:0] lbist_part_se,
    input logic            [      NUM_PARTITIONS-1:0] lbist_part_rst_n,
    input logic            [      NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    input logic            [        NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    input logic            [        SETTLE_WIDTH-1:0] settle,
    input logic                                       single_pulse,
    input logic                                       pe_force_capture,
    input shift_t                                     shift_length_m1,
    input partition_mask_t                            capture_enable,
    input phase_e                                     seq_phase,
    input image_cause_e                               image_cause,
    input logic            [    SKIP_COUNT_WIDTH-1:0] skip_periods,
    input logic                                       fetch_filled,
    input logic            [PREFETCH_COUNT_WIDTH-1:0] fetch_held,
    input logic                                       axi_rvalid,
    input logic                                       axi_rready,
    input logic                                       axi_rerror
);

  localparam logic [REG_ADDR_WIDTH-1:0] CTRL_ADDR = 12'h008;
  localparam int unsigned START_QUIET_CYCLES = 4;
  localparam int unsigned RELEASE_STEPS = NUM_PARTITIONS;

  // Partition pulses
  logic [NUM_PARTITIONS-1:0] part_pulse;

  wkl_part_pulse_monitor u_pulse_monitor (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .lbist_part_clk(lbist_part_clk),
      .part_pulse    (part_pulse)
  );

  // APB accesses in their access phase
  logic apb_access;
  logic ctrl_write;
  logic ctrl_start_write;
  logic ctrl_abort_write;

  assign apb_access = apb_psel && apb_penable && apb_pready;
  assign ctrl_write = apb_access && apb_pwrite && apb_word_addr == CTRL_ADDR[REG_ADDR_WIDTH-1:2]
      && apb_pstrb_low;
  assign ctrl_start_write = ctrl_write && apb_ctrl_bits[0];
  assign ctrl_abort_write = ctrl_write && apb_ctrl_bits[1];

  // Capture windows
  logic   [NUM_PARTITIONS-1:0] part_se_before_q;
  logic   [NUM_PARTITIONS-1:0] window_pulsed_q;
  logic   [               1:0] window_pulses_q;
  phase_e                      seq_phase_before_q;

  logic                        in_test;
  logic                        se_low;
  logic                        se_fell;
  logic                        se_rose;
  logic                        window_end;

  assign in_test = seq_phase inside {PHASE_SHIFT, PHASE_CAPTURE};
  assign se_low = lbist_part_se == '0;
  assign se_fell = se_low && part_se_before_q != '0;
  assign se_rose = !se_low && part_se_before_q == '0;
  assign window_end = se_rose && in_test;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      part_se_before_q   <= '0;
      window_pulsed_q    <= '0;
      window_pulses_q    <= '0;
      seq_phase_before_q <= PHASE_IDLE;
    end else begin
      part_se_before_q   <= lbist_part_se;
      seq_phase_before_q <= seq_phase;
      if (se_fell) begin
        window_pulsed_q <= '0;
        window_pulses_q <= '0;
      end else if (se_low && in_test && part_pulse != '0) begin
        window_pulsed_q <= window_pulsed_q | part_pulse;
        if (window_pulses_q != '1) window_pulses_q <= window_pulses_q + 2'd1;
      end
    end
  end

  // Abort requests seen at the ports
  logic abort_request;
  logic abort_pending_q;

  assign abort_request = (ctrl_abort_write || soc_lbist_abort || !pll_lock)
      && seq_phase inside {PHASE_QUIESCE, PHASE_HOLD, PHASE_SWITCH, PHASE_SEED, PHASE_SHIFT,
                           PHASE_CAPTURE, PHASE_CHECK};

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      abort_pending_q <= 1'b0;
    end else if (seq_phase == PHASE_IDLE) begin
      abort_pending_q <= 1'b0;
    end else if (abort_request) begin
      abort_pending_q <= 1'b1;
    end
  end

  logic session_undone;
  logic aborted;

  assign session_undone = seq_phase != seq_phase_before_q
      && seq_phase inside {PHASE_RESTORE, PHASE_RELEASE};
  assign aborted = session_undone && (abort_pending_q || abort_request);

  // Starts without an APB write
  logic [2:0] since_ctrl_start_q;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      since_ctrl_start_q <= '1;
    end else if (ctrl_start_write) begin
      since_ctrl_start_q <= '0;
    end else if (since_ctrl_start_q != '1) begin
      since_ctrl_start_q <= since_ctrl_start_q + 3'd1;
    end
  end

  // Order of the partition reset releases
  logic [NUM_PARTITIONS-1:0] part_rst_n_before_q;
  logic [NUM_PARTITIONS-1:0] rst_released;
  logic [NUM_PARTITIONS-1:0] next_release;
  logic [               4:0] release_step_q;
  logic                      release_order_broken_q;

  assign rst_released = lbist_part_rst_n & ~part_rst_n_before_q;
  assign next_release = release_step_q == '0 ? NUM_PARTITIONS'(1) << SHARED_PARTITION
                                             : NUM_PARTITIONS'(1) << (release_step_q - 5'd1);

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      part_rst_n_before_q    <= '1;
      release_step_q         <= '0;
      release_order_broken_q <= 1'b0;
    end else begin
      part_rst_n_before_q <= lbist_part_rst_n;
      if (lbist_part_rst_n == '0) begin
        release_step_q         <= '0;
        release_order_broken_q <= 1'b0;
      end else if (rst_released != '0) begin
        if (rst_released == next_release && release_step_q < 5'(RELEASE_STEPS)) begin
          release_step_q <= release_step_q + 5'd1;
        end else begin
          release_order_broken_q <= 1'b1;
        end
      end
    end
  end

  // Core reset in a session
  // The flop has no reset, because it must still hold the session at the first edge
  // under reset. Its initial value keeps a random start from counting as a hit.
  /* verilator lint_off PROCASSINIT */
  logic in_session_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(negedge clk_core) begin
    in_session_q <= rst_core_n && seq_phase != PHASE_IDLE;
  end

  // Stored-pattern causes and fill
  // The fill is taken as ended by a full buffer when the level reached the fetch unit's
  // fill mark, and by the end of the image when it did not.
  localparam int unsigned FILL_MARK_WORDS = PREFETCH_DEPTH - AXI_BURST_BEATS_MAX + 1;

  image_cause_e image_cause_before_q;
  logic [SKIP_COUNT_WIDTH-1:0] skip_periods_before_q;
  logic fill_by_full_q;
  logic fill_by_image_end_q;
  logic cause_new;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      image_cause_before_q  <= IMAGE_CAUSE_NONE;
      skip_periods_before_q <= '0;
      fill_by_full_q        <= 1'b0;
      fill_by_image_end_q   <= 1'b0;
    end else begin
      image_cause_before_q <= image_cause;
      skip_periods_before_q <= skip_periods;
      fill_by_full_q        <= seq_phase == PHASE_FILL && fetch_filled
          && fetch_held >= PREFETCH_COUNT_WIDTH'(FILL_MARK_WORDS);
      fill_by_image_end_q   <= seq_phase == PHASE_FILL && fetch_filled
          && fetch_held < PREFETCH_COUNT_WIDTH'(FILL_MARK_WORDS);
    end
  end

  assign cause_new = image_cause != IMAGE_CAUSE_NONE && image_cause_before_q == IMAGE_CAUSE_NONE;

  // Capture
  launch_capture_pair_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      window_end && window_pulses_q == 2'd2 && !single_pulse);

  single_pulse_capture_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      window_end && window_pulses_q == 2'd1 && single_pulse);

  window_settle_min_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      window_end && window_pulses_q != '0 && settle == SETTLE_WIDTH'(SETTLE_MIN));

  window_settle_max_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      window_end && window_pulses_q != '0 && settle == SETTLE_WIDTH'(SETTLE_MAX));

  capture_disabled_partition_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      window_end && (window_pulsed_q & capture_enable) != '0
      && (~window_pulsed_q & ~capture_enable) != '0);

  macro_hold_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n) lbist_part_macro_hold != '0);

  pe_force_in_window_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      se_low && in_test && pe_force_capture && lbist_clu_pe_clk_force != '0);

  // Shift passes
  shift_length_min_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      seq_phase_before_q == PHASE_SHIFT && seq_phase != PHASE_SHIFT && shift_length_m1 == '0);

  shift_length_max_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      seq_phase_before_q == PHASE_SHIFT && seq_phase != PHASE_SHIFT
      && shift_length_m1 == shift_t'(MAX_CHAIN_LENGTH - 1));

  // Aborts by phase
  abort_quiesce_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_QUIESCE);

  abort_hold_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_HOLD);

  abort_switch_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_SWITCH);

  abort_shift_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_SHIFT);

  abort_capture_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_CAPTURE);

  abort_check_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      aborted && seq_phase_before_q == PHASE_CHECK);

  quiesce_timeout_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      session_undone && !abort_pending_q && !abort_request && seq_phase_before_q == PHASE_QUIESCE);

  core_reset_in_session_c :
  cover property (@(negedge clk_core) !rst_core_n && in_session_q);

  // Starts, bus and restore
  scheduler_start_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      seq_phase_before_q == PHASE_IDLE && seq_phase == PHASE_QUIESCE
      && since_ctrl_start_q >= 3'(START_QUIET_CYCLES));

  apb_error_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n) apb_access && apb_pslverr);

  reset_release_order_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      release_step_q == 5'(RELEASE_STEPS) && !release_order_broken_q);

  // Stored-pattern sessions
  stored_skipped_period_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      skip_periods != skip_periods_before_q && skip_periods != '0);

  stored_header_refused_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      cause_new && image_cause inside {IMAGE_CAUSE_WINDOW, IMAGE_CAUSE_IDENT,
                                       IMAGE_CAUSE_VERSION, IMAGE_CAUSE_FORMAT,
                                       IMAGE_CAUSE_SIZE, IMAGE_CAUSE_SETTINGS});

  stored_record_check_abort_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      cause_new && image_cause == IMAGE_CAUSE_CHECK);

  stored_crc_mismatch_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      cause_new && image_cause == IMAGE_CAUSE_CRC);

  stored_error_response_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      axi_rvalid && axi_rready && axi_rerror
      && seq_phase inside {PHASE_HEADER, PHASE_QUIESCE, PHASE_HOLD, PHASE_SWITCH,
                           PHASE_SEED, PHASE_FILL, PHASE_SHIFT, PHASE_CAPTURE, PHASE_CHECK});

  stored_error_response_abort_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      cause_new && image_cause inside {IMAGE_CAUSE_SLVERR, IMAGE_CAUSE_DECERR});

  stored_fill_full_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      seq_phase_before_q == PHASE_FILL && seq_phase == PHASE_SHIFT && fill_by_full_q);

  stored_fill_image_end_c :
  cover property (@(negedge clk_core) disable iff (!rst_core_n)
      seq_phase_before_q == PHASE_FILL && seq_phase == PHASE_SHIFT && fill_by_image_end_q);

endmodule

bind wkl_lbist wkl_lbist_cover u_lbist_cover (
    .clk_core              (clk_core),
    .rst_core_n            (rst_core_n),
    .pll_lock              (pll_lock),
    .soc_lbist_abort       (soc_lbist_abort),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_word_addr         (apb_paddr[REG_ADDR_WIDTH-1:2]),
    .apb_ctrl_bits         (apb_pwdata[1:0]),
    .apb_pstrb_low         (apb_pstrb[0]),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .lbist_part_clk        (lbist_part_clk),
    .lbist_part_se         (lbist_part_se),
    .lbist_part_rst_n      (lbist_part_rst_n),
    .lbist_part_macro_hold (lbist_part_macro_hold),
    .lbist_clu_pe_clk_force(lbist_clu_pe_clk_force),
    .settle                (regs_cfg.settle),
    .single_pulse          (regs_cfg.single_pulse),
    .pe_force_capture      (regs_cfg.pe_force_capture),
    .shift_length_m1       (regs_cfg.shift_length_m1),
    .capture_enable        (regs_cfg.capture_enable),
    .seq_phase             (seq_phase),
    .image_cause           (fetch_regs_cause),
    .skip_periods          (fetch_regs_skip_periods),
    .fetch_filled          (fetch_seq_filled),
    .fetch_held            (u_fetch.held),
    .axi_rvalid            (axi_lbist_rvalid),
    .axi_rready            (lbist_axi_rready),
    .axi_rerror            (axi_lbist_rresp[1])
);
