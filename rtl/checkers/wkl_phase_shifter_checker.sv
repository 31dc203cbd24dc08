// Bound checker for wkl_phase_shifter
module wkl_phase_shifter_checker
  import wkl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  occ_prpg_advance,
    input logic                  seq_session_clear,
    input logic [NUM_CHAINS-1:0] lbist_chain_scan_in
);

  logic advance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= occ_prpg_advance;
    end
  end

  // Every cluster copy drives the same stimulus
  for (genvar cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin : g_copy
    cluster_copies_equal_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lbist_chain_scan_in[cluster*CLUSTER_CHAINS+:CLUSTER_CHAINS]
        == lbist_chain_scan_in[0+:CLUSTER_CHAINS]);
  end

  // Scan-in changes only on the edge two cycles after an advance
  scan_in_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !advance_q |=> $stable(lbist_chain_scan_in));

  // Advances are one shift period apart
  advance_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_prpg_advance |=> !occ_prpg_advance [* SHIFT_PERIOD - 1]);

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {occ_prpg_advance, seq_session_clear}
  ));

endmodule

bind wkl_phase_shifter wkl_phase_shifter_checker phase_shifter_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .occ_prpg_advance   (occ_prpg_advance),
    .seq_session_clear  (seq_session_clear),
    .lbist_chain_scan_in(lbist_chain_scan_in)
);
