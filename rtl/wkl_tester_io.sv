// Tester output channels of the hybrid build
//
// In an observed shift cycle of a compressed session, every output channel carries the
// XOR of the shared partition's compactor bit and the same bit of each cluster enabled in
// CHAN_CLUSTER_ENABLE. The clusters are folded in groups of four next to their compactors,
// the groups and the shared word are joined in the next stage, and the word then runs to
// the pin register, which holds it for one shift period and returns to 0.

module wkl_tester_io
  import wkl_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Only the compressed flag and the channel cluster enable are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                          regs_cfg,
    input  tag_t                          compactor_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  compact_t [NUM_PARTITIONS-1:0] compactor_word,
    output logic     [  NUM_CHANNELS-1:0] lbist_tester_chan
);

  localparam int unsigned GroupClusters = 4;
  localparam int unsigned NumGroups = NUM_CLUSTERS / GroupClusters;
  localparam int unsigned HoldWidth = $clog2(SHIFT_PERIOD);
  localparam logic [HoldWidth-1:0] HoldLast = HoldWidth'(SHIFT_PERIOD - 1);

  typedef logic [NUM_CHANNELS-1:0] channel_word_t;

  if (NUM_CHANNELS != COMPACT_WIDTH) begin : g_width_check
    $error("wkl_tester_io: one channel per compactor bit");
  end

  logic word_observed;
  channel_word_t [NumGroups-1:0] group_word;
  logic group_valid_s1;
  channel_word_t [NumGroups-1:0] group_word_s1;
  channel_word_t shared_word_s1;
  channel_word_t join_word;
  logic join_valid_s2;
  channel_word_t join_word_s2;
  logic retime_valid_s3;
  channel_word_t retime_word_s3;
  channel_word_t chan_q;
  logic [HoldWidth-1:0] hold_q;

  // Stage 1: enabled clusters folded per group
  assign word_observed = compactor_tag.valid && compactor_tag.observe && regs_cfg.compressed;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_word[group] = '0;
      for (int member = 0; member < GroupClusters; member++) begin
        if (regs_cfg.chan_cluster_enable[group*GroupClusters+member]) begin
          group_word[group] ^= compactor_word[group*GroupClusters+member];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_s1 <= 1'b0;
    end else begin
      group_valid_s1 <= word_observed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_word_s1  <= '0;
      shared_word_s1 <= '0;
    end else if (word_observed) begin
      group_word_s1  <= group_word;
      shared_word_s1 <= compactor_word[SHARED_PARTITION];
    end
  end

  // Stage 2: groups and the shared partition joined
  always_comb begin
    join_word = shared_word_s1;
    for (int group = 0; group < NumGroups; group++) begin
      join_word ^= group_word_s1[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_s2 <= 1'b0;
    end else begin
      join_valid_s2 <= group_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_word_s2 <= '0;
    end else if (group_valid_s1) begin
      join_word_s2 <= join_word;
    end
  end

  // Stage 3: retiming towards the pins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_valid_s3 <= 1'b0;
    end else begin
      retime_valid_s3 <= join_valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retime_word_s3 <= '0;
    end else if (join_valid_s2) begin
      retime_word_s3 <= join_word_s2;
    end
  end

  // Pin register, one shift period per word and 0 after it
  // The word of the shift cycle whose pulse is on edge P is taken from the compactors on
  // edge P + 2, so the retiming stage is what puts it on the pins at edge P + 5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q <= '0;
      hold_q <= '0;
    end else if (retime_valid_s3) begin
      chan_q <= retime_word_s3;
      hold_q <= HoldLast;
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end else if (chan_q != '0) begin
      chan_q <= '0;
    end
  end

  assign lbist_tester_chan = chan_q;

endmodule
