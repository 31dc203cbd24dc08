// Register stages on one collar path, as the integrator places them
module wkl_tb_stages #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  if (STAGES == 0) begin : g_wire
    assign data_out = data_in;
  end else begin : g_stages
    logic [STAGES-1:0][WIDTH-1:0] stage_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else begin
        stage_q[0] <= data_in;
        for (int index = 1; index < STAGES; index++) stage_q[index] <= stage_q[index-1];
      end
    end

    assign data_out = stage_q[STAGES-1];
  end

endmodule
