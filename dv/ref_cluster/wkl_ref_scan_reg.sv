// Register of scan flops with an enable, stitched as one chain segment
//
// Bit 0 is nearest the segment's scan-out, and bit WIDTH-1 takes scan_in, so a
// register shifts towards its low bit.

module wkl_ref_scan_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             scan_en,
    input  logic             scan_in,
    input  logic             enable,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             scan_out
);

  logic [WIDTH-1:0] next;
  logic [WIDTH-1:0] serial;

  assign next = enable ? d : q;

  if (WIDTH > 1) begin : g_serial
    assign serial = {scan_in, q[WIDTH-1:1]};
  end else begin : g_single
    assign serial = scan_in;
  end

  for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
    wkl_ref_scan_flop flop (
        .clk    (clk),
        .rst_n  (rst_n),
        .scan_en(scan_en),
        .scan_in(serial[bit_index]),
        .d      (next[bit_index]),
        .q      (q[bit_index])
    );
  end

  assign scan_out = q[0];

endmodule
