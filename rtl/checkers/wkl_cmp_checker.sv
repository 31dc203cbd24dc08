// Bound checker for wkl_cmp
module wkl_cmp_checker
  import wkl_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(NUM_CLUSTERS + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 seq_session_clear,
    input cluster_mask_t                        compare_enable,
    input logic                                 word_valid,
    input logic                                 valid_s1,
    input logic                                 word_no_majority,
    input cluster_mask_t                        word_failing,
    input cluster_mask_t                        pending_s2,
    input logic                                 push_last_slot,
    input logic                                 push_valid,
    input cluster_t                             push_cluster,
    input logic                                 push_no_majority,
    input logic          [      CountWidth-1:0] slot_drops,
    input logic          [FAIL_COUNT_WIDTH-1:0] fifo_count,
    input logic          [DROP_COUNT_WIDTH-1:0] dropped_q,
    input logic                                 overflow_q,
    input logic                                 snapshot_valid,
    input logic                                 vote_valid,
    input logic                                 vote_no_majority,
    input signature_t                           vote_majority,
    input cluster_mask_t                        cmp_seq_failed,
    input logic                                 cmp_seq_busy,
    input logic                                 cmp_seq_vote_busy
);

  localparam int unsigned PushSlots = 4;
  localparam int unsigned VoteLatency = 34;

  // Pushes of the word now in stage 2
  int unsigned pushes_q;
  cluster_t last_cluster_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes_q <= 0;
      last_cluster_q <= '0;
    end else if (valid_s1 || seq_session_clear) begin
      pushes_q <= 0;
    end else if (push_valid) begin
      pushes_q <= pushes_q + 1;
      last_cluster_q <= push_cluster;
    end
  end

  // Entries of the word now in stage 2 and those pushed so far
  // A word without a majority has the one entry of cluster 0.
  cluster_mask_t word_entries_q;
  cluster_mask_t pushed_q;
  cluster_mask_t push_mask;
  cluster_mask_t left_over;
  int unsigned   left_over_count;

  assign push_mask = cluster_mask_t'(1) << push_cluster;
  assign left_over = word_entries_q & ~pushed_q & ~push_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_entries_q <= '0;
      pushed_q <= '0;
    end else if (seq_session_clear) begin
      word_entries_q <= '0;
      pushed_q <= '0;
    end else if (valid_s1) begin
      word_entries_q <= word_no_majority ? cluster_mask_t'(1) : word_failing;
      pushed_q <= '0;
    end else if (push_valid) begin
      pushed_q <= pushed_q | push_mask;
    end
  end

  always_comb begin
    left_over_count = 0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      left_over_count = left_over_count + int'(left_over[cluster]);
    end
  end

  // Vote requests that have not been answered
  logic vote_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_outstanding_q <= 1'b0;
    end else if (seq_session_clear || snapshot_valid || vote_valid) begin
      vote_outstanding_q <= !seq_session_clear && snapshot_valid;
    end
  end

  // Input spacing
  words_spaced_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |=> !word_valid [* 3]);

  // Push schedule
  pushes_per_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> pushes_q < PushSlots);

  pushes_ascending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushes_q != 0) |-> push_cluster > last_cluster_q);

  push_cluster_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !push_no_majority |-> compare_enable[push_cluster]);

  no_majority_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_no_majority |-> push_cluster == '0 && pushes_q == 0);

  push_new_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> word_entries_q[push_cluster] && !pushed_q[push_cluster]);

  left_over_dropped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_last_slot |-> int'(slot_drops) == left_over_count);

  pending_makes_word_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_s2 != '0 |->
      (pending_s2 | pushed_q) == word_entries_q && (pending_s2 & pushed_q) == '0);

  previous_word_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s1 |-> (pending_s2 == '0) || push_last_slot);

  // FIFO and drops
  fifo_count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= FAIL_FIFO_DEPTH);

  overflow_matches_drops_a :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_q == (dropped_q != '0));

  dropped_never_falls_a :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_session_clear |=> dropped_q >= $past(
      dropped_q
  ));

  // Vote handshake
  snapshot_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_valid |-> !cmp_seq_vote_busy);

  vote_after_snapshot_a :
  assert property (@(posedge clk) disable iff (!rst_n) vote_valid |-> vote_outstanding_q);

  vote_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || seq_session_clear)
      snapshot_valid |-> ##VoteLatency vote_valid);

  vote_majority_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vote_valid && vote_no_majority |-> vote_majority == '0);

  // Failed clusters only grow within a session
  failed_grow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_session_clear |=> (cmp_seq_failed & $past(
      cmp_seq_failed
  )) == $past(
      cmp_seq_failed
  ));

  busy_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> cmp_seq_busy);

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {word_valid, snapshot_valid, vote_valid, cmp_seq_busy, push_valid}
  ));

endmodule

bind wkl_cmp wkl_cmp_checker cmp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_session_clear(seq_session_clear),
    .compare_enable   (compare_enable),
    .word_valid       (compactor_tag.valid),
    .valid_s1         (valid_s1),
    .word_no_majority (no_majority),
    .word_failing     (failing),
    .pending_s2       (pending_s2),
    .push_last_slot   (push_last_slot),
    .push_valid       (push_valid),
    .push_cluster     (push_entry.cluster),
    .push_no_majority (push_entry.no_majority),
    .slot_drops       (slot_drops),
    .fifo_count       (fifo_count),
    .dropped_q        (dropped_q),
    .overflow_q       (overflow_q),
    .snapshot_valid   (seq_cmp_snapshot.valid),
    .vote_valid       (cmp_seq_vote.valid),
    .vote_no_majority (cmp_seq_vote.no_majority),
    .vote_majority    (cmp_seq_vote.majority),
    .cmp_seq_failed   (cmp_seq_failed),
    .cmp_seq_busy     (cmp_seq_busy),
    .cmp_seq_vote_busy(cmp_seq_vote_busy)
);
