// Reference PE cluster under test
//
// A column of row-stationary PEs fed by the cluster's input network. Every
// input bit passes an isolation cell that holds its scan value while iso is
// high, and the packet is registered once more before the PEs decode it.
// Partial sums climb the column and leave from the PE that the cluster
// configuration names as the top. Every flop is a scan flop stitched into one
// of the 60 chains here.

module wkl_ref_cluster
  import wkl_ref_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      scan_en,
    input  logic [CLUSTER_CHAINS-1:0] scan_in,
    output logic [CLUSTER_CHAINS-1:0] scan_out,
    input  logic                      iso,
    input  logic                      pe_clk_force,
    input  logic                      macro_hold,
    input  logic                      macro_wblock,
    input  logic [  SHR_IN_WIDTH-1:0] shr_clu_in,
    output logic [ CLU_OUT_WIDTH-1:0] clu_shr_out
);

  localparam int unsigned TopChainBase = CLUSTER_CHAINS - TOP_CHAINS;
  localparam int unsigned HeaderWidth = SHR_IN_WIDTH - DATA_WIDTH;

  localparam int unsigned TopChainsStitched = 6;

  if (TOP_CHAINS != TopChainsStitched) begin : g_chain_check
    $error("wkl_ref_cluster: %0d chains are left for the cluster level", TOP_CHAINS);
  end

  typedef enum int unsigned {
    ChainIsoHeader = TopChainBase,
    ChainIsoData   = TopChainBase + 1,
    ChainPacket    = TopChainBase + 2,
    ChainConfig    = TopChainBase + 3,
    ChainOutHeader = TopChainBase + 4,
    ChainOutValue  = TopChainBase + 5
  } top_chain_e;

  typedef struct packed {
    cluster_cfg_t                  cfg;
    logic [OUTPUT_INDEX_WIDTH-1:0] index;
  } control_t;

  typedef struct packed {
    logic                          valid;
    logic                          overflow;
    logic [OUTPUT_INDEX_WIDTH-1:0] index;
  } out_header_t;

  packet_t iso_q;
  packet_t packet_q;
  logic cfg_write;
  control_t control_q;
  control_t control_next;
  psum_t pe_psum[NUM_PES];
  psum_t pe_below_psum[NUM_PES];
  // Nothing sits below the bottom PE, so its ready is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PES-1:0] pe_below_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PES-1:0] above_ready;
  logic [NUM_PES-1:0] pe_overflow;
  psum_t top_psum;
  cluster_out_t out;
  out_header_t out_header_q;
  logic [PSUM_WIDTH-1:0] out_value_q;

  // Isolation cells
  // With iso high the cells hold their scan values, which are the same in
  // every cluster, and the outside value is ignored.
  wkl_ref_scan_reg #(
      .WIDTH(HeaderWidth)
  ) iso_header_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainIsoHeader]),
      .enable  (!iso),
      .d       (shr_clu_in[SHR_IN_WIDTH-1:DATA_WIDTH]),
      .q       (iso_q[SHR_IN_WIDTH-1:DATA_WIDTH]),
      .scan_out(scan_out[ChainIsoHeader])
  );

  wkl_ref_scan_reg #(
      .WIDTH(DATA_WIDTH)
  ) iso_data_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainIsoData]),
      .enable  (!iso),
      .d       (shr_clu_in[DATA_WIDTH-1:0]),
      .q       (iso_q[DATA_WIDTH-1:0]),
      .scan_out(scan_out[ChainIsoData])
  );

  // Network stage into the PEs
  wkl_ref_scan_reg #(
      .WIDTH($bits(packet_t))
  ) packet_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainPacket]),
      .enable  (1'b1),
      .d       (iso_q),
      .q       (packet_q),
      .scan_out(scan_out[ChainPacket])
  );

  // Cluster configuration and output count
  assign cfg_write = packet_q.valid && (packet_q.kind == KIND_CONFIG)
      && (packet_q.tag[ID_WIDTH-1:PE_INDEX_WIDTH] == CONFIG_TARGET_CLUSTER);

  always_comb begin
    control_next = control_q;
    if (top_psum.valid) begin
      control_next.index = control_q.index + 1'b1;
    end
    if (cfg_write) begin
      control_next.cfg   = packet_q.data[$bits(cluster_cfg_t)-1:0];
      control_next.index = '0;
    end
  end

  wkl_ref_scan_reg #(
      .WIDTH($bits(control_t))
  ) control_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainConfig]),
      .enable  (1'b1),
      .d       (control_next),
      .q       (control_q),
      .scan_out(scan_out[ChainConfig])
  );

  // PE column
  // The top PE hands its sums to the cluster output, which never stalls, and
  // the PE above it sees no sums.
  for (genvar pe = 0; pe < NUM_PES; pe++) begin : g_pe
    localparam int unsigned ChainBase = pe * PE_CHAINS;

    if (pe == 0) begin : g_bottom
      assign pe_below_psum[pe] = '0;
    end else begin : g_stacked
      assign pe_below_psum[pe] = '{
              valid: pe_psum[pe-1].valid && (control_q.cfg.top_pe != PE_INDEX_WIDTH'(pe - 1)),
              value: pe_psum[pe-1].value
          };
    end

    if (pe == NUM_PES - 1) begin : g_column_end
      assign above_ready[pe] = 1'b1;
    end else begin : g_column_link
      assign above_ready[pe] = (control_q.cfg.top_pe == PE_INDEX_WIDTH'(pe))
          || pe_below_ready[pe+1];
    end

    wkl_ref_pe #(
        .PE_INDEX(pe)
    ) pe_unit (
        .clk            (clk),
        .rst_n          (rst_n),
        .scan_en        (scan_en),
        .scan_in        (scan_in[ChainBase+:PE_CHAINS]),
        .scan_out       (scan_out[ChainBase+:PE_CHAINS]),
        .pe_clk_force   (pe_clk_force),
        .macro_hold     (macro_hold),
        .macro_wblock   (macro_wblock),
        .clu_pe_packet  (packet_q),
        .below_pe_psum  (pe_below_psum[pe]),
        .pe_below_ready (pe_below_ready[pe]),
        .above_pe_ready (above_ready[pe]),
        .pe_above_psum  (pe_psum[pe]),
        .pe_clu_overflow(pe_overflow[pe])
    );
  end

  // Cluster output
  always_comb begin
    top_psum = '0;
    for (int pe = 0; pe < NUM_PES; pe++) begin
      if (control_q.cfg.top_pe == PE_INDEX_WIDTH'(pe)) begin
        top_psum = pe_psum[pe];
      end
    end
  end

  assign out = '{
          valid: top_psum.valid,
          overflow: |pe_overflow,
          index: control_q.index,
          value: (control_q.cfg.relu && top_psum.value[PSUM_WIDTH-1]) ? '0 : top_psum.value
      };

  wkl_ref_scan_reg #(
      .WIDTH($bits(out_header_t))
  ) out_header_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainOutHeader]),
      .enable  (1'b1),
      .d       ({out.valid, out.overflow, out.index}),
      .q       (out_header_q),
      .scan_out(scan_out[ChainOutHeader])
  );

  wkl_ref_scan_reg #(
      .WIDTH(PSUM_WIDTH)
  ) out_value_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainOutValue]),
      .enable  (out.valid),
      .d       (out.value),
      .q       (out_value_q),
      .scan_out(scan_out[ChainOutValue])
  );

  assign clu_shr_out = {out_header_q, out_value_q};

endmodule
