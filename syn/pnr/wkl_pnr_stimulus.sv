// Layout unit: PRPG, phase shifter and decompressor

module wkl_pnr_stimulus
  import wkl_pkg::*;
(
    input  logic                             clk_core,
    input  logic                             rst_n,
    input  cfg_t                             regs_cfg,
    input  phase_e                           seq_phase,
    input  logic                             seq_session_clear,
    input  logic                             seq_prpg_load,
    input  prpg_t                            seq_prpg_seed,
    input  logic                             occ_prpg_advance,
    input  logic                             occ_shifter_hold,
    input  occ_decomp_t                      occ_decomp,
    output decomp_occ_t                      decomp_occ,
    output logic                             decomp_synced,
    output stream_masks_t                    decomp_xctl_stream,
    input  logic          [NUM_CHANNELS-1:0] tester_lbist_chan,
    input  logic                             seq_decomp_stored,
    input  logic                             occ_decomp_request,
    output logic                             decomp_occ_available,
    output logic                             decomp_fetch_request,
    input  logic                             fetch_decomp_available,
    input  logic          [NUM_CHANNELS-1:0] fetch_decomp_word,
    output logic                             lbist_tester_strobe,
    output logic          [  NUM_CHAINS-1:0] lbist_chain_scan_in
);

  prpg_t prpg_state;
  compact_t decomp_prpg_inject;
  logic decomp_prpg_clear;

  wkl_prpg u_prpg (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .seq_prpg_load     (seq_prpg_load),
      .seq_prpg_seed     (seq_prpg_seed),
      .occ_prpg_advance  (occ_prpg_advance),
      .decomp_prpg_clear (decomp_prpg_clear),
      .decomp_prpg_inject(decomp_prpg_inject),
      .prpg_state        (prpg_state)
  );

  wkl_phase_shifter u_phase_shifter (
      .clk                   (clk_core),
      .rst_n                 (rst_n),
      .regs_cfg              (regs_cfg),
      .seq_session_clear     (seq_session_clear),
      .occ_prpg_advance      (occ_shifter_hold),
      .decomp_compressed_mode(regs_cfg.compressed || seq_decomp_stored),
      .prpg_state            (prpg_state),
      .lbist_chain_scan_in   (lbist_chain_scan_in)
  );

  wkl_decomp u_decomp (
      .clk                   (clk_core),
      .rst_n                 (rst_n),
      .regs_cfg              (regs_cfg),
      .seq_phase             (seq_phase),
      .tester_lbist_chan     (tester_lbist_chan),
      .lbist_tester_strobe   (lbist_tester_strobe),
      .decomp_synced         (decomp_synced),
      .occ_decomp            (occ_decomp),
      .decomp_occ            (decomp_occ),
      .decomp_prpg_clear     (decomp_prpg_clear),
      .decomp_prpg_inject    (decomp_prpg_inject),
      .decomp_xctl_stream    (decomp_xctl_stream),
      .seq_decomp_stored     (seq_decomp_stored),
      .occ_decomp_request    (occ_decomp_request),
      .decomp_occ_available  (decomp_occ_available),
      .decomp_fetch_request  (decomp_fetch_request),
      .fetch_decomp_available(fetch_decomp_available),
      .fetch_decomp_word     (fetch_decomp_word)
  );

endmodule
