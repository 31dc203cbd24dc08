// Multiply-accumulate datapath of one PE
//
// Operands are registered from the filter and ifmap macros, multiplied in the
// next stage and accumulated in the one after. A zero
// operand skips the MAC by gating the product clock, and the accumulator clock
// only runs on valid taps. The PE clock force from the LBIST block holds both
// gates open. The accumulator keeps the finished sum until the PE hands it on.

module wkl_ref_pe_mac
  import wkl_ref_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  scan_en,
    input  logic                  pe_clk_force,
    input  logic [MAC_CHAINS-1:0] scan_in,
    output logic [MAC_CHAINS-1:0] scan_out,
    // Fetch stage
    input  logic                  fetch_valid,
    input  logic                  fetch_first,
    input  logic                  fetch_last,
    input  logic [DATA_WIDTH-1:0] filter_weight,
    input  logic [DATA_WIDTH-1:0] ifmap_pixel,
    // Finished sum
    input  logic                  result_taken,
    output logic                  result_valid,
    output logic [PSUM_WIDTH-1:0] result_value
);

  localparam int unsigned Links = 3;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } control_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] weight;
    logic [DATA_WIDTH-1:0] pixel;
  } operands_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic skip;
  } mac_control_t;

  typedef struct packed {
    logic product;
    logic accumulate;
  } gate_enables_t;

  control_t operand_control_q;
  operands_t operands;
  operands_t operands_q;
  logic weight_zero;
  logic pixel_zero;
  logic skip;
  logic [PRODUCT_WIDTH-1:0] product;
  logic [PRODUCT_WIDTH-1:0] product_q;
  mac_control_t mac_control;
  mac_control_t mac_control_q;
  logic [PSUM_WIDTH-1:0] addend;
  logic [PSUM_WIDTH-1:0] accumulator;
  logic [PSUM_WIDTH-1:0] accumulator_q;
  logic result_valid_q;
  gate_enables_t gate_enables;
  // Observe cells only, read through the chain
  /* verilator lint_off UNUSEDSIGNAL */
  gate_enables_t gate_enables_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic product_clk;
  logic accumulate_clk;
  logic [Links-1:0] link;

  // Operand stage
  wkl_ref_scan_reg #(
      .WIDTH($bits(control_t))
  ) operand_control_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[0]),
      .enable  (1'b1),
      .d       ({fetch_valid, fetch_first, fetch_last}),
      .q       (operand_control_q),
      .scan_out(link[0])
  );

  assign operands = '{weight: filter_weight, pixel: ifmap_pixel};

  wkl_ref_scan_reg #(
      .WIDTH($bits(operands_t))
  ) operands_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[1]),
      .enable  (fetch_valid),
      .d       (operands),
      .q       (operands_q),
      .scan_out(scan_out[1])
  );

  // Multiply stage with zero skip
  assign weight_zero = operands_q.weight == '0;
  assign pixel_zero = operands_q.pixel == '0;
  assign skip = weight_zero || pixel_zero;
  assign product = PRODUCT_WIDTH'($signed(operands_q.weight) * $signed(operands_q.pixel));

  assign gate_enables.product = operand_control_q.valid && !skip;
  assign gate_enables.accumulate = mac_control_q.valid;

  wkl_clock_gate product_gate (
      .clk      (clk),
      .enable   (gate_enables.product || pe_clk_force),
      .gated_clk(product_clk)
  );

  wkl_ref_scan_reg #(
      .WIDTH(PRODUCT_WIDTH)
  ) product_reg (
      .clk     (product_clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[2]),
      .enable  (1'b1),
      .d       (product),
      .q       (product_q),
      .scan_out(scan_out[2])
  );

  assign mac_control = '{
          valid: operand_control_q.valid,
          first: operand_control_q.first,
          last: operand_control_q.last,
          skip: skip
      };

  wkl_ref_scan_reg #(
      .WIDTH($bits(mac_control_t))
  ) mac_control_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (link[0]),
      .enable  (1'b1),
      .d       (mac_control),
      .q       (mac_control_q),
      .scan_out(link[1])
  );

  // Clock-gate enables are observed in scan cells, because with the PE clock
  // forced on during capture nothing else would see them.
  wkl_ref_scan_reg #(
      .WIDTH($bits(gate_enables_t))
  ) gate_enables_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (link[1]),
      .enable  (1'b1),
      .d       (gate_enables),
      .q       (gate_enables_q),
      .scan_out(scan_out[0])
  );

  // Accumulate stage
  assign addend = mac_control_q.skip ? '0 : PSUM_WIDTH'(product_q);
  assign accumulator = (mac_control_q.first ? '0 : accumulator_q) + addend;

  wkl_clock_gate accumulate_gate (
      .clk      (clk),
      .enable   (gate_enables.accumulate || pe_clk_force),
      .gated_clk(accumulate_clk)
  );

  wkl_ref_scan_reg #(
      .WIDTH(PSUM_WIDTH)
  ) accumulator_reg (
      .clk     (accumulate_clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[3]),
      .enable  (1'b1),
      .d       (accumulator),
      .q       (accumulator_q),
      .scan_out(link[2])
  );

  wkl_ref_scan_reg #(
      .WIDTH(1)
  ) result_valid_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (link[2]),
      .enable  ((mac_control_q.valid && mac_control_q.last) || result_taken),
      .d       (!result_taken),
      .q       (result_valid_q),
      .scan_out(scan_out[3])
  );

  assign result_valid = result_valid_q;
  assign result_value = accumulator_q;

endmodule
