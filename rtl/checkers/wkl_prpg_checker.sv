// Bound checker for wkl_prpg
module wkl_prpg_checker
  import wkl_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     seq_prpg_load,
    input prpg_t    seq_prpg_seed,
    input logic     occ_prpg_advance,
    input logic     decomp_prpg_clear,
    input compact_t decomp_prpg_inject,
    input prpg_t    prpg_state
);

  // Load and advance never meet
  load_advance_exclusive_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_prpg_load && occ_prpg_advance));

  // Load, clear and hold
  load_takes_seed_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_prpg_load |=> prpg_state == $past(
      seq_prpg_seed
  ));

  clear_zeroes_state_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_prpg_clear && !seq_prpg_load |=> prpg_state == '0);

  state_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_prpg_load && !decomp_prpg_clear && !occ_prpg_advance |=> $stable(
      prpg_state
  ));

  // The transition matrix is nonsingular, so a nonzero state never advances to zero
  no_lockup_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_prpg_advance && !seq_prpg_load && !decomp_prpg_clear && (decomp_prpg_inject == '0)
      && (prpg_state != '0) |=> prpg_state != '0);

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_prpg_load, occ_prpg_advance, decomp_prpg_clear}
  ));

endmodule

bind wkl_prpg wkl_prpg_checker prpg_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_prpg_load     (seq_prpg_load),
    .seq_prpg_seed     (seq_prpg_seed),
    .occ_prpg_advance  (occ_prpg_advance),
    .decomp_prpg_clear (decomp_prpg_clear),
    .decomp_prpg_inject(decomp_prpg_inject),
    .prpg_state        (prpg_state)
);
