// Functional simulation models of the ASAP7 sequential cells in our netlists, written for this project
`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module DFFASRHQNx1_ASAP7_75t_R (
    output QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);

  reg state;

  // SETN wins when both are low, as in the library model. Releasing SETN while RESETN
  // is still low leaves the cell set until the next clock edge, where the library model
  // clears it at once. Our netlists tie one of the two pins high on every instance.
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) state <= 1'b1;
    else if (!RESETN) state <= 1'b0;
    else state <= D;

  assign QN = ~state;

endmodule

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input ENA,
    input SE,
    input CLK
);

  reg enable_latched;

  // Latch open while CLK is low
  always @(CLK or ENA or SE) if (!CLK) enable_latched <= ENA | SE;

  assign GCLK = CLK & enable_latched;

endmodule
