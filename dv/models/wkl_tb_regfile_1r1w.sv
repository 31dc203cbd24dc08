// Behavioural 1R1W register-file macro with fault hooks
//
// The words live in the testbench's C++ macro store, reached through DPI, so that a
// test can inject faults and read or write words directly. The store is never reset.
// A read and a write of one address on the same edge return the old word.
module wkl_tb_regfile_1r1w
  import wkl_tb_macro_pkg::*;
#(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned WIDTH     = 16,
    parameter  int          MACRO_ID  = 0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 read_enable,
    input  logic [AddrWidth-1:0] read_address,
    output logic [    WIDTH-1:0] read_data,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] write_address,
    input  logic [    WIDTH-1:0] write_data
);

  initial wkl_macro_register(MACRO_ID, DEPTH, WIDTH, 0);

  // Read before write on the same edge
  always_ff @(posedge clk) begin
    if (read_enable) read_data <= WIDTH'(wkl_macro_read(MACRO_ID, int'(read_address)));
    if (write_enable) wkl_macro_write(MACRO_ID, int'(write_address), 64'(write_data));
  end

endmodule
