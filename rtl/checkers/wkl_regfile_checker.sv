// Bound checker for wkl_regfile_1r1w
module wkl_regfile_checker #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    write_enable,
    input logic [AddressWidth-1:0] write_addr,
    input logic                    read_enable,
    input logic [AddressWidth-1:0] read_addr,
    input logic [       WIDTH-1:0] read_data
);

  // Read data holds between reads
  read_data_held_a :
  assert property (@(posedge clk) !read_enable |=> $stable(read_data));

  // Addresses inside the array
  write_addr_in_range_a :
  assert property (@(posedge clk) write_enable |-> int'(write_addr) < DEPTH);

  read_addr_in_range_a :
  assert property (@(posedge clk) read_enable |-> int'(read_addr) < DEPTH);

endmodule

bind wkl_regfile_1r1w wkl_regfile_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) regfile_checker (
    .clk         (clk),
    .write_enable(write_enable),
    .write_addr  (write_addr),
    .read_enable (read_enable),
    .read_addr   (read_addr),
    .read_data   (read_data)
);
