// Bound checker for wkl_seq_history
module wkl_seq_history_checker
  import wkl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_history_clear,
    input logic snapshot_take,
    input logic snapshot_send,
    input logic snapshot_pending_q,
    input logic vote_inflight_q,
    input logic vote_valid,
    input logic regs_seq_hist_read
);

  // One pending snapshot is enough, so a new one never lands on an unsent one
  no_snapshot_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot_take && !seq_history_clear |-> !snapshot_pending_q || snapshot_send);

  // A vote answers exactly one snapshot
  vote_answers_snapshot_a :
  assert property (@(posedge clk) disable iff (!rst_n) vote_valid |-> vote_inflight_q);

  one_vote_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_send |-> !vote_inflight_q);

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {snapshot_take, vote_valid, regs_seq_hist_read}
  ));

endmodule

bind wkl_seq_history wkl_seq_history_checker seq_history_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_history_clear (seq_history_clear),
    .snapshot_take     (snapshot_take),
    .snapshot_send     (snapshot_send),
    .snapshot_pending_q(snapshot_pending_q),
    .vote_inflight_q   (vote_inflight_q),
    .vote_valid        (cmp_seq_vote.valid),
    .regs_seq_hist_read(regs_seq_hist_read)
);
