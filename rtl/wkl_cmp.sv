// Cross-cluster comparator, fail FIFO and first-fail registers
//
// Every compared shift cycle we count, per compactor bit, the enabled clusters that
// have the bit set (stage 1), and then form the majority word and each cluster's
// mismatch against it (stage 2). The failing clusters are pushed into the fail FIFO one
// per cycle in ascending order, at most four per word, and the rest are counted as
// dropped. The interval vote runs beside this in its own submodule.

module wkl_cmp
  import wkl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the compare enable of the session configuration is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             seq_session_clear,
    input  compact_t      [NUM_CLUSTERS-1:0] compactor_word,
    // The comparator steps on compare alone, which the sequencer clears in compressed sessions
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_t                             compactor_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  snapshot_t                        seq_cmp_snapshot,
    output vote_t                            cmp_seq_vote,
    output cluster_mask_t                    cmp_seq_failed,
    output logic                             cmp_seq_busy,
    output logic                             cmp_seq_vote_busy,
    input  logic                             regs_cmp_fifo_pop,
    output cmp_status_t                      cmp_regs_status
);

  localparam int unsigned CountWidth = $clog2(NUM_CLUSTERS + 1);
  localparam int unsigned PushSlots = SHIFT_PERIOD;
  localparam int unsigned SlotWidth = $clog2(PushSlots);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(PushSlots - 1);
  localparam logic [CountWidth-1:0] MinimumClusters = CountWidth'(3);
  localparam int unsigned IncrementWidth = CountWidth;

  if (NUM_CLUSTERS != 16 || COMPACT_WIDTH != 16) begin : g_size_check
    $error("wkl_cmp: the popcount trees are built for 16 clusters of 16-bit words");
  end


  cluster_mask_t compare_enable;
  logic word_accept;

  assign compare_enable = regs_cfg.compare_enable;
  assign word_accept = compactor_tag.valid && compactor_tag.compare && !seq_session_clear;

  // Stage 1: per-position counts
  logic [COMPACT_WIDTH-1:0][NUM_CLUSTERS-1:0] position_bits;
  logic [COMPACT_WIDTH-1:0][CountWidth-1:0] position_count;

  logic valid_s1;
  compact_t [NUM_CLUSTERS-1:0] word_s1;
  cluster_mask_t enable_s1;
  logic [CountWidth-1:0] enabled_count_s1;
  logic [COMPACT_WIDTH-1:0][CountWidth-1:0] count_s1;
  pattern_t pattern_s1;
  shift_t shift_s1;

  for (genvar position = 0; position < COMPACT_WIDTH; position++) begin : g_position_count
    for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster
      assign position_bits[position][cluster] = compactor_word[cluster][position] &&
          compare_enable[cluster];
    end
    assign position_count[position] = popcount16(position_bits[position]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= word_accept;
    end
  end

  // Stage registers below the valid bits are written before they are read
  always_ff @(posedge clk) begin
    if (word_accept) begin
      word_s1 <= compactor_word;
      enable_s1 <= compare_enable;
      enabled_count_s1 <= popcount16(compare_enable);
      count_s1 <= position_count;
      pattern_s1 <= compactor_tag.pattern;
      shift_s1 <= compactor_tag.shift;
    end
  end

  // Stage 2: majority, ties and mismatches
  logic [CountWidth:0] enabled_twice;
  compact_t majority_word;
  compact_t tie_word;
  logic too_few;
  logic no_majority;
  compact_t [NUM_CLUSTERS-1:0] mismatch;
  cluster_mask_t failing;

  assign enabled_twice = {1'b0, enabled_count_s1};
  assign too_few = (enabled_count_s1 < MinimumClusters);

  for (genvar position = 0; position < COMPACT_WIDTH; position++) begin : g_majority
    assign majority_word[position] = ({count_s1[position], 1'b0} > enabled_twice);
    assign tie_word[position] = ({count_s1[position], 1'b0} == enabled_twice);
  end

  assign no_majority = too_few || (tie_word != '0);

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_mismatch
    assign mismatch[cluster] = enable_s1[cluster] ? (word_s1[cluster] ^ majority_word) : '0;
    assign failing[cluster]  = (mismatch[cluster] != '0);
  end

  logic fresh_s2;
  logic no_majority_s2;
  cluster_mask_t pending_s2;
  logic [SlotWidth-1:0] slot_s2;
  compact_t [NUM_CLUSTERS-1:0] mismatch_load;
  compact_t [NUM_CLUSTERS-1:0] mismatch_s2;
  pattern_t pattern_s2;
  shift_t shift_s2;

  // Push schedule
  cluster_mask_t push_lowest;
  cluster_mask_t push_remaining;
  logic push_valid;
  logic push_last_slot;
  fail_entry_t push_entry;

  assign push_lowest = pending_s2 & (~pending_s2 + 1'b1);
  assign push_remaining = pending_s2 & ~push_lowest;
  assign push_valid = (pending_s2 != '0);
  assign push_last_slot = (slot_s2 == LastSlot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s2 <= 1'b0;
    end else begin
      fresh_s2 <= valid_s1 && !seq_session_clear;
    end
  end

  // A word without a majority leaves one entry for cluster 0 that carries the ties
  cluster_mask_t pending_next;

  assign pending_next = (seq_session_clear || (push_valid && push_last_slot && !valid_s1)) ? '0 :
      valid_s1 ? (no_majority ? cluster_mask_t'(1) : failing) : push_remaining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_s2 <= '0;
      slot_s2 <= '0;
    end else if (seq_session_clear || valid_s1 || push_valid) begin
      pending_s2 <= pending_next;
      slot_s2 <= (seq_session_clear || valid_s1) ? '0 : slot_s2 + 1'b1;
    end
  end

  always_comb begin
    mismatch_load = mismatch;
    if (no_majority) begin
      mismatch_load[0] = too_few ? '1 : tie_word;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      no_majority_s2 <= no_majority;
      mismatch_s2 <= mismatch_load;
      pattern_s2 <= pattern_s1;
      shift_s2 <= shift_s1;
    end
  end

  // Entry of the lowest pending cluster
  always_comb begin
    push_entry = '0;
    push_entry.no_majority = no_majority_s2;
    push_entry.shift = shift_s2;
    push_entry.pattern = pattern_s2;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (push_lowest[cluster]) begin
        push_entry.cluster  = push_entry.cluster | CLUSTER_WIDTH'(cluster);
        push_entry.mismatch = push_entry.mismatch | mismatch_s2[cluster];
      end
    end
  end

  // Fail FIFO
  logic fifo_full;
  logic fifo_empty;
  fail_entry_t fifo_head;
  logic [FAIL_COUNT_WIDTH-1:0] fifo_count;

  wkl_fifo #(
      .DEPTH(FAIL_FIFO_DEPTH),
      .WIDTH($bits(fail_entry_t))
  ) u_fail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (seq_session_clear),
      .push     (push_valid),
      .push_data(push_entry),
      .full     (fifo_full),
      .pop      (regs_cmp_fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // Drops
  // Entries beyond the fourth slot are counted in one go at the last slot, and a push
  // that meets a full FIFO without a pop counts one more.
  logic full_drop;
  logic [IncrementWidth-1:0] slot_drops;
  logic [IncrementWidth-1:0] drop_increment_q;
  logic [DROP_COUNT_WIDTH:0] dropped_sum;
  logic [DROP_COUNT_WIDTH-1:0] dropped_q;
  logic overflow_q;

  assign full_drop  = push_valid && fifo_full && !regs_cmp_fifo_pop;
  assign slot_drops = (push_valid && push_last_slot) ? popcount16(push_remaining) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_increment_q <= '0;
    end else begin
      drop_increment_q <= seq_session_clear ? '0 : slot_drops + IncrementWidth'(full_drop);
    end
  end

  assign dropped_sum = {1'b0, dropped_q} + (DROP_COUNT_WIDTH + 1)'(drop_increment_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q  <= '0;
      overflow_q <= 1'b0;
    end else if (seq_session_clear || (drop_increment_q != '0)) begin
      dropped_q <= seq_session_clear ? '0 :
          dropped_sum[DROP_COUNT_WIDTH] ? '1 : dropped_sum[DROP_COUNT_WIDTH-1:0];
      overflow_q <= !seq_session_clear;
    end
  end

  // First fails
  // In the first push cycle the pending mask still holds every failing cluster.
  first_fail_t [NUM_CLUSTERS-1:0] first_fail_q;
  first_fail_t first_fail_new;
  logic record_first_fail;

  assign record_first_fail = fresh_s2 && !no_majority_s2;

  always_comb begin
    first_fail_new         = '0;
    first_fail_new.valid   = 1'b1;
    first_fail_new.pattern = pattern_s2;
    first_fail_new.shift   = shift_s2;
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_first_fail
    first_fail_t record_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_q <= '0;
      end else if (seq_session_clear ||
                   (record_first_fail && pending_s2[cluster] && !record_q.valid)) begin
        record_q <= seq_session_clear ? '0 : first_fail_new;
      end
    end

    assign first_fail_q[cluster] = record_q;
  end

  // Interval vote
  cluster_mask_t vote_cmp_differ;
  logic vote_cmp_busy;
  vote_fail_t [NUM_CLUSTERS-1:0] vote_fail_q;
  vote_fail_t vote_fail_new;
  logic record_vote_fail;

  wkl_cmp_vote u_vote (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_session_clear  (seq_session_clear),
      .regs_compare_enable(compare_enable),
      .seq_cmp_snapshot   (seq_cmp_snapshot),
      .cmp_seq_vote       (cmp_seq_vote),
      .vote_cmp_differ    (vote_cmp_differ),
      .vote_cmp_busy      (vote_cmp_busy)
  );

  assign record_vote_fail = cmp_seq_vote.valid && !cmp_seq_vote.no_majority;

  always_comb begin
    vote_fail_new          = '0;
    vote_fail_new.valid    = 1'b1;
    vote_fail_new.interval = cmp_seq_vote.interval;
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_vote_fail
    vote_fail_t record_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_q <= '0;
      end else if (seq_session_clear ||
                   (record_vote_fail && vote_cmp_differ[cluster] && !record_q.valid)) begin
        record_q <= seq_session_clear ? '0 : vote_fail_new;
      end
    end

    assign vote_fail_q[cluster] = record_q;
  end

  // No-majority flag, from a compared word or an interval
  logic no_majority_q;
  logic no_majority_seen;

  assign no_majority_seen = (fresh_s2 && no_majority_s2) ||
      (cmp_seq_vote.valid && cmp_seq_vote.no_majority);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_majority_q <= 1'b0;
    end else if (seq_session_clear || no_majority_seen) begin
      no_majority_q <= !seq_session_clear;
    end
  end

  // Sequencer side
  // The vote keeps its own copy of the signatures and needs nothing from the push
  // pipeline, so the snapshot hand-off waits for the vote alone. The full busy only
  // tells the sequencer that the first fails are final.
  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_failed
    assign cmp_seq_failed[cluster] = first_fail_q[cluster].valid || vote_fail_q[cluster].valid;
  end

  assign cmp_seq_busy = vote_cmp_busy || valid_s1 || fresh_s2 ||
      ((push_remaining != '0) && !push_last_slot);
  assign cmp_seq_vote_busy = vote_cmp_busy;

  logic unused_tag;
  assign unused_tag = ^{compactor_tag.last_shift, compactor_tag.interval_end};

  // Register file side
  always_comb begin
    cmp_regs_status             = '0;
    cmp_regs_status.head        = fifo_empty ? '0 : fifo_head;
    cmp_regs_status.count       = fifo_count;
    cmp_regs_status.dropped     = dropped_q;
    cmp_regs_status.overflow    = overflow_q;
    cmp_regs_status.no_majority = no_majority_q;
    cmp_regs_status.first_fail  = first_fail_q;
    cmp_regs_status.vote_fail   = vote_fail_q;
  end

endmodule
