// Behavioural single-port SRAM bank with fault hooks
//
// One access per cycle, a read when write_enable is low. Read data appear after the
// edge and hold until the next read, a write leaves them alone. The words live in the
// testbench's C++ macro store, as for the register file.
module wkl_tb_sram_1p
  import wkl_tb_macro_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned WIDTH     = 64,
    parameter  int          MACRO_ID  = 0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic                 write_enable,
    input  logic [AddrWidth-1:0] address,
    input  logic [    WIDTH-1:0] write_data,
    output logic [    WIDTH-1:0] read_data
);

  initial wkl_macro_register(MACRO_ID, DEPTH, WIDTH, 1);

  always_ff @(posedge clk) begin
    if (enable && write_enable) wkl_macro_write(MACRO_ID, int'(address), 64'(write_data));
    else if (enable) read_data <= WIDTH'(wkl_macro_read(MACRO_ID, int'(address)));
  end

endmodule
