// Per-shift-cycle mask vectors for the cluster class and the shared partition
//
// The tag's shift cycle is compared with every window entry and, in a compressed or
// stored-pattern session, with every mask-stream entry of the current frame in the tag
// cycle. In the next cycle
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
    input  logic            seq_xctl_stored,
    output cluster_chains_t xctl_cluster_mask,
    output shared_chains_t  xctl_shared_mask
);

  localparam int unsigned ChainWidth = $bits(decomp_xctl_stream[0].chain);
  localparam int unsigned NumEntries = NUM_WINDOWS + MASK_ENTRIES_MAX;

  // Window entries first, then the mask-stream entries
  window_t [NumEntries-1:0] entries;
  logic tag_valid_q;
  logic [NumEntries-1:0] entry_hit;
  logic [NumEntries-1:0] entry_hit_q;
  logic [MASK_ENTRIES_MAX-1:0] stream_shared_q;
  logic [MASK_ENTRIES_MAX-1:0][ChainWidth-1:0] stream_chain_q;
  logic [NumEntries-1:0] entry_shared;
  logic [NumEntries-1:0][ChainWidth-1:0] entry_chain;
  cluster_chains_t cluster_mask;
  shared_chains_t shared_mask;
  cluster_chains_t cluster_mask_q;
  shared_chains_t shared_mask_q;

  // The stream takes part in compressed and stored-pattern sessions only, on top of the
  // static masks and the windows
  always_comb begin
    entries = {decomp_xctl_stream, regs_cfg.windows};
    for (int entry = NUM_WINDOWS; entry < NumEntries; entry++) begin
      entries[entry].valid = entries[entry].valid && (regs_cfg.compressed || seq_xctl_stored);
    end
  end

  // Entry compares in the tag cycle
  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      entry_hit[entry] = entries[entry].valid && (entries[entry].first <= seq_resp_tag.shift) &&
          (seq_resp_tag.shift <= entries[entry].last);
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
  // the entries between passes and the decode runs a cycle after the tag. The windows
  // are locked for the session and are read directly.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_hit_q     <= '0;
      stream_shared_q <= '0;
      stream_chain_q  <= '0;
    end else if (seq_resp_tag.valid) begin
      entry_hit_q <= entry_hit;
      for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
        stream_shared_q[entry] <= entries[NUM_WINDOWS+entry].shared_class;
        stream_chain_q[entry]  <= entries[NUM_WINDOWS+entry].chain;
      end
    end
  end

  always_comb begin
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      entry_shared[window] = entries[window].shared_class;
      entry_chain[window]  = entries[window].chain;
    end
    for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
      entry_shared[NUM_WINDOWS+entry] = stream_shared_q[entry];
      entry_chain[NUM_WINDOWS+entry]  = stream_chain_q[entry];
    end
  end

  // Mask vectors
  // A cluster-class entry naming chain 60 to 63 matches no bit of the 60-bit vector.
  always_comb begin
    cluster_mask = regs_cfg.static_mask_cluster;
    shared_mask  = regs_cfg.static_mask_shared;
    for (int entry = 0; entry < NumEntries; entry++) begin
      for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
        if (entry_hit_q[entry] && !entry_shared[entry] &&
            (entry_chain[entry] == ChainWidth'(chain))) begin
          cluster_mask[chain] = 1'b1;
        end
      end
      for (int chain = 0; chain < SHARED_CHAINS; chain++) begin
        if (entry_hit_q[entry] && entry_shared[entry] &&
            (entry_chain[entry] == ChainWidth'(chain))) begin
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
