// Reset synchronizer with asynchronous assert and synchronous release
module wkl_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] stage_q;

  if (STAGES < 2) begin : g_stages_check
    $fatal(1, "wkl_reset_sync needs at least two stages");
  end

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stage_q[STAGES-1];

endmodule
