// Integrated clock gate
//
// The enable is held by a latch that is transparent while clk is low, and the
// output is clk ANDed with the latched enable. An enable that changes at any
// time, including asynchronously at reset, therefore never cuts or extends a
// high phase of gated_clk.
module wkl_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef WKL_ASAP7

  ICGx1_ASAP7_75t_R icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );

`else

  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk & enable_latched;

`endif

endmodule
