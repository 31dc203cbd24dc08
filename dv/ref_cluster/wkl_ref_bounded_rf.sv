// Register-file macro behind the macro-bound controls
//
// macro_wblock drops every write and macro_hold replaces the read data with a
// bypass register. While writes are blocked, the bypass register takes the
// data of every write the logic attempts, so the write side is observed and
// the read side gets known values that are the same in every cluster.

module wkl_ref_bounded_rf
  import wkl_ref_pkg::*;
#(
    parameter int unsigned WIDTH = DATA_WIDTH
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        scan_en,
    input  logic                        scan_in,
    output logic                        scan_out,
    input  logic                        macro_hold,
    input  logic                        macro_wblock,
    input  logic                        write_enable,
    input  logic [MACRO_ADDR_WIDTH-1:0] write_addr,
    input  logic [           WIDTH-1:0] write_data,
    input  logic                        read_enable,
    input  logic [MACRO_ADDR_WIDTH-1:0] read_addr,
    output logic [           WIDTH-1:0] read_data
);

  logic macro_write_enable;
  logic [WIDTH-1:0] macro_read_data;
  logic [WIDTH-1:0] bypass_q;

  assign macro_write_enable = write_enable && !macro_wblock;

  // Macro
  wkl_ref_rf_macro #(
      .WIDTH(WIDTH)
  ) macro (
      .clk         (clk),
      .write_enable(macro_write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (macro_read_data)
  );

  // Bypass register
  wkl_ref_scan_reg #(
      .WIDTH(WIDTH)
  ) bypass_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in),
      .enable  (write_enable && macro_wblock),
      .d       (write_data),
      .q       (bypass_q),
      .scan_out(scan_out)
  );

  assign read_data = macro_hold ? bypass_q : macro_read_data;

endmodule
