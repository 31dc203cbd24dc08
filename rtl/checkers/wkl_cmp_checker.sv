// Bound checker for wkl_cmp
module wkl_cmp_checker
  import wkl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 seq_session_clear,
    input cluster_mask_t                        compare_enable,
    input tag_t                                 compactor_tag,
    input logic                                 valid_s1,
    input cluster_mask_t                        pending_s2,
    input logic                                 push_last_slot,
    input logic                                 push_valid,
    input fail_entry_t                          push_entry,
    input logic          [FAIL_COUNT_WIDTH-1:0] fifo_count,
    input logic          [DROP_COUNT_WIDTH-1:0] dropped_q,
    input logic                                 overflow_q,
    input snapshot_t                            seq_cmp_snapshot,
    input vote_t                                cmp_seq_vote,
    input cluster_mask_t                        cmp_seq_failed,
    input logic                                 cmp_seq_busy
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
      last_cluster_q <= push_entry.cluster;
    end
  end

  // Vote requests that have not been answered
  logic vote_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_outstanding_q <= 1'b0;
    end else if (seq_session_clear || seq_cmp_snapshot.valid || cmp_seq_vote.valid) begin
      vote_outstanding_q <= !seq_session_clear && seq_cmp_snapshot.valid;
    end
  end

  // Input spacing
  words_spaced_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      compactor_tag.valid |=> !compactor_tag.valid [* 3]);

  // Push schedule
  pushes_per_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> pushes_q < PushSlots);

  pushes_ascending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushes_q != 0) |-> push_entry.cluster > last_cluster_q);

  push_cluster_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !push_entry.no_majority |-> compare_enable[push_entry.cluster]);

  no_majority_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_entry.no_majority |-> push_entry.cluster == '0 && pushes_q == 0);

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
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmp_snapshot.valid |-> !cmp_seq_busy);

  vote_after_snapshot_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_seq_vote.valid |-> vote_outstanding_q);

  vote_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n || seq_session_clear)
      seq_cmp_snapshot.valid |-> ##VoteLatency cmp_seq_vote.valid);

  vote_majority_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_seq_vote.valid && cmp_seq_vote.no_majority |-> cmp_seq_vote.majority == '0);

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
      {compactor_tag.valid, seq_cmp_snapshot.valid, cmp_seq_vote.valid, cmp_seq_busy, push_valid}
  ));

endmodule

bind wkl_cmp wkl_cmp_checker cmp_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_session_clear(seq_session_clear),
    .compare_enable   (compare_enable),
    .compactor_tag    (compactor_tag),
    .valid_s1         (valid_s1),
    .pending_s2       (pending_s2),
    .push_last_slot   (push_last_slot),
    .push_valid       (push_valid),
    .push_entry       (push_entry),
    .fifo_count       (fifo_count),
    .dropped_q        (dropped_q),
    .overflow_q       (overflow_q),
    .seq_cmp_snapshot (seq_cmp_snapshot),
    .cmp_seq_vote     (cmp_seq_vote),
    .cmp_seq_failed   (cmp_seq_failed),
    .cmp_seq_busy     (cmp_seq_busy)
);
