// Layout unit: X-control with the compactor and MISR of one partition, cluster 0 or shared

module wkl_pnr_slice
  import wkl_pkg::*;
#(
    parameter bit SHARED = 1'b0,
    localparam int unsigned Chains = SHARED ? SHARED_CHAINS : CLUSTER_CHAINS,
    localparam int unsigned OtherChains = SHARED ? CLUSTER_CHAINS : SHARED_CHAINS
) (
    input  logic                              clk_core,
    input  logic                              rst_n,
    input  window_t         [NUM_WINDOWS-1:0] regs_cfg_windows,
    input  logic                              regs_cfg_compressed,
    input  logic                              seq_xctl_stored,
    input  cluster_chains_t                   regs_cfg_static_mask_cluster,
    input  shared_chains_t                    regs_cfg_static_mask_shared,
    input  tag_t                              seq_resp_tag,
    input  stream_masks_t                     decomp_xctl_stream,
    input  logic                              seq_session_clear,
    input  logic            [     Chains-1:0] chain_lbist_scan_out,
    output logic            [OtherChains-1:0] xctl_other_mask,
    output compact_t                          compactor_word,
    output tag_t                              compactor_tag,
    output signature_t                        misr_signature,
    output tag_t                              misr_tag
);

  cfg_t regs_cfg;
  cluster_chains_t xctl_cluster_mask;
  shared_chains_t xctl_shared_mask;
  logic [Chains-1:0] part_mask;

  // X-control fields only
  // The other configuration fields are tied off, because as ports they would
  // crowd the die edges with pins that nothing reads.
  always_comb begin
    regs_cfg                     = '0;
    regs_cfg.windows             = regs_cfg_windows;
    regs_cfg.compressed          = regs_cfg_compressed;
    regs_cfg.static_mask_cluster = regs_cfg_static_mask_cluster;
    regs_cfg.static_mask_shared  = regs_cfg_static_mask_shared;
  end

  wkl_xctl u_xctl (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .regs_cfg          (regs_cfg),
      .seq_resp_tag      (seq_resp_tag),
      .decomp_xctl_stream(decomp_xctl_stream),
      .seq_xctl_stored   (seq_xctl_stored),
      .xctl_cluster_mask (xctl_cluster_mask),
      .xctl_shared_mask  (xctl_shared_mask)
  );

  // The mask of the other class leaves the unit
  if (SHARED) begin : g_shared
    assign part_mask = xctl_shared_mask;
    assign xctl_other_mask = xctl_cluster_mask;
  end else begin : g_cluster
    assign part_mask = xctl_cluster_mask;
    assign xctl_other_mask = xctl_shared_mask;
  end

  wkl_compactor #(
      .SHARED(SHARED),
      .CHAINS(Chains)
  ) u_compactor (
      .clk           (clk_core),
      .rst_n         (rst_n),
      .seq_resp_tag  (seq_resp_tag),
      .part_scan_out (chain_lbist_scan_out),
      .xctl_mask     (part_mask),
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
