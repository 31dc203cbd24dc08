// 32-bit MISR with 16 inputs for one partition

module wkl_misr
  import wkl_pkg::*;
  import wkl_tables_pkg::MISR_POLY;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       seq_session_clear,
    input  compact_t   compactor_word,
    input  tag_t       compactor_tag,
    output signature_t misr_signature,
    output tag_t       misr_tag
);

  signature_t signature_q;
  signature_t signature_next;
  logic step;
  tag_t tag_q;

  assign step = compactor_tag.valid && compactor_tag.compare;

  // Shift with feedback, then add the word into the low half
  assign signature_next = {signature_q[MISR_WIDTH-2:0], 1'b0}
      ^ (signature_q[MISR_WIDTH-1] ? MISR_POLY : '0)
      ^ {{(MISR_WIDTH - COMPACT_WIDTH) {1'b0}}, compactor_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signature_q <= '0;
    end else if (seq_session_clear || step) begin
      signature_q <= seq_session_clear ? '0 : signature_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= compactor_tag;
    end
  end

  assign misr_signature = signature_q;
  assign misr_tag = tag_q;

endmodule
