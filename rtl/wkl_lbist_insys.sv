// Wakatipu-LBIST in-system build: APB access, scheduler and reporting, no tester pins

module wkl_lbist_insys
  import wkl_pkg::*;
#(
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH = 32,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_CONTROL_MASK = '0,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_SAFE_VALUE = '0,
    parameter logic [ACC_IN_WIDTH-1:0] ACC_IN_IDLE_VALUE = '0,
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                                     clk_core,
    input  logic                                     rst_core_n,
    input  logic                                     pll_lock,
    input  logic                                     soc_lbist_abort,
    // APB4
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
    // Scan chains
    output logic           [         NUM_CHAINS-1:0] lbist_chain_scan_in,
    input  logic           [         NUM_CHAINS-1:0] chain_lbist_scan_out,
    // Partition controls
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_clk,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_se,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_rst_n,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_iso,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    output logic           [     NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    output logic           [       NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    // Accelerator handshake and wrapper cells
    output logic                                     lbist_acc_quiesce_req,
    input  logic                                     acc_lbist_quiesce_ack,
    input  logic           [      ACC_OUT_WIDTH-1:0] acc_wrap_out,
    output logic           [      ACC_OUT_WIDTH-1:0] wrap_soc_out,
    input  logic           [       ACC_IN_WIDTH-1:0] soc_wrap_in,
    output logic           [       ACC_IN_WIDTH-1:0] wrap_acc_in,
    // Reporting
    output logic                                     lbist_soc_busy,
    output logic           [       NUM_CLUSTERS-1:0] lbist_soc_fence,
    output logic                                     lbist_soc_irq,
    output logic           [MBIST_ERROR_CLASSES-1:0] lbist_soc_alarm,
    // Memory collars
    output position_mask_t [     NUM_PARTITIONS-1:0] lbist_mem_active,
    output mem_cmd_t       [     NUM_PARTITIONS-1:0] lbist_mem_cmd,
    input  position_mask_t [     NUM_PARTITIONS-1:0] mem_lbist_fail,
    output mem_chain_t     [     NUM_PARTITIONS-1:0] lbist_mem_chain,
    input  logic           [     NUM_PARTITIONS-1:0] mem_lbist_chain
);

  wkl_lbist #(
      .HYBRID              (1'b0),
      .ACC_OUT_WIDTH       (ACC_OUT_WIDTH),
      .ACC_IN_WIDTH        (ACC_IN_WIDTH),
      .ACC_OUT_CONTROL_MASK(ACC_OUT_CONTROL_MASK),
      .ACC_OUT_SAFE_VALUE  (ACC_OUT_SAFE_VALUE),
      .ACC_IN_IDLE_VALUE   (ACC_IN_IDLE_VALUE),
      .MBIST_STAGES        (MBIST_STAGES)
  ) u_core (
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
      .chain_lbist_scan_out   (chain_lbist_scan_out),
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
      .tck                    (1'b0),
      .trst_n                 (1'b0),
      .tms                    (1'b0),
      .tdi                    (1'b0),
      .tdo                    (),
      .tdo_en                 (),
      .tester_lbist_chan      ('0),
      .lbist_tester_chan      (),
      .lbist_tester_strobe    ()
  );

endmodule
