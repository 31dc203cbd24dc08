// Multi-flop synchronizer for quasi-static or single-bit asynchronous inputs
module wkl_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  if (STAGES < 2) begin : g_stages_check
    $fatal(1, "wkl_sync needs at least two stages");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = stage_q[STAGES-1];

endmodule
