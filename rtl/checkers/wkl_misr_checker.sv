// Bound checker for wkl_misr
module wkl_misr_checker
  import wkl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       seq_session_clear,
    input logic       word_valid,
    input logic       word_compare,
    input signature_t misr_signature,
    input logic       misr_tag_valid
);

  // The signature moves only on a compared word or a clear
  signature_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_session_clear && !(word_valid && word_compare)
      |=> $stable(
      misr_signature
  ));

  clear_wins_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_session_clear |=> misr_signature == '0);

  // The tag follows the word by one cycle
  tag_follows_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> misr_tag_valid == $past(
      word_valid
  ));

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_session_clear, word_valid}
  ));

endmodule

bind wkl_misr wkl_misr_checker misr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_session_clear(seq_session_clear),
    .word_valid       (compactor_tag.valid),
    .word_compare     (compactor_tag.compare),
    .misr_signature   (misr_signature),
    .misr_tag_valid   (misr_tag.valid)
);
