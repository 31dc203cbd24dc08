// Behavioural register file or single-port bank for the collar testbench
//
// Read latency one, old data on a read and write of one word in the same cycle. A
// stuck-at fault forces bits of one word on every read, and corrupt_mask flips the
// read data of the cycle it is set in.
module wkl_mbist_macro_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data,
    input  logic [    WIDTH-1:0] corrupt_mask
);

  logic [WIDTH-1:0] words[1 << AddrWidth];
  logic [WIDTH-1:0] stuck_mask[1 << AddrWidth];
  logic [WIDTH-1:0] stuck_value[1 << AddrWidth];
  logic [WIDTH-1:0] read_q;
  int unsigned conflicts;

  initial begin
    conflicts = 0;
    for (int a = 0; a < (1 << AddrWidth); a++) begin
      stuck_mask[a]  = '0;
      stuck_value[a] = '0;
    end
  end

  // Bank port: the address is the write address for both
  logic [AddrWidth-1:0] read_address;
  assign read_address = SINGLE_PORT ? wr_addr : rd_addr;

  always @(posedge clk) begin
    if (SINGLE_PORT && rd_en && wr_en) conflicts <= conflicts + 1;
    if (rd_en)
      read_q <= (words[read_address] & ~stuck_mask[read_address]) |
        (stuck_value[read_address] & stuck_mask[read_address]);
    if (wr_en) words[wr_addr] <= wr_data;
  end

  assign rd_data = read_q ^ corrupt_mask;

  // Fault hooks
  function automatic void set_stuck(input int address, input logic [WIDTH-1:0] mask,
                                    input logic [WIDTH-1:0] value);
    stuck_mask[address]  = mask;
    stuck_value[address] = value;
  endfunction

  function automatic void clear_faults();
    for (int a = 0; a < (1 << AddrWidth); a++) stuck_mask[a] = '0;
  endfunction

  function automatic void fill(input logic [WIDTH-1:0] value);
    for (int a = 0; a < (1 << AddrWidth); a++) words[a] = value ^ WIDTH'(a);
  endfunction

endmodule
