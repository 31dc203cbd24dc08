// Interval signature vote over the enabled clusters
//
// We take the 16 cluster snapshots and run a Boyer-Moore majority pass over them, one
// cluster per cycle, and then a second pass that counts how many enabled clusters hold
// the candidate and marks those that differ. The candidate is the majority only when it
// is held by more than half of at least three enabled clusters. Each cycle needs one
// 32-bit compare, so the vote takes 16 + 16 + 1 cycles and the result follows a cycle
// later.

module wkl_cmp_vote
  import wkl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          seq_session_clear,
    input  cluster_mask_t regs_compare_enable,
    input  snapshot_t     seq_cmp_snapshot,
    output vote_t         cmp_seq_vote,
    output cluster_mask_t vote_cmp_differ,
    output logic          vote_cmp_busy
);

  localparam int unsigned CountWidth = $clog2(NUM_CLUSTERS + 1);
  localparam logic [CLUSTER_WIDTH-1:0] LastCluster = CLUSTER_WIDTH'(NUM_CLUSTERS - 1);
  localparam logic [CountWidth-1:0] MinimumClusters = CountWidth'(3);

  typedef enum logic [1:0] {
    VOTE_IDLE,
    VOTE_ELECT,
    VOTE_COUNT,
    VOTE_DECIDE
  } vote_state_e;


  vote_state_e state_q;
  vote_state_e state_next;
  logic [CLUSTER_WIDTH-1:0] index_q;
  logic start;
  logic stepping;
  logic last_index;

  signature_t [NUM_CLUSTERS-1:0] signature_q;
  cluster_mask_t enable_q;
  logic [CountWidth-1:0] enabled_count_q;
  interval_t interval_q;

  signature_t selected;
  logic selected_enabled;
  logic selected_match;

  signature_t candidate_q;
  logic [CountWidth-1:0] candidate_count_q;
  logic [CountWidth-1:0] tally_q;
  cluster_mask_t differ_q;
  logic majority;

  assign start = seq_cmp_snapshot.valid && (state_q == VOTE_IDLE) && !seq_session_clear;
  assign stepping = (state_q == VOTE_ELECT) || (state_q == VOTE_COUNT);
  assign last_index = (index_q == LastCluster);

  // Control
  // Ternaries rather than a case statement, so that elaboration infers no don't-care
  assign state_next = vote_state_e'(start ? VOTE_ELECT :
      ((state_q == VOTE_ELECT) && last_index) ? VOTE_COUNT :
      ((state_q == VOTE_COUNT) && last_index) ? VOTE_DECIDE :
      (state_q == VOTE_DECIDE) ? VOTE_IDLE : state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= VOTE_IDLE;
    end else begin
      state_q <= vote_state_e'(seq_session_clear ? VOTE_IDLE : state_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (start || seq_session_clear || stepping) begin
      index_q <= (start || seq_session_clear) ? '0 : index_q + 1'b1;
    end
  end

  // Snapshot capture
  // The sequencer may overwrite its own snapshot while we vote, so we keep a copy.
  always_ff @(posedge clk) begin
    if (start) begin
      signature_q <= seq_cmp_snapshot.cluster_signature;
      interval_q  <= seq_cmp_snapshot.interval;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
      enabled_count_q <= '0;
    end else if (start) begin
      enable_q <= regs_compare_enable;
      enabled_count_q <= popcount16(regs_compare_enable);
    end
  end

  assign selected = signature_q[index_q];
  assign selected_enabled = enable_q[index_q];
  assign selected_match = (selected == candidate_q);

  // Candidate pass
  always_ff @(posedge clk) begin
    if ((state_q == VOTE_ELECT) && selected_enabled && (candidate_count_q == '0)) begin
      candidate_q <= selected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_count_q <= '0;
    end else if (start || ((state_q == VOTE_ELECT) && selected_enabled)) begin
      candidate_count_q <= start ? '0 :
          ((candidate_count_q == '0) || selected_match) ? candidate_count_q + 1'b1 :
          candidate_count_q - 1'b1;
    end
  end

  // Counting pass
  // The differ mask shifts in from the top, so cluster c sits in bit c after 16 cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_q <= '0;
    end else if (start || ((state_q == VOTE_COUNT) && selected_enabled && selected_match)) begin
      tally_q <= start ? '0 : tally_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == VOTE_COUNT) begin
      differ_q <= {selected_enabled && !selected_match, differ_q[NUM_CLUSTERS-1:1]};
    end
  end

  // Decision
  assign majority = (enabled_count_q >= MinimumClusters) &&
      ({tally_q, 1'b0} > {1'b0, enabled_count_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_seq_vote.valid <= 1'b0;
    end else begin
      cmp_seq_vote.valid <= (state_q == VOTE_DECIDE) && !seq_session_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_seq_vote.interval <= '0;
      cmp_seq_vote.no_majority <= 1'b0;
      cmp_seq_vote.majority <= '0;
      vote_cmp_differ <= '0;
    end else if (state_q == VOTE_DECIDE) begin
      cmp_seq_vote.interval <= interval_q;
      cmp_seq_vote.no_majority <= !majority;
      cmp_seq_vote.majority <= majority ? candidate_q : '0;
      vote_cmp_differ <= majority ? differ_q : '0;
    end
  end

  assign vote_cmp_busy = (state_q != VOTE_IDLE);

endmodule
