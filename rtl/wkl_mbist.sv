// Memory BIST controller
//
// The schedule register walks an MBIST session from START through pass 1, an optional
// pass 2, the status queries and COMMIT or DISCARD, with fixed waits of the collar round
// trip between them. Two march walks, one per class, feed the command of every cycle into
// one output register per partition. The fail logger follows the same commands a round
// trip later, and the repair chain runs beside all of it while no session runs.

module wkl_mbist
  import wkl_pkg::*;
#(
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  mbist_cfg_t                          regs_mbist_cfg,
    input  seq_mbist_t                          seq_mbist,
    output mbist_seq_t                          mbist_seq,
    output mbist_count_t                        mbist_report_count,
    input  regs_mbist_t                         regs_mbist,
    output mbist_status_t                       mbist_regs,
    output position_mask_t [NUM_PARTITIONS-1:0] lbist_mem_active,
    output mem_cmd_t       [NUM_PARTITIONS-1:0] lbist_mem_cmd,
    input  position_mask_t [NUM_PARTITIONS-1:0] mem_lbist_fail,
    output mem_chain_t     [NUM_PARTITIONS-1:0] lbist_mem_chain,
    input  logic           [NUM_PARTITIONS-1:0] mem_lbist_chain
);

  if (MBIST_STAGES > MBIST_STAGES_MAX) begin : g_stages_check
    $error("wkl_mbist: MBIST_STAGES is capped at MBIST_STAGES_MAX");
  end

  // Schedule, counted in edges from the last slot X of a pass and from COMMIT or DISCARD F
  //   X + 2K + 8      PASS2 or query 0 (MBIST_PASS_GAP)
  //   F + 2K + 5      active levels fall (MBIST_END_WAIT)
  //   F + 3K + 14     RELEASE begins, done in the cycle before (MBIST_RELEASE_WAIT)
  // The drain wait is loaded on X + 1 and acts when it reads 0, and the commit wait is
  // loaded on F and sets done when it reads 1.
  localparam int unsigned DrainWait = 2 * MBIST_STAGES + MBIST_PASS_GAP - 2;
  localparam int unsigned CommitWait = 3 * MBIST_STAGES + MBIST_RELEASE_WAIT - 1;
  localparam int unsigned ActiveFall = CommitWait + 1 - (2 * MBIST_STAGES + MBIST_END_WAIT);
  localparam int unsigned WaitWidth = $clog2(CommitWait + 1);
  localparam int unsigned QueryWidth = $clog2(MBIST_QUERIES + 1);
  localparam int unsigned Classes = 2;

  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [QueryWidth-1:0] query_t;

  typedef enum logic [2:0] {
    SCHEDULE_IDLE,
    SCHEDULE_PASS,
    SCHEDULE_DRAIN,
    SCHEDULE_COLLECT,
    SCHEDULE_COMMIT
  } schedule_e;

  schedule_e schedule_q;
  wait_t wait_q;
  query_t query_q;
  logic pass2_q;
  logic aborted_q;
  logic active_q;

  // Events of this cycle, each for the command that leaves on the coming edge
  logic start;
  logic pass_over;
  logic drain_over;
  logic pass2_send;
  logic query_send;
  logic commit_send;
  logic abort_send;
  logic commit_over;
  logic active_fall;
  logic march_start;
  logic fail_any;

  // March walk outputs, cluster class at index 0
  mem_cmd_t [Classes-1:0] march_cmd;
  mbist_tag_t [Classes-1:0] march_tag;
  logic [Classes-1:0] march_pausing;
  logic [Classes-1:0] march_running;
  mem_addr_t [Classes-1:0] class_depth_m1;

  // The sequencer's discard comes in the cycle that ends on the abort edge A. A line of
  // MBIST_ABORT_DISCARD flops brings it to the cycle that ends on A + 2, so the operation
  // of edge A + 1 still leaves and DISCARD takes edge A + 2.
  logic [MBIST_ABORT_DISCARD-1:0] discard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      discard_q <= {discard_q[MBIST_ABORT_DISCARD-2:0], seq_mbist.discard};
    end
  end

  assign start = seq_mbist.start && (schedule_q == SCHEDULE_IDLE);
  assign abort_send = discard_q[MBIST_ABORT_DISCARD-1] && ((schedule_q == SCHEDULE_PASS) ||
      (schedule_q == SCHEDULE_DRAIN) || (schedule_q == SCHEDULE_COLLECT));
  assign pass_over = (schedule_q == SCHEDULE_PASS) && (march_running == '0);
  assign drain_over = (schedule_q == SCHEDULE_DRAIN) && (wait_q == '0) && !abort_send;
  assign pass2_send = drain_over && !pass2_q && fail_any;
  assign query_send = (drain_over && !pass2_send) ||
      ((schedule_q == SCHEDULE_COLLECT) && (query_q != query_t'(MBIST_QUERIES)) && !abort_send);
  assign commit_send = (schedule_q == SCHEDULE_COLLECT) &&
      (query_q == query_t'(MBIST_QUERIES)) && !abort_send;
  assign active_fall = (schedule_q == SCHEDULE_COMMIT) && (wait_q == wait_t'(ActiveFall));
  assign march_start = start || pass2_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      schedule_q <= SCHEDULE_IDLE;
      wait_q <= '0;
      query_q <= '0;
    end else begin
      if (start) begin
        schedule_q <= SCHEDULE_PASS;
      end else if (abort_send || commit_send) begin
        schedule_q <= SCHEDULE_COMMIT;
        wait_q <= wait_t'(CommitWait);
      end else if (pass_over) begin
        schedule_q <= SCHEDULE_DRAIN;
        wait_q <= wait_t'(DrainWait);
      end else if (pass2_send) begin
        schedule_q <= SCHEDULE_PASS;
      end else if (query_send) begin
        schedule_q <= SCHEDULE_COLLECT;
        query_q <= (schedule_q == SCHEDULE_COLLECT) ? query_q + 1'b1 : query_t'(1);
      end else if (commit_over) begin
        schedule_q <= SCHEDULE_IDLE;
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // Session flags
  // The pass-2 flag is the one that MBIST_STATUS shows, so it holds until the next start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass2_q   <= 1'b0;
      aborted_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      if (start || pass2_send) begin
        pass2_q <= pass2_send;
      end
      if (start || abort_send) begin
        aborted_q <= abort_send;
      end
      if (start || active_fall) begin
        active_q <= start;
      end
    end
  end

  // March walks, cluster class first
  assign class_depth_m1 = {regs_mbist_cfg.depth_shared_m1, regs_mbist_cfg.depth_cluster_m1};

  for (genvar index = 0; index < Classes; index++) begin : g_march
    wkl_mbist_march u_march (
        .clk              (clk),
        .rst_n            (rst_n),
        .regs_march       (regs_mbist_cfg.march),
        .regs_march_length(regs_mbist_cfg.march_length),
        .regs_pause_length(regs_mbist_cfg.pause_length),
        .regs_backgrounds (regs_mbist_cfg.backgrounds),
        .regs_depth_m1    (class_depth_m1[index]),
        .ctrl_march_start (march_start),
        .ctrl_march_pass2 (pass2_q),
        .ctrl_march_stop  (abort_send),
        .march_cmd        (march_cmd[index]),
        .march_tag        (march_tag[index]),
        .march_pausing    (march_pausing[index]),
        .march_running    (march_running[index])
    );
  end

  // Session commands, the same for both classes
  mem_cmd_t   session_cmd;
  mbist_tag_t session_tag;

  always_comb begin
    session_cmd = '0;
    session_cmd.valid = start || pass2_send || query_send || commit_send || abort_send;
    if (start) begin
      session_cmd.op = mem_op_e'(regs_mbist_cfg.fresh ? MEM_OP_START_FRESH : MEM_OP_START);
    end else if (abort_send) begin
      session_cmd.op = MEM_OP_DISCARD;
    end else if (pass2_send) begin
      session_cmd.op = MEM_OP_PASS2;
    end else if (query_send) begin
      session_cmd.op = MEM_OP_QUERY;
      session_cmd.addr[3:0] = (schedule_q == SCHEDULE_COLLECT) ? 4'(query_q) : '0;
    end else if (commit_send) begin
      session_cmd.op = mem_op_e'(regs_mbist_cfg.repair_enable ? MEM_OP_COMMIT : MEM_OP_DISCARD);
    end
  end

  always_comb begin
    session_tag = '0;
    session_tag.query = query_send;
    session_tag.addr = session_cmd.addr;
  end

  // A march operation never meets a session command, because the walks run only in
  // SCHEDULE_PASS, where only DISCARD can be sent, and DISCARD stops them in that cycle.
  mem_cmd_t   cmd_cluster_next;
  mem_cmd_t   cmd_shared_next;
  mbist_tag_t tag_cluster_next;
  mbist_tag_t tag_shared_next;

  assign cmd_cluster_next = session_cmd.valid ? session_cmd : march_cmd[0];
  assign cmd_shared_next  = session_cmd.valid ? session_cmd : march_cmd[1];
  assign tag_cluster_next = session_cmd.valid ? session_tag : march_tag[0];
  assign tag_shared_next  = session_cmd.valid ? session_tag : march_tag[1];

  // Replicated output registers
  // The cluster copies are logically identical and synthesis would merge them, so every
  // copy carries keep. One merged register would drive all 16 clusters across the die.
  logic active_next;
  position_mask_t active_cluster_next;
  position_mask_t active_shared_next;

  assign active_next = start || (active_q && !active_fall);
  assign active_cluster_next = active_next ? regs_mbist_cfg.positions_cluster : '0;
  assign active_shared_next = active_next ? regs_mbist_cfg.positions_shared : '0;

  // The shared copy carries keep too, because its op bits above READ and WRITE equal the
  // cluster copies' and would otherwise be merged into one of them.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_copy
    mem_cmd_t cmd_next;
    position_mask_t active_partition_next;
    mem_cmd_t cmd_q;
    position_mask_t active_partition_q;

    if (partition == SHARED_PARTITION) begin : g_shared
      assign cmd_next = cmd_shared_next;
      assign active_partition_next = active_shared_next;
    end else begin : g_cluster
      assign cmd_next = cmd_cluster_next;
      assign active_partition_next = active_cluster_next;
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_q <= '0;
        active_partition_q <= '0;
      end else begin
        cmd_q <= cmd_next;
        active_partition_q <= active_partition_next;
      end
    end

    assign lbist_mem_cmd[partition] = cmd_q;
    assign lbist_mem_active[partition] = active_partition_q;
  end

  // Fail logger
  position_mask_t [NUM_PARTITIONS-1:0] fail_map;
  logic [NUM_PARTITIONS-1:0] map_failed;
  logic [NUM_PARTITIONS-1:0] unrepairable;
  logic [NUM_PARTITIONS-1:0] kept;
  logic [MBIST_REPAIR_COUNT_WIDTH-1:0] repairs;
  logic [MBIST_REPAIR_COUNT_WIDTH-1:0] transients;
  mem_fail_entry_t fifo_head;
  logic [MEM_FAIL_COUNT_WIDTH-1:0] fifo_count;
  logic [DROP_COUNT_WIDTH-1:0] fifo_dropped;
  logic log_busy;

  wkl_mbist_log #(
      .STAGES(MBIST_STAGES)
  ) u_log (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_log_clear      (start),
      .ctrl_log_tag_cluster(tag_cluster_next),
      .ctrl_log_tag_shared (tag_shared_next),
      .mem_lbist_fail      (mem_lbist_fail),
      .regs_log_fifo_pop   (regs_mbist.fifo_pop),
      .log_fail_map        (fail_map),
      .log_fail_any        (fail_any),
      .log_fail_partitions (map_failed),
      .log_fifo_head       (fifo_head),
      .log_fifo_count      (fifo_count),
      .log_fifo_dropped    (fifo_dropped),
      .log_unrepairable    (unrepairable),
      .log_kept            (kept),
      .log_repairs         (repairs),
      .log_transients      (transients),
      .log_busy            (log_busy)
  );

  // Outcome
  // A completed session fails a collar that is unrepairable, or that kept a spare while
  // repair is off. An aborted one counts every fail-map bit, since nothing was committed.
  // The answers are all in by F + 2K + 8 and the registers below are read at done, more
  // than K + 5 cycles later.
  logic [NUM_PARTITIONS-1:0] collar_failed;
  logic [NUM_PARTITIONS-1:0] partition_failed_q;
  logic repaired_q;

  assign collar_failed = unrepairable | (regs_mbist_cfg.repair_enable ? '0 : kept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partition_failed_q <= '0;
      repaired_q <= 1'b0;
    end else if (schedule_q == SCHEDULE_COMMIT) begin
      partition_failed_q <= aborted_q ? map_failed : collar_failed;
      repaired_q <= regs_mbist_cfg.repair_enable && (repairs != '0);
    end
  end

  // Result, posted with done. Done is a flop too, set on the edge where the commit wait
  // reaches 0, so everything the sequencer takes at done leaves flops.
  mbist_result_e result_q;
  logic memory_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= MBIST_RESULT_NONE;
      memory_q <= 1'b0;
    end else if (schedule_q == SCHEDULE_COMMIT) begin
      memory_q <= (partition_failed_q != '0);
      if (aborted_q) begin
        result_q <= MBIST_RESULT_ABORTED;
      end else if (partition_failed_q != '0) begin
        result_q <= MBIST_RESULT_FAIL;
      end else if (repaired_q) begin
        result_q <= MBIST_RESULT_REPAIRED;
      end else begin
        result_q <= MBIST_RESULT_PASS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (schedule_q == SCHEDULE_COMMIT) && (wait_q == wait_t'(1));
    end
  end

  assign commit_over = done_q;

  // Sequencer side
  // The outcome fields hold the last session's values and count only with done.
  always_comb begin
    mbist_seq = '0;
    mbist_seq.marching = (schedule_q == SCHEDULE_PASS) || (schedule_q == SCHEDULE_DRAIN);
    mbist_seq.collecting = (schedule_q == SCHEDULE_COLLECT);
    mbist_seq.committing = (schedule_q == SCHEDULE_COMMIT);
    mbist_seq.done = done_q;
    mbist_seq.progress = mbist_seq.marching || mbist_seq.collecting;
    mbist_seq.result = result_q;
    mbist_seq.fence = partition_failed_q[NUM_CLUSTERS-1:0];
    mbist_seq.memory = memory_q;
  end

  // The counts are posted with done from flops
  logic [MBIST_REPAIR_COUNT_WIDTH-1:0] report_repairs_q;
  logic [MBIST_REPAIR_COUNT_WIDTH-1:0] report_transients_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_repairs_q <= '0;
      report_transients_q <= '0;
    end else if (schedule_q == SCHEDULE_COMMIT) begin
      report_repairs_q <= regs_mbist_cfg.repair_enable ? repairs : '0;
      report_transients_q <= transients;
    end
  end

  always_comb begin
    mbist_report_count = '0;
    mbist_report_count.valid = done_q && !aborted_q;
    mbist_report_count.repairs = report_repairs_q;
    mbist_report_count.transients = report_transients_q;
  end

  // Repair chain
  logic chain_busy;
  logic [CHAIN_WORD_WIDTH-1:0] chain_data;

  wkl_mbist_chain #(
      .STAGES(MBIST_STAGES)
  ) u_chain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_chain_capture  (regs_mbist.chain_capture),
      .regs_chain_update   (regs_mbist.chain_update),
      .regs_chain_shift    (regs_mbist.chain_shift),
      .regs_chain_partition(regs_mbist.chain_partition),
      .regs_chain_data     (regs_mbist.chain_data),
      .lbist_mem_chain     (lbist_mem_chain),
      .mem_lbist_chain     (mem_lbist_chain),
      .chain_busy          (chain_busy),
      .chain_data          (chain_data)
  );

  // Register file side
  always_comb begin
    mbist_regs = '0;
    mbist_regs.fail_map = fail_map;
    mbist_regs.fifo_head = fifo_head;
    mbist_regs.fifo_count = fifo_count;
    mbist_regs.fifo_dropped = fifo_dropped;
    mbist_regs.pass2 = pass2_q;
    mbist_regs.chain_busy = chain_busy;
    mbist_regs.chain_data = chain_data;
  end

  // Only the checker reads these
  logic unused_status;
  assign unused_status = ^{march_pausing, log_busy};

endmodule
