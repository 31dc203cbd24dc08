// Partition clock pulses seen from the core clock
//
// A toggle flop on each gated partition clock flips at every pulse, and the falling
// edge of clk_core compares it with its last value, so part_pulse is high from the
// rising edge of a pulse until the next falling edge of clk_core. The bound checkers
// sample it on that falling edge.
module wkl_part_pulse_monitor
  import wkl_pkg::*;
(
    input  logic                      clk_core,
    input  logic                      rst_core_n,
    input  logic [NUM_PARTITIONS-1:0] lbist_part_clk,
    output logic [NUM_PARTITIONS-1:0] part_pulse
);

  logic [NUM_PARTITIONS-1:0] pulse_toggle;
  logic [NUM_PARTITIONS-1:0] pulse_toggle_seen_q;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_pulse
    logic toggle_q;

    always_ff @(posedge lbist_part_clk[partition] or negedge rst_core_n) begin
      if (!rst_core_n) begin
        toggle_q <= 1'b0;
      end else begin
        toggle_q <= !toggle_q;
      end
    end

    assign pulse_toggle[partition] = toggle_q;
  end

  always_ff @(negedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      pulse_toggle_seen_q <= '0;
    end else begin
      pulse_toggle_seen_q <= pulse_toggle;
    end
  end

  assign part_pulse = pulse_toggle ^ pulse_toggle_seen_q;

endmodule
