// Bound checker for wkl_ref_cluster
module wkl_ref_cluster_checker
  import wkl_ref_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             scan_en,
    input logic                             iso,
    input logic                             macro_wblock,
    input packet_t                          iso_q,
    input logic                             out_valid,
    input logic    [OUTPUT_INDEX_WIDTH-1:0] out_index,
    input logic                             cfg_write
);

  // Isolation cells change only by shifting while iso is high
  isolation_holds_a :
  assert property (@(posedge clk) disable iff (!rst_n) iso && !scan_en |=> $stable(iso_q));

  // Outputs are numbered from 0 after a configuration write, which takes two cycles
  // to reach the output index
  localparam int unsigned ConfigDelay = 2;

  logic [ConfigDelay-1:0] cfg_write_q;
  logic [OUTPUT_INDEX_WIDTH-1:0] count_q;
  logic [OUTPUT_INDEX_WIDTH-1:0] expected_index;

  assign expected_index = cfg_write_q[ConfigDelay-1] ? '0 : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_write_q <= '0;
      count_q <= '0;
    end else begin
      cfg_write_q <= {cfg_write_q[ConfigDelay-2:0], cfg_write};
      if (out_valid) begin
        count_q <= expected_index + 1'b1;
      end else if (cfg_write_q[ConfigDelay-1]) begin
        count_q <= '0;
      end
    end
  end

  output_index_steps_a :
  assert property (@(posedge clk) disable iff (!rst_n || scan_en || macro_wblock)
      out_valid |-> out_index == expected_index);

endmodule

bind wkl_ref_cluster wkl_ref_cluster_checker cluster_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .scan_en     (scan_en),
    .iso         (iso),
    .macro_wblock(macro_wblock),
    .iso_q       (iso_q),
    .out_valid   (out_header_q.valid),
    .out_index   (out_header_q.index),
    .cfg_write   (cfg_write)
);
