// Per-shift-cycle mask vectors for the cluster class and the shared partition
//
// The tag's shift cycle is compared with every window entry in the tag cycle, and in the
// next cycle the registered hits are decoded onto the chains. A chain is masked when its
// static mask bit is set or a valid window of its class names it and covers the shift
// cycle. The masks are ready two cycles after the tag and hold until the next tag.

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
    output cluster_chains_t xctl_cluster_mask,
    output shared_chains_t  xctl_shared_mask
);

  logic tag_valid_q;
  logic [NUM_WINDOWS-1:0] window_hit;
  logic [NUM_WINDOWS-1:0] window_hit_q;
  cluster_chains_t cluster_mask;
  shared_chains_t shared_mask;
  cluster_chains_t cluster_mask_q;
  shared_chains_t shared_mask_q;

  // Window compares in the tag cycle
  always_comb begin
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      window_hit[window] = regs_cfg.windows[window].valid &&
          (regs_cfg.windows[window].first <= seq_resp_tag.shift) &&
          (seq_resp_tag.shift <= regs_cfg.windows[window].last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= seq_resp_tag.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_hit_q <= '0;
    end else if (seq_resp_tag.valid) begin
      window_hit_q <= window_hit;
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
            (regs_cfg.windows[window].chain == 6'(chain))) begin
          cluster_mask[chain] = 1'b1;
        end
      end
      for (int chain = 0; chain < SHARED_CHAINS; chain++) begin
        if (window_hit_q[window] && regs_cfg.windows[window].shared_class &&
            (regs_cfg.windows[window].chain == 6'(chain))) begin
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
