// Ring generator shared by the PRPG and the decompressor
//
// The 64-bit state advances once per shift cycle by the constant transition matrix, each
// next-state bit being the parity of the state bits named in its row. A seed load wins
// over everything, then a clear. On an advance the 16 channel bits are XORed into their
// injection stages, and they are 0 outside compressed mode.

module wkl_prpg
  import wkl_pkg::*;
  import wkl_tables_pkg::PRPG_NEXT_MASK;
  import wkl_tables_pkg::PRPG_INJECT_STAGE;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     seq_prpg_load,
    input  prpg_t    seq_prpg_seed,
    input  logic     occ_prpg_advance,
    input  logic     decomp_prpg_clear,
    input  compact_t decomp_prpg_inject,
    output prpg_t    prpg_state
);

  prpg_t state_q;
  prpg_t state_next;
  prpg_t state_write;
  logic  state_enable;
  prpg_t inject_by_stage;

  // Injection sites
  always_comb begin
    inject_by_stage = '0;
    for (int channel = 0; channel < COMPACT_WIDTH; channel++) begin
      inject_by_stage[PRPG_INJECT_STAGE[channel]] ^= decomp_prpg_inject[channel];
    end
  end

  // Transition
  always_comb begin
    for (int stage = 0; stage < PRPG_WIDTH; stage++) begin
      state_next[stage] = ^(state_q & PRPG_NEXT_MASK[stage]) ^ inject_by_stage[stage];
    end
  end

  // State register
  assign state_enable = seq_prpg_load || decomp_prpg_clear || occ_prpg_advance;

  assign state_write  = seq_prpg_load ? seq_prpg_seed : decomp_prpg_clear ? '0 : state_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (state_enable) begin
      state_q <= state_write;
    end
  end

  assign prpg_state = state_q;

endmodule
