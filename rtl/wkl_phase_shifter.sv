// Phase shifter, low-toggle hold bits and replicated stimulus registers
//
// Once per shift cycle the hold bits take the parity of the PRPG state under each tap
// mask, unless low-toggle mode holds them for this shift cycle. One cycle later the hold
// bits are copied into one output register per partition, and these drive the chains.
// The 60 cluster-class bits go identically to all 16 clusters. The strobe on
// occ_prpg_advance is the clock controller's hold strobe, which is the ring's own advance
// in BIST mode and comes a cycle after the ring took its word in compressed mode.

module wkl_phase_shifter
  import wkl_pkg::*;
  import wkl_tables_pkg::PS_CLUSTER_MASK;
  import wkl_tables_pkg::PS_SHARED_MASK;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Every unit gets the whole configuration and reads its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                   regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   seq_session_clear,
    input  logic                   occ_prpg_advance,
    input  logic                   decomp_compressed_mode,
    input  prpg_t                  prpg_state,
    output logic  [NUM_CHAINS-1:0] lbist_chain_scan_in
);

  logic toggle_enable;
  logic hold_enable;
  cluster_chains_t cluster_shift;
  shared_chains_t shared_shift;
  cluster_chains_t cluster_hold_q;
  shared_chains_t shared_hold_q;
  logic copy_enable_q;

  // Toggle enable
  always_comb begin
    unique case (regs_cfg.low_toggle)
      TOGGLE_HALF:    toggle_enable = prpg_state[63];
      TOGGLE_QUARTER: toggle_enable = &prpg_state[63:62];
      TOGGLE_EIGHTH:  toggle_enable = &prpg_state[63:61];
      default:        toggle_enable = 1'b1;
    endcase
  end

  // Low toggle would make the decompressor equations nonlinear, so it is off there
  assign hold_enable = occ_prpg_advance && (toggle_enable || decomp_compressed_mode);

  // Tap parities
  always_comb begin
    for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
      cluster_shift[chain] = ^(prpg_state & PS_CLUSTER_MASK[chain]);
    end
    for (int chain = 0; chain < SHARED_CHAINS; chain++) begin
      shared_shift[chain] = ^(prpg_state & PS_SHARED_MASK[chain]);
    end
  end

  // Hold bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_hold_q <= '0;
      shared_hold_q  <= '0;
    end else if (seq_session_clear || hold_enable) begin
      cluster_hold_q <= seq_session_clear ? '0 : cluster_shift;
      shared_hold_q  <= seq_session_clear ? '0 : shared_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_enable_q <= 1'b0;
    end else begin
      copy_enable_q <= occ_prpg_advance;
    end
  end

  // Replicated output registers
  // The copies are logically identical and synthesis would merge them, so every copy
  // carries keep. One merged register would drive all 1,024 chains across the die.
  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster_copy
    cluster_chains_t cluster_scan_in_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cluster_scan_in_q <= '0;
      end else if (copy_enable_q) begin
        cluster_scan_in_q <= cluster_hold_q;
      end
    end

    assign lbist_chain_scan_in[cluster*CLUSTER_CHAINS+:CLUSTER_CHAINS] = cluster_scan_in_q;
  end

  shared_chains_t shared_scan_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_scan_in_q <= '0;
    end else if (copy_enable_q) begin
      shared_scan_in_q <= shared_hold_q;
    end
  end

  assign lbist_chain_scan_in[SHARED_CHAIN_BASE+:SHARED_CHAINS] = shared_scan_in_q;

endmodule
