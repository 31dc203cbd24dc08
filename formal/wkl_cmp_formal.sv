// Formal harness for the fail-FIFO push schedule of wkl_cmp
//
// The 16 cluster words, the compare enables, the session clear and the pops are free
// inputs, so every pattern of failing clusters and ties is reached. The compare
// enables are held, as in a session, and words arrive at least a shift period apart.
// No snapshot is handed over, because the interval vote has no part in the schedule.
module wkl_cmp_formal
  import wkl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             seq_session_clear,
    input compact_t      [NUM_CLUSTERS-1:0] compactor_word,
    input logic                             word_valid,
    input logic                             word_compare,
    input cluster_mask_t                    compare_enable,
    input logic                             fifo_pop
);

  localparam int unsigned PushSlots = 4;

  cfg_t regs_cfg;
  tag_t compactor_tag;
  vote_t cmp_seq_vote;
  cluster_mask_t cmp_seq_failed;
  logic cmp_seq_busy;
  cmp_status_t cmp_regs_status;

  always_comb begin
    regs_cfg                = '0;
    regs_cfg.compare_enable = compare_enable;
    compactor_tag           = '0;
    compactor_tag.valid     = word_valid;
    compactor_tag.compare   = word_compare;
  end

  wkl_cmp u_cmp (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg         (regs_cfg),
      .seq_session_clear(seq_session_clear),
      .compactor_word   (compactor_word),
      .compactor_tag    (compactor_tag),
      .seq_cmp_snapshot ('0),
      .cmp_seq_vote     (cmp_seq_vote),
      .cmp_seq_failed   (cmp_seq_failed),
      .cmp_seq_busy     (cmp_seq_busy),
      .regs_cmp_fifo_pop(fifo_pop),
      .cmp_regs_status  (cmp_regs_status)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Compare enables locked during a session
  cluster_mask_t compare_enable_q;

  always_ff @(posedge clk) begin
    compare_enable_q <= compare_enable;
  end

  always_comb begin
    if (started_q) begin
      assume (compare_enable == compare_enable_q);
    end
  end

  // Words at least a shift period apart
  logic [1:0] word_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_gap_q <= '0;
    end else if (word_valid) begin
      word_gap_q <= 2'd3;
    end else if (word_gap_q != '0) begin
      word_gap_q <= word_gap_q - 1'b1;
    end
  end

  always_comb begin
    if (word_gap_q != '0) begin
      assume (!word_valid);
    end
  end

  // Entries of the word in stage 2
  logic push_valid;
  logic push_no_majority;
  cluster_t push_cluster;
  cluster_mask_t push_mask;
  cluster_mask_t pending;
  cluster_mask_t word_entries_q;
  cluster_mask_t pushed_q;
  logic [2:0] pushes_q;
  cluster_t last_cluster_q;
  logic word_loaded;

  assign push_valid = u_cmp.push_valid;
  assign push_no_majority = u_cmp.push_entry.no_majority;
  assign push_cluster = u_cmp.push_entry.cluster;
  assign push_mask = cluster_mask_t'(1) << push_cluster;
  assign pending = u_cmp.pending_s2;
  assign word_loaded = u_cmp.valid_s1 && !seq_session_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_entries_q <= '0;
      pushed_q       <= '0;
      pushes_q       <= '0;
      last_cluster_q <= '0;
    end else if (seq_session_clear) begin
      word_entries_q <= '0;
      pushed_q       <= '0;
      pushes_q       <= '0;
    end else if (word_loaded) begin
      word_entries_q <= u_cmp.no_majority ? cluster_mask_t'(1) : u_cmp.failing;
      pushed_q       <= '0;
      pushes_q       <= '0;
    end else if (push_valid) begin
      pushed_q       <= pushed_q | push_mask;
      pushes_q       <= pushes_q + 1'b1;
      last_cluster_q <= push_cluster;
    end
  end

  // Entries left over at the fourth push
  cluster_mask_t left_over;
  logic [4:0] left_over_count;

  assign left_over = word_entries_q & ~pushed_q & ~push_mask;

  always_comb begin
    left_over_count = '0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      left_over_count = left_over_count + 5'(left_over[cluster]);
    end
  end

  // Push schedule
  always_comb begin
    if (rst_n) begin
      if (push_valid) begin
        assert (pushes_q < PushSlots);
        assert (word_entries_q[push_cluster] && !pushed_q[push_cluster]);
        if (pushes_q != '0) begin
          assert (push_cluster > last_cluster_q);
        end
        if (push_no_majority) begin
          assert (push_cluster == '0 && pushes_q == '0);
        end else begin
          assert (compare_enable[push_cluster]);
        end
        if (u_cmp.push_last_slot) begin
          assert (5'(u_cmp.slot_drops) == left_over_count);
        end
      end
      if (u_cmp.valid_s1) begin
        assert (pending == '0 || u_cmp.push_last_slot);
      end
      if (pending != '0) begin
        assert ((pending | pushed_q) == word_entries_q && (pending & pushed_q) == '0);
        assert (3'(u_cmp.slot_s2) == pushes_q);
      end
    end
  end

endmodule
