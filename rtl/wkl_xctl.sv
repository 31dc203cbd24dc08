// Per-shift-cycle mask vectors for the cluster class and the shared partition
//
// The tag's shift cycle is compared with every window entry and, in a compressed session,
// with every mask-stream entry of the current frame in the tag cycle. In the next cycle
// the registered hits are decoded onto the chains. A chain is masked when its static mask
// bit is set or a hit entry of its class names it. The masks are ready two cycles after
// the tag and hold until the next tag.

module wkl_xctl
  import wkl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // Every unit gets the whole configuration and the whole tag, and reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t            regs_cfg,
    input  tag_t            seq_resp_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stream_masks_t   decomp_xctl_stream,
    output cluster_chains_t xctl_cluster_mask,
    output shared_chains_t  xctl_shared_mask
);

  localparam int unsigned ChainWidth = $bits(decomp_xctl_stream[0].chain);

  logic tag_valid_q;
  logic [NUM_WINDOWS-1:0] window_hit;
  logic [NUM_WINDOWS-1:0] window_hit_q;
  logic [MASK_ENTRIES_MAX-1:0] stream_hit;
  logic [MASK_ENTRIES_MAX-1:0] stream_hit_q;
  logic [MASK_ENTRIES_MAX-1:0] stream_shared_q;
  logic [MASK_ENTRIES_MAX-1:0][ChainWidth-1:0] stream_chain_q;
  cluster_chains_t cluster_mask;
  shared_chains_t shared_mask;
  cluster_chains_t cluster_mask_q;
  shared_chains_t shared_mask_q;

  // Entry compares in the tag cycle
  always_comb begin
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      window_hit[window] = regs_cfg.windows[window].valid &&
          (regs_cfg.windows[window].first <= seq_resp_tag.shift) &&
          (seq_resp_tag.shift <= regs_cfg.windows[window].last);
    end
    for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
      stream_hit[entry] = regs_cfg.compressed && decomp_xctl_stream[entry].valid &&
          (decomp_xctl_stream[entry].first <= seq_resp_tag.shift) &&
          (seq_resp_tag.shift <= decomp_xctl_stream[entry].last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= seq_resp_tag.valid;
    end
  end

  // The stream entry's chain is taken with its hit, because the decompressor replaces
  // the entries between passes and the decode runs a cycle after the tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_hit_q    <= '0;
      stream_hit_q    <= '0;
      stream_shared_q <= '0;
      stream_chain_q  <= '0;
    end else if (seq_resp_tag.valid) begin
      window_hit_q <= window_hit;
      stream_hit_q <= stream_hit;
      for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
        stream_shared_q[entry] <= decomp_xctl_stream[entry].shared_class;
        stream_chain_q[entry]  <= decomp_xctl_stream[entry].chain;
      end
    end
  end

  // Mask vectors
  // A cluster-class entry naming chain 60 to 63 matches no bit of the 60-bit vector.
  always_comb begin
    cluster_mask = regs_cfg.static_mask_cluster;
    shared_mask  = regs_cfg.static_mask_shared;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
        if (window_hit_q[window] && !regs_cfg.windows[window].shared_class &&
            (regs_cfg.windows[window].chain == ChainWidth'(chain))) begin
          cluster_mask[chain] = 1'b1;
        end
      end
      for (int chain = 0; chain < SHARED_CHAINS; chain++) begin
        if (window_hit_q[window] && regs_cfg.windows[window].shared_class &&
            (regs_cfg.windows[window].chain == ChainWidth'(chain))) begin
          shared_mask[chain] = 1'b1;
        end
      end
    end
    for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
      for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
        if (stream_hit_q[entry] && !stream_shared_q[entry] &&
            (stream_chain_q[entry] == ChainWidth'(chain))) begin
          cluster_mask[chain] = 1'b1;
        end
      end
      for (int chain = 0; chain < SHARED_CHAINS; chain++) begin
        if (stream_hit_q[entry] && stream_shared_q[entry] &&
            (stream_chain_q[entry] == ChainWidth'(chain))) begin
          shared_mask[chain] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_mask_q <= '0;
      shared_mask_q  <= '0;
    end else if (tag_valid_q) begin
      cluster_mask_q <= cluster_mask;
      shared_mask_q  <= shared_mask;
    end
  end

  assign xctl_cluster_mask = cluster_mask_q;
  assign xctl_shared_mask  = shared_mask_q;

endmodule
