// Bound checker for wkl_compactor
module wkl_compactor_checker
  import wkl_pkg::*;
#(
    parameter int unsigned CHAINS = CLUSTER_CHAINS
) (
    input logic                  clk,
    input logic                  rst_n,
    input tag_t                  seq_resp_tag,
    input logic     [CHAINS-1:0] xctl_mask,
    input compact_t              compactor_word,
    input tag_t                  compactor_tag
);

  localparam int unsigned Latency = 3;

  // Fixed latency, one word per tag
  word_follows_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_resp_tag.valid |-> ##Latency compactor_tag.valid);

  word_has_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n) compactor_tag.valid |-> $past(
      seq_resp_tag.valid, Latency
  ));

  tag_carried_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      compactor_tag.valid |-> compactor_tag == $past(
      seq_resp_tag, Latency
  ));

  // A cycle with every chain masked gives a word of 0
  all_masked_word_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) compactor_tag.valid && (&$past(
      xctl_mask
  )) |-> compactor_word == '0);

endmodule

bind wkl_compactor wkl_compactor_checker #(
    .CHAINS(CHAINS)
) compactor_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_resp_tag  (seq_resp_tag),
    .xctl_mask     (xctl_mask),
    .compactor_word(compactor_word),
    .compactor_tag (compactor_tag)
);
