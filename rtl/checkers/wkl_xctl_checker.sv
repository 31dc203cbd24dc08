// Bound checker for wkl_xctl
module wkl_xctl_checker
  import wkl_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input cluster_chains_t                          static_mask_cluster,
    input shared_chains_t                           static_mask_shared,
    input logic                                     tag_valid,
    input logic                                     compressed,
    input logic                                     stored,
    input logic            [MASK_ENTRIES_WIDTH-1:0] mask_entries,
    input stream_masks_t                            decomp_xctl_stream,
    input cluster_chains_t                          xctl_cluster_mask,
    input shared_chains_t                           xctl_shared_mask
);

  logic tag_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= tag_valid;
    end
  end

  // Tags are at least one shift period apart
  tag_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_valid |=> !tag_valid [* SHIFT_PERIOD - 1]);

  // Masks change only two cycles after a tag
  masks_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) !tag_valid_q |=> $stable(
      {xctl_cluster_mask, xctl_shared_mask}
  ));

  // A statically masked chain is masked in every shift cycle
  static_cluster_masked_a :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid_q |=> (xctl_cluster_mask & $past(
      static_mask_cluster
  )) == $past(
      static_mask_cluster
  ));

  static_shared_masked_a :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid_q |=> (xctl_shared_mask & $past(
      static_mask_shared
  )) == $past(
      static_mask_shared
  ));

  // Stream entries only in compressed and stored-pattern sessions, and only the first
  // MASK_ENTRIES
  logic [MASK_ENTRIES_MAX-1:0] stream_valid;
  logic [MASK_ENTRIES_MAX-1:0] stream_counted;

  always_comb begin
    for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
      stream_valid[entry]   = decomp_xctl_stream[entry].valid;
      stream_counted[entry] = MASK_ENTRIES_WIDTH'(entry) < mask_entries;
    end
  end

  stream_compressed_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid != '0 |-> compressed || stored);

  stream_entries_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) (stream_valid & ~stream_counted) == '0);

  tag_valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tag_valid));

endmodule

bind wkl_xctl wkl_xctl_checker xctl_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .static_mask_cluster(regs_cfg.static_mask_cluster),
    .static_mask_shared (regs_cfg.static_mask_shared),
    .tag_valid          (seq_resp_tag.valid),
    .compressed         (regs_cfg.compressed),
    .stored             (seq_xctl_stored),
    .mask_entries       (regs_cfg.mask_entries),
    .decomp_xctl_stream (decomp_xctl_stream),
    .xctl_cluster_mask  (xctl_cluster_mask),
    .xctl_shared_mask   (xctl_shared_mask)
);
