// Layout unit: X-control with the compactor and MISR of cluster partition 0

module wkl_pnr_slice
  import wkl_pkg::*;
(
    input  logic                                clk_core,
    input  logic                                rst_n,
    input  cfg_t                                regs_cfg,
    input  tag_t                                seq_resp_tag,
    input  stream_masks_t                       decomp_xctl_stream,
    input  logic                                seq_session_clear,
    input  logic           [CLUSTER_CHAINS-1:0] chain_lbist_scan_out,
    output shared_chains_t                      xctl_shared_mask,
    output compact_t                            compactor_word,
    output tag_t                                compactor_tag,
    output signature_t                          misr_signature,
    output tag_t                                misr_tag
);

  cluster_chains_t xctl_cluster_mask;

  wkl_xctl u_xctl (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .regs_cfg          (regs_cfg),
      .seq_resp_tag      (seq_resp_tag),
      .decomp_xctl_stream(decomp_xctl_stream),
      .xctl_cluster_mask (xctl_cluster_mask),
      .xctl_shared_mask  (xctl_shared_mask)
  );

  wkl_compactor #(
      .SHARED(1'b0),
      .CHAINS(CLUSTER_CHAINS)
  ) u_compactor (
      .clk           (clk_core),
      .rst_n         (rst_n),
      .seq_resp_tag  (seq_resp_tag),
      .part_scan_out (chain_lbist_scan_out),
      .xctl_mask     (xctl_cluster_mask),
      .compactor_word(compactor_word),
      .compactor_tag (compactor_tag)
  );

  wkl_misr u_misr (
      .clk              (clk_core),
      .rst_n            (rst_n),
      .seq_session_clear(seq_session_clear),
      .compactor_word   (compactor_word),
      .compactor_tag    (compactor_tag),
      .misr_signature   (misr_signature),
      .misr_tag         (misr_tag)
  );

endmodule
