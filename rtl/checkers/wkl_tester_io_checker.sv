// Bound checker for wkl_tester_io
module wkl_tester_io_checker
  import wkl_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               compressed,
    input cluster_mask_t                      chan_cluster_enable,
    input logic                               tag_valid,
    input logic                               tag_observe,
    input compact_t      [NUM_PARTITIONS-1:0] compactor_word,
    input logic          [  NUM_CHANNELS-1:0] lbist_tester_chan
);

  // A word taken in cycle t is on the pins from the end of t + 3 to the end of t + 7
  localparam int unsigned Latency = 4;
  localparam int unsigned Window = Latency + SHIFT_PERIOD - 1;

  logic observed;
  logic [NUM_CHANNELS-1:0] expected;
  logic [Window-1:0] observed_q;

  assign observed = tag_valid && tag_observe && compressed;

  always_comb begin
    expected = compactor_word[SHARED_PARTITION];
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (chan_cluster_enable[cluster]) begin
        expected ^= compactor_word[cluster];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      observed_q <= '0;
    end else begin
      observed_q <= {observed_q[Window-2:0], observed};
    end
  end

  // The XOR word reaches the pins after a fixed latency and holds for one shift period
  word_latency_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      observed |-> ##Latency lbist_tester_chan == $past(
      expected, Latency
  ) ##1 $stable(
      lbist_tester_chan
  ) [* SHIFT_PERIOD - 1]);

  // Nothing but an observed word of a compressed session reaches the pins
  zero_outside_words_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      observed_q[Window-1:Latency-1] == '0 |-> lbist_tester_chan == '0);

  chan_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lbist_tester_chan));

endmodule

bind wkl_tester_io wkl_tester_io_checker tester_io_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .compressed         (regs_cfg.compressed),
    .chan_cluster_enable(regs_cfg.chan_cluster_enable),
    .tag_valid          (compactor_tag.valid),
    .tag_observe        (compactor_tag.observe),
    .compactor_word     (compactor_word),
    .lbist_tester_chan  (lbist_tester_chan)
);
