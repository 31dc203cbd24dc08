// In-system top with the reference cluster netlist in one cluster slot
//
// We keep every port of wkl_lbist_insys, so that the harness drives this top
// unchanged, and add the slot and the fault select. The netlist runs on the
// slot's gated clock and controls, and its scan-out replaces the behavioural
// chains' scan-out of that slot.

module wkl_attrib_top
  import wkl_pkg::*;
#(
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH = 32,
    parameter int unsigned FAULT_SELECT_WIDTH = 16,
    parameter int unsigned AXI_ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT
) (
    input  logic                                     clk_core,
    input  logic                                     rst_core_n,
    input  logic                                     pll_lock,
    input  logic                                     soc_lbist_abort,
    input  logic                                     apb_psel,
    input  logic                                     apb_penable,
    input  logic                                     apb_pwrite,
    input  logic           [     REG_ADDR_WIDTH-1:0] apb_paddr,
    input  logic           [     REG_DATA_WIDTH-1:0] apb_pwdata,
    input  logic           [     REG_STRB_WIDTH-1:0] apb_pstrb,
    input  logic           [                    2:0] apb_pprot,
    output logic                                     apb_pready,
    output logic           [     REG_DATA_WIDTH-1:0] apb_prdata,
    output logic                                     apb_pslverr,
    output logic           [         NUM_CHAINS-1:0] lbist_chain_scan_in,
    input  logic           [         NUM_CHAINS-1:0] chain_lbist_scan_out,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_clk,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_se,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_rst_n,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_iso,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    output logic           [       NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    output logic                                     lbist_acc_quiesce_req,
    input  logic                                     acc_lbist_quiesce_ack,
    input  logic           [      ACC_OUT_WIDTH-1:0] acc_wrap_out,
    output logic           [      ACC_OUT_WIDTH-1:0] wrap_soc_out,
    input  logic           [       ACC_IN_WIDTH-1:0] soc_wrap_in,
    output logic           [       ACC_IN_WIDTH-1:0] wrap_acc_in,
    output logic                                     lbist_soc_busy,
    output logic           [       NUM_CLUSTERS-1:0] lbist_soc_fence,
    output logic                                     lbist_soc_irq,
    output logic           [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm,
    output position_mask_t [     NUM_PARTITIONS-1:0] lbist_mem_active,
    output mem_cmd_t       [     NUM_PARTITIONS-1:0] lbist_mem_cmd,
    input  position_mask_t [     NUM_PARTITIONS-1:0] mem_lbist_fail,
    output mem_chain_t     [     NUM_PARTITIONS-1:0] lbist_mem_chain,
    input  logic           [     NUM_PARTITIONS-1:0] mem_lbist_chain,
    input  logic                                     rst_axi_n,
    output logic                                     lbist_axi_arvalid,
    output logic           [     AXI_ADDR_WIDTH-1:0] lbist_axi_araddr,
    output logic           [      AXI_LEN_WIDTH-1:0] lbist_axi_arlen,
    output logic           [                    2:0] lbist_axi_arsize,
    output logic           [                    1:0] lbist_axi_arburst,
    output logic           [       AXI_ID_WIDTH-1:0] lbist_axi_arid,
    output logic           [    AXI_CACHE_WIDTH-1:0] lbist_axi_arcache,
    output logic           [     AXI_PROT_WIDTH-1:0] lbist_axi_arprot,
    input  logic                                     axi_lbist_arready,
    input  logic                                     axi_lbist_rvalid,
    input  logic           [     AXI_DATA_WIDTH-1:0] axi_lbist_rdata,
    input  logic           [                    1:0] axi_lbist_rresp,
    input  logic                                     axi_lbist_rlast,
    input  logic           [       AXI_ID_WIDTH-1:0] axi_lbist_rid,
    output logic                                     lbist_axi_rready,
    // Netlist slot and fault, 0 for none
    input  logic           [      CLUSTER_WIDTH-1:0] attrib_slot,
    input  logic           [ FAULT_SELECT_WIDTH-1:0] attrib_fault
);

  localparam int unsigned PartitionWidth = $clog2(NUM_PARTITIONS);

  logic [PartitionWidth-1:0] partition;
  logic [NUM_CHAINS-1:0] scan_out;
  logic [CLUSTER_CHAINS-1:0] cluster_scan_out;
  logic cluster_clk;
  logic cluster_rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [wkl_ref_pkg::CLU_OUT_WIDTH-1:0] cluster_out;
  /* verilator lint_on UNUSEDSIGNAL */

  wkl_lbist_insys #(
      .ACC_OUT_WIDTH(ACC_OUT_WIDTH),
      .ACC_IN_WIDTH  (ACC_IN_WIDTH),
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) dut (
      .clk_core               (clk_core),
      .rst_core_n             (rst_core_n),
      .pll_lock               (pll_lock),
      .soc_lbist_abort        (soc_lbist_abort),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_pready             (apb_pready),
      .apb_prdata             (apb_prdata),
      .apb_pslverr            (apb_pslverr),
      .lbist_chain_scan_in    (lbist_chain_scan_in),
      .chain_lbist_scan_out   (scan_out),
      .lbist_part_clk         (lbist_part_clk),
      .lbist_part_se          (lbist_part_se),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_hold  (lbist_part_macro_hold),
      .lbist_part_macro_wblock(lbist_part_macro_wblock),
      .lbist_clu_pe_clk_force (lbist_clu_pe_clk_force),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_soc_busy         (lbist_soc_busy),
      .lbist_soc_fence        (lbist_soc_fence),
      .lbist_soc_irq          (lbist_soc_irq),
      .lbist_soc_alarm        (lbist_soc_alarm),
      .lbist_mem_active       (lbist_mem_active),
      .lbist_mem_cmd          (lbist_mem_cmd),
      .mem_lbist_fail         (mem_lbist_fail),
      .lbist_mem_chain        (lbist_mem_chain),
      .mem_lbist_chain        (mem_lbist_chain),
      .rst_axi_n              (rst_axi_n),
      .lbist_axi_arvalid      (lbist_axi_arvalid),
      .lbist_axi_araddr       (lbist_axi_araddr),
      .lbist_axi_arlen        (lbist_axi_arlen),
      .lbist_axi_arsize       (lbist_axi_arsize),
      .lbist_axi_arburst      (lbist_axi_arburst),
      .lbist_axi_arid         (lbist_axi_arid),
      .lbist_axi_arcache      (lbist_axi_arcache),
      .lbist_axi_arprot       (lbist_axi_arprot),
      .axi_lbist_arready      (axi_lbist_arready),
      .axi_lbist_rvalid       (axi_lbist_rvalid),
      .axi_lbist_rdata        (axi_lbist_rdata),
      .axi_lbist_rresp        (axi_lbist_rresp),
      .axi_lbist_rlast        (axi_lbist_rlast),
      .axi_lbist_rid          (axi_lbist_rid),
      .lbist_axi_rready       (lbist_axi_rready)
  );

  // Netlist cluster
  // The core reset also resets the accelerator, as the integration rules ask. The
  // shared partition's scan-out drives the cluster inputs, so they keep changing while
  // isolation must hide them.
  assign partition     = PartitionWidth'(attrib_slot);
  assign cluster_clk   = lbist_part_clk[partition];
  assign cluster_rst_n = rst_core_n && lbist_part_rst_n[partition];

  wkl_attrib_cluster cluster (
      .attrib_fault(attrib_fault),
      .clk         (cluster_clk),
      .rst_n       (cluster_rst_n),
      .scan_en     (lbist_part_se[partition]),
      .scan_in     (lbist_chain_scan_in[attrib_slot*CLUSTER_CHAINS+:CLUSTER_CHAINS]),
      .scan_out    (cluster_scan_out),
      .iso         (lbist_part_iso[partition]),
      .pe_clk_force(lbist_clu_pe_clk_force[attrib_slot]),
      .macro_hold  (lbist_part_macro_hold[partition]),
      .macro_wblock(lbist_part_macro_wblock[partition]),
      .shr_clu_in  (chain_lbist_scan_out[SHARED_CHAIN_BASE+:wkl_ref_pkg::SHR_IN_WIDTH]),
      .clu_shr_out (cluster_out)
  );

  // Slot scan-out from the netlist
  always_comb begin
    scan_out = chain_lbist_scan_out;
    scan_out[attrib_slot*CLUSTER_CHAINS+:CLUSTER_CHAINS] = cluster_scan_out;
  end

endmodule
