// Bound checker for wkl_tap
module wkl_tap_checker
  import wkl_pkg::*;
(
    input logic                          tck,
    input logic                          trst_n,
    input logic                          tms,
    input tap_state_e                    state_q,
    input logic       [TAP_IR_WIDTH-1:0] ir_q,
    input logic       [TAP_IR_WIDTH-1:0] ir_shift_q,
    input logic                          dr_shift_bit,
    input logic                          tdo,
    input logic                          tdo_en,
    input logic                          access_valid
);

  logic shifting;

  assign shifting = state_q == TAP_SHIFT_IR || state_q == TAP_SHIFT_DR;

  // TDO timing
  // We keep TDO as it was at the rising edge, and the next falling edge must still see
  // that value, so TDO can only move at a falling edge.
  logic tdo_at_rise_q;
  logic tdo_en_at_rise_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_at_rise_q    <= 1'b0;
      tdo_en_at_rise_q <= 1'b0;
    end else begin
      tdo_at_rise_q    <= tdo;
      tdo_en_at_rise_q <= tdo_en;
    end
  end

  tdo_on_falling_edge_a :
  assert property (@(negedge tck) disable iff (!trst_n)
      tdo == tdo_at_rise_q && tdo_en == tdo_en_at_rise_q);

  tdo_en_in_shift_a :
  assert property (@(posedge tck) disable iff (!trst_n) tdo_en == shifting);

  tdo_shift_ir_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      state_q == TAP_SHIFT_IR |-> tdo == ir_shift_q[0]);

  tdo_shift_dr_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      state_q == TAP_SHIFT_DR |-> tdo == dr_shift_bit);

  // Controller and instruction register
  tms_reset_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      tms [* 5] |=> state_q == TAP_TEST_LOGIC_RESET);

  idcode_in_reset_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      state_q == TAP_TEST_LOGIC_RESET |=> ir_q == TAP_IR_IDCODE);

  capture_ir_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      state_q == TAP_CAPTURE_IR |=> ir_shift_q == TAP_IR_CAPTURE);

  // Register access handed to the crossing
  access_one_cycle_a :
  assert property (@(posedge tck) disable iff (!trst_n) access_valid |=> !access_valid);

  access_after_update_a :
  assert property (@(posedge tck) disable iff (!trst_n) access_valid |-> $past(
      state_q == TAP_UPDATE_DR && ir_q == TAP_IR_REG_ACCESS
  ));

endmodule

bind wkl_tap wkl_tap_checker tap_checker (
    .tck         (tck),
    .trst_n      (trst_n),
    .tms         (tms),
    .state_q     (state_q),
    .ir_q        (ir_q),
    .ir_shift_q  (ir_shift_q),
    .dr_shift_bit(dr_shift_q[0]),
    .tdo         (tdo),
    .tdo_en      (tdo_en),
    .access_valid(tap_cdc_access.valid)
);
