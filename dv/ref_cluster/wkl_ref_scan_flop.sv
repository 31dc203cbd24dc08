// Mux-D scan flop, the one flop of the reference cluster

module wkl_ref_scan_flop (
    input  logic clk,
    input  logic rst_n,
    input  logic scan_en,
    input  logic scan_in,
    input  logic d,
    output logic q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q <= 1'b0;
    end else begin
      q <= scan_en ? scan_in : d;
    end
  end

endmodule
