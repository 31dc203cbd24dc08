// Register-file macro of 16 words, 16 bits wide for the filter rows and ifmap windows
// and 32 bits for the partial sums
//
// The netlist flow keeps this module as a black box, so the fault grader sees its read
// data as unknown values and its inputs as unobserved.

module wkl_ref_rf_macro
  import wkl_ref_pkg::*;
#(
    parameter int unsigned WIDTH = DATA_WIDTH
) (
    input  logic                        clk,
    input  logic                        write_enable,
    input  logic [MACRO_ADDR_WIDTH-1:0] write_addr,
    input  logic [           WIDTH-1:0] write_data,
    input  logic                        read_enable,
    input  logic [MACRO_ADDR_WIDTH-1:0] read_addr,
    output logic [           WIDTH-1:0] read_data
);

  wkl_ref_rf_array #(
      .DEPTH(MACRO_DEPTH),
      .WIDTH(WIDTH)
  ) array (
      .clk         (clk),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

endmodule
