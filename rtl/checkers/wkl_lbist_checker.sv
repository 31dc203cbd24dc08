// Bound checker for the partition-facing ports of wkl_lbist
//
// A partition pulse is seen through a toggle flop on each gated clock, compared on the
// falling edge of clk_core, so that the check never races the gate at the rising edge.
// Everything is therefore judged on the falling edge, with the port values that
// followed the rising edge and, one register back, the values that preceded it.

module wkl_lbist_checker
  import wkl_pkg::*;
#(
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH  = 32
) (
    input logic                                clk_core,
    input logic                                rst_core_n,
    input logic                                pll_lock,
    input logic                                soc_lbist_abort,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic           [REG_ADDR_WIDTH-1:0] apb_paddr,
    input logic           [REG_DATA_WIDTH-1:0] apb_pwdata,
    input logic           [REG_STRB_WIDTH-1:0] apb_pstrb,
    input logic                                apb_pready,
    input logic                                apb_pslverr,
    input logic           [    NUM_CHAINS-1:0] lbist_chain_scan_in,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_clk,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_se,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_rst_n,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_iso,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    input logic           [NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    input logic           [  NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    input logic                                lbist_acc_quiesce_req,
    input logic                                acc_lbist_quiesce_ack,
    input logic           [ ACC_OUT_WIDTH-1:0] acc_wrap_out,
    input logic           [ ACC_OUT_WIDTH-1:0] wrap_soc_out,
    input logic           [  ACC_IN_WIDTH-1:0] soc_wrap_in,
    input logic           [  ACC_IN_WIDTH-1:0] wrap_acc_in,
    input logic           [  SETTLE_WIDTH-1:0] settle,
    input phase_e                              seq_phase,
    // Compressed sessions, idle where the checker runs on its own
    input logic                                compressed = 1'b0,
    input logic                                iso_off = 1'b0,
    input logic           [  NUM_CHANNELS-1:0] lbist_tester_chan = '0,
    input logic                                resp_tag_valid = 1'b0,
    input logic                                resp_tag_compare = 1'b0,
    input signature_t     [NUM_PARTITIONS-1:0] misr_signature = '0,
    // Only the FIFO count, the drop count and the valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmp_status_t                         cmp_regs_status = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                seq_cmp_snapshot_valid = 1'b0,
    input logic                                cmp_seq_vote_valid = 1'b0,
    input logic           [  NUM_CLUSTERS-1:0] lbist_soc_fence = '0,
    // MBIST sessions, idle where the checker runs on its own
    input logic                                mbist_session = 1'b0,
    input logic                                stored_session = 1'b0,
    input logic                                rst_axi_n = 1'b1,
    input position_mask_t [NUM_PARTITIONS-1:0] lbist_mem_active = '0,
    input mem_cmd_t       [NUM_PARTITIONS-1:0] lbist_mem_cmd = '0
);

  localparam int unsigned AGE_WIDTH = 5;
  localparam logic [AGE_WIDTH-1:0] AGE_MAX = '1;
  localparam int unsigned ABORT_AGE_WIDTH = 9;
  localparam logic [REG_ADDR_WIDTH-1:0] CTRL_ADDR = 12'h008;
  localparam logic [REG_ADDR_WIDTH-1:0] ERR_INJECT_ADDR = 12'h094;
  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam int unsigned ERR_INJECT_FLIP_BIT = 31;
  localparam int unsigned HISTORY = 3;

  // Partition pulses
  logic [NUM_PARTITIONS-1:0] part_pulse;

  wkl_part_pulse_monitor u_pulse_monitor (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .lbist_part_clk(lbist_part_clk),
      .part_pulse    (part_pulse)
  );

  // Ports before the last rising edge
  logic   [NUM_PARTITIONS-1:0] part_se_before_q;
  logic   [NUM_PARTITIONS-1:0] part_iso_before_q;
  logic   [NUM_PARTITIONS-1:0] part_wblock_before_q;
  phase_e                      seq_phase_before_q;
  logic   [    NUM_CHAINS-1:0] scan_in_before_q;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      part_se_before_q     <= '0;
      part_iso_before_q    <= '0;
      part_wblock_before_q <= '0;
      seq_phase_before_q   <= PHASE_IDLE;
      scan_in_before_q     <= '0;
    end else begin
      part_se_before_q     <= lbist_part_se;
      part_iso_before_q    <= lbist_part_iso;
      part_wblock_before_q <= lbist_part_macro_wblock;
      seq_phase_before_q   <= seq_phase;
      scan_in_before_q     <= lbist_chain_scan_in;
    end
  end

  // Scan-enable age, edges since the last change, saturating
  logic [NUM_PARTITIONS-1:0][AGE_WIDTH-1:0] se_age_q;
  logic [NUM_PARTITIONS-1:0] se_changed;

  assign se_changed = lbist_part_se ^ part_se_before_q;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_age
    always_ff @(negedge clk_core or negedge rst_core_n) begin
      if (!rst_core_n) begin
        se_age_q[partition] <= AGE_MAX;
      end else if (se_changed[partition]) begin
        se_age_q[partition] <= '0;
      end else if (se_age_q[partition] != AGE_MAX) begin
        se_age_q[partition] <= se_age_q[partition] + 1'b1;
      end
    end
  end

  // A pulse at edge E sees the scan enable that was set up before E. The assertion
  // samples the age from before this falling edge, which is the age at edge E - 1, so the
  // age at E is one more.
  logic [NUM_PARTITIONS-1:0] settle_violation;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_settle
    logic [AGE_WIDTH:0] age_at_pulse;

    assign age_at_pulse = {1'b0, se_age_q[partition]} + (AGE_WIDTH + 1)'(1);
    assign settle_violation[partition] = part_pulse[partition] &&
        (age_at_pulse < (AGE_WIDTH + 1)'(settle));
  end

  // One assertion per rule rather than per partition keeps the simulation fast
  settle_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n) settle_violation == '0);

  // Test pulses: shift pulses and pulses in the test phases
  logic test_phase_before;
  logic [NUM_PARTITIONS-1:0] test_pulse;

  assign test_phase_before = seq_phase_before_q inside {PHASE_SWITCH, PHASE_SEED, PHASE_SYNC,
                                                        PHASE_FILL, PHASE_SHIFT, PHASE_CAPTURE,
                                                        PHASE_CHECK};
  assign test_pulse = part_pulse & (part_se_before_q | {NUM_PARTITIONS{test_phase_before}});

  test_pulse_wblock_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n)
      (test_pulse & ~part_wblock_before_q) == '0);

  // ISO_OFF leaves isolation off through a compressed session
  test_pulse_isolation_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n)
      !(compressed && iso_off) |-> (test_pulse & ~part_iso_before_q) == '0);

  // Scan-in stability: no change on the edge before, at or after a shift pulse
  logic [NUM_PARTITIONS-1:0] scan_in_changed;
  logic [NUM_PARTITIONS-1:0][HISTORY-1:0] scan_in_changed_q;
  logic [NUM_PARTITIONS-1:0] shift_pulse_q;

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster_scan_in
    assign scan_in_changed[cluster] =
        lbist_chain_scan_in[cluster*CLUSTER_CHAINS+:CLUSTER_CHAINS] !=
        scan_in_before_q[cluster*CLUSTER_CHAINS+:CLUSTER_CHAINS];
  end
  assign scan_in_changed[SHARED_PARTITION] =
      lbist_chain_scan_in[SHARED_CHAIN_BASE+:SHARED_CHAINS] !=
      scan_in_before_q[SHARED_CHAIN_BASE+:SHARED_CHAINS];

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      scan_in_changed_q <= '0;
      shift_pulse_q     <= '0;
    end else begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        scan_in_changed_q[partition] <= {
          scan_in_changed_q[partition][HISTORY-2:0], scan_in_changed[partition]
        };
      end
      shift_pulse_q <= part_pulse & part_se_before_q;
    end
  end

  // Judged one edge after the pulse, with the changes at the edges before, at and after it
  logic [NUM_PARTITIONS-1:0] scan_in_violation;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_scan_in
    assign scan_in_violation[partition] = shift_pulse_q[partition] &&
        (scan_in_changed[partition] || scan_in_changed_q[partition][1:0] != '0);
  end

  scan_in_stable_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n) scan_in_violation == '0);

  // Quiesce handshake
  request_rise_ack_low_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      !lbist_acc_quiesce_req && acc_lbist_quiesce_ack |=> !lbist_acc_quiesce_req);

  // Edges since the quiesce request fell, saturating
  localparam int unsigned REQUEST_AGE_WIDTH = 5;
  localparam logic [REQUEST_AGE_WIDTH-1:0] REQUEST_AGE_MAX = '1;

  logic [REQUEST_AGE_WIDTH-1:0] request_low_age_q;
  logic                         ack_late;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      request_low_age_q <= REQUEST_AGE_MAX;
    end else if (lbist_acc_quiesce_req) begin
      request_low_age_q <= '0;
    end else if (request_low_age_q != REQUEST_AGE_MAX) begin
      request_low_age_q <= request_low_age_q + 1'b1;
    end
  end

  // An accelerator that holds its acknowledge past the 16-cycle rule is outside the
  // abort bound, which then covers every other output of the functional-safe state.
  assign ack_late = request_low_age_q > REQUEST_AGE_WIDTH'(ACK_RELEASE_CYCLES);

  // Functional-safe state at the last rising edge
  logic functional_safe;

  assign functional_safe = (&part_pulse) && lbist_part_se == '0 && lbist_part_iso == '0 &&
      lbist_part_macro_hold == '0 && lbist_part_macro_wblock == '0 &&
      lbist_clu_pe_clk_force == '0 && lbist_mem_active == '0 &&
      (&lbist_part_rst_n) && wrap_soc_out == acc_wrap_out &&
      wrap_acc_in == soc_wrap_in && !lbist_acc_quiesce_req &&
      (!acc_lbist_quiesce_ack || ack_late);

  // Abort sources visible at the ports, sampled at the rising edge that sees them
  logic apb_write_end;
  logic apb_write_done;
  logic abort_request;
  logic abort_request_q;
  logic apb_abort;
  logic apb_abort_q;
  logic session_before_q;

  logic unused_apb_bits;

  assign unused_apb_bits = ^{apb_paddr[1:0], apb_pstrb[2:1]};
  // A CTRL write with ABORT set aborts a running session even when its START bit makes
  // the write fail, so the CTRL case ignores PSLVERR.
  assign apb_write_end = apb_psel && apb_penable && apb_pready && apb_pwrite;
  assign apb_write_done = apb_write_end && !apb_pslverr;
  assign apb_abort = (apb_write_end && apb_paddr[REG_ADDR_WIDTH-1:2] == CTRL_ADDR[REG_ADDR_WIDTH-1:2] &&
       apb_pstrb[0] && apb_pwdata[CTRL_ABORT_BIT]) ||
      (apb_write_done && apb_paddr[REG_ADDR_WIDTH-1:2] == ERR_INJECT_ADDR[REG_ADDR_WIDTH-1:2] &&
       apb_pstrb[3] && apb_pwdata[ERR_INJECT_FLIP_BIT] &&
       apb_pwdata[PROTECTED_INDEX_WIDTH-1:0] < PROTECTED_INDEX_WIDTH'(NUM_PROTECTED_WORDS));
  // A bus reset aborts a stored-pattern session
  assign abort_request = soc_lbist_abort || !pll_lock || apb_abort ||
      (stored_session && !rst_axi_n);

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      abort_request_q  <= 1'b0;
      apb_abort_q      <= 1'b0;
      session_before_q <= 1'b0;
    end else begin
      abort_request_q  <= abort_request;
      apb_abort_q      <= apb_abort;
      session_before_q <= seq_phase != PHASE_IDLE;
    end
  end

  // Edges from the abort to the functional-safe state. The count starts at the first
  // rising edge that sees the abort while a session runs, and ends at the first edge
  // whose outputs are functional-safe. An APB write took effect at the edge before the
  // one that completes it, so its count starts at 1. A watchdog abort, or a parity error
  // that does not come from an ERR_INJECT write, is invisible at these ports, so the
  // tests time those.
  logic                       abort_pending_q;
  logic [ABORT_AGE_WIDTH-1:0] abort_age_q;

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      abort_pending_q <= 1'b0;
      abort_age_q     <= '0;
    end else if (functional_safe) begin
      abort_pending_q <= 1'b0;
      abort_age_q     <= '0;
    end else if (abort_pending_q) begin
      if (abort_age_q != '1) begin
        abort_age_q <= abort_age_q + 1'b1;
      end
    end else if (abort_request_q && session_before_q) begin
      abort_pending_q <= 1'b1;
      abort_age_q     <= ABORT_AGE_WIDTH'(apb_abort_q);
    end
  end

  abort_bound_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n)
      !(abort_pending_q && abort_age_q >= ABORT_AGE_WIDTH'(ABORT_BOUND_CYCLES)));

  // Compressed sessions
  // The fence is posted up to two cycles after the phase returns to IDLE, so a
  // compressed session is watched a little longer than it runs.
  localparam int unsigned SESSION_TAIL = 4;

  logic                              compressed_session;
  logic       [    SESSION_TAIL-1:0] compressed_tail_q;
  logic                              compressed_watch;
  signature_t [  NUM_PARTITIONS-1:0] misr_before_q;
  logic       [FAIL_COUNT_WIDTH-1:0] fifo_count_before_q;
  logic       [DROP_COUNT_WIDTH-1:0] dropped_before_q;
  logic       [    NUM_CLUSTERS-1:0] first_fail_valid;
  logic       [    NUM_CLUSTERS-1:0] first_fail_before_q;
  logic       [    NUM_CLUSTERS-1:0] vote_fail_valid;
  logic       [    NUM_CLUSTERS-1:0] vote_fail_before_q;
  logic       [    NUM_CLUSTERS-1:0] fence_before_q;
  logic       [  NUM_PARTITIONS-1:0] misr_moved;

  assign compressed_session = compressed && !mbist_session && seq_phase != PHASE_IDLE;
  assign compressed_watch   = compressed_session || compressed_tail_q != '0;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      compressed_tail_q   <= '0;
      misr_before_q       <= '0;
      fifo_count_before_q <= '0;
      dropped_before_q    <= '0;
      first_fail_before_q <= '0;
      vote_fail_before_q  <= '0;
      fence_before_q      <= '0;
    end else begin
      compressed_tail_q   <= {compressed_tail_q[SESSION_TAIL-2:0], compressed_session};
      misr_before_q       <= misr_signature;
      fifo_count_before_q <= cmp_regs_status.count;
      dropped_before_q    <= cmp_regs_status.dropped;
      first_fail_before_q <= first_fail_valid;
      vote_fail_before_q  <= vote_fail_valid;
      fence_before_q      <= lbist_soc_fence;
    end
  end

  // A signature may only be cleared, by SEED
  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      misr_moved[partition] = misr_signature[partition] != misr_before_q[partition] &&
          misr_signature[partition] != '0;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      first_fail_valid[cluster] = cmp_regs_status.first_fail[cluster].valid;
      vote_fail_valid[cluster]  = cmp_regs_status.vote_fail[cluster].valid;
    end
  end

  compressed_no_compare_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      resp_tag_valid && compressed |-> !resp_tag_compare);

  compressed_misr_held_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      compressed_session |=> misr_moved == '0);

  // The comparator never pushes, drops, records a first fail or votes
  compressed_cmp_held_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      compressed_session |=> cmp_regs_status.count <= fifo_count_before_q &&
      cmp_regs_status.dropped == dropped_before_q &&
      (first_fail_valid & ~first_fail_before_q) == '0 &&
      (vote_fail_valid & ~vote_fail_before_q) == '0);

  compressed_no_vote_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      compressed_session |-> !seq_cmp_snapshot_valid && !cmp_seq_vote_valid);

  compressed_fence_held_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      compressed_watch |-> (lbist_soc_fence & ~fence_before_q) == '0);

  // The channels carry words of compressed sessions only
  chan_zero_outside_compressed_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      !compressed_session |-> lbist_tester_chan == '0);

  // MBIST sessions
  // The session runs on functional clocks with every scan enable low, which is what
  // makes the scan-in value it leaves behind harmless. From MARCH to the end of COMMIT
  // every cluster's PE clock force is on. The collars see an active level or a command
  // only in those phases, which the sequencer's port shows as MARCH throughout.
  logic mbist_in_session;
  logic mbist_run_phase;
  logic [NUM_PARTITIONS-1:0] mem_cmd_valid;

  assign mbist_in_session = mbist_session && seq_phase != PHASE_IDLE;
  assign mbist_run_phase  = mbist_session && seq_phase == PHASE_MARCH;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      mem_cmd_valid[partition] = lbist_mem_cmd[partition].valid;
    end
  end

  mbist_functional_a :
  assert property (@(negedge clk_core) disable iff (!rst_core_n)
      mbist_in_session |-> lbist_part_se == '0 && (&part_pulse) && (&lbist_part_rst_n) &&
      lbist_part_iso == '0 && lbist_part_macro_hold == '0);

  mbist_pe_force_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      mbist_run_phase |-> lbist_clu_pe_clk_force == '1 && lbist_part_macro_wblock == '1);

  // RELEASE after the commit drops the PE clock force, the write block, the wrappers and
  // the request on the edge that it begins
  mbist_release_edge_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      mbist_session && seq_phase == PHASE_RELEASE && $past(
      seq_phase
  ) == PHASE_MARCH |-> lbist_clu_pe_clk_force == '0 && lbist_part_macro_wblock == '0 &&
      !lbist_acc_quiesce_req && wrap_soc_out == acc_wrap_out && wrap_acc_in == soc_wrap_in);

  mem_quiet_outside_run_a :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      !mbist_run_phase |-> lbist_mem_active == '0 && mem_cmd_valid == '0);

endmodule

bind wkl_lbist wkl_lbist_checker #(
    .ACC_OUT_WIDTH(ACC_OUT_WIDTH),
    .ACC_IN_WIDTH (ACC_IN_WIDTH)
) lbist_checker (
    .clk_core               (clk_core),
    .rst_core_n             (rst_core_n),
    .pll_lock               (pll_lock),
    .soc_lbist_abort        (soc_lbist_abort),
    .apb_psel               (apb_psel),
    .apb_penable            (apb_penable),
    .apb_pwrite             (apb_pwrite),
    .apb_paddr              (apb_paddr),
    .apb_pwdata             (apb_pwdata),
    .apb_pstrb              (apb_pstrb),
    .apb_pready             (apb_pready),
    .apb_pslverr            (apb_pslverr),
    .lbist_chain_scan_in    (lbist_chain_scan_in),
    .lbist_part_clk         (lbist_part_clk),
    .lbist_part_se          (lbist_part_se),
    .lbist_part_rst_n       (lbist_part_rst_n),
    .lbist_part_iso         (lbist_part_iso),
    .lbist_part_macro_hold  (lbist_part_macro_hold),
    .lbist_part_macro_wblock(lbist_part_macro_wblock),
    .lbist_clu_pe_clk_force (lbist_clu_pe_clk_force),
    .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
    .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
    .acc_wrap_out           (acc_wrap_out),
    .wrap_soc_out           (wrap_soc_out),
    .soc_wrap_in            (soc_wrap_in),
    .wrap_acc_in            (wrap_acc_in),
    .settle                 (regs_cfg.settle),
    .seq_phase              (seq_phase),
    .compressed             (session_cfg.compressed),
    .iso_off                (session_cfg.iso_off),
    .lbist_tester_chan      (lbist_tester_chan),
    .resp_tag_valid         (seq_resp_tag.valid),
    .resp_tag_compare       (seq_resp_tag.compare),
    .misr_signature         (misr_signature),
    .cmp_regs_status        (cmp_regs_status),
    .seq_cmp_snapshot_valid (seq_cmp_snapshot.valid),
    .cmp_seq_vote_valid     (cmp_seq_vote.valid),
    .lbist_soc_fence        (lbist_soc_fence),
    .mbist_session          (seq_mbist_session),
    .stored_session         (seq_stored_session),
    .rst_axi_n              (rst_axi_n),
    .lbist_mem_active       (lbist_mem_active),
    .lbist_mem_cmd          (lbist_mem_cmd)
);
