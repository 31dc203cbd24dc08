// wkl_lbist_insys with behavioural macros and real collars on its memory BIST ports
module wkl_tb_insys
  import wkl_pkg::*;
#(
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH = 32,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_CONTROL_MASK = '0,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_SAFE_VALUE = '0,
    parameter logic [ACC_IN_WIDTH-1:0] ACC_IN_IDLE_VALUE = '0,
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                                                      clk_core,
    input  logic                                                      rst_core_n,
    input  logic                                                      pll_lock,
    input  logic                                                      soc_lbist_abort,
    // APB4
    input  logic                                                      apb_psel,
    input  logic                                                      apb_penable,
    input  logic                                                      apb_pwrite,
    input  logic       [     REG_ADDR_WIDTH-1:0]                      apb_paddr,
    input  logic       [     REG_DATA_WIDTH-1:0]                      apb_pwdata,
    input  logic       [     REG_STRB_WIDTH-1:0]                      apb_pstrb,
    input  logic       [                    2:0]                      apb_pprot,
    output logic                                                      apb_pready,
    output logic       [     REG_DATA_WIDTH-1:0]                      apb_prdata,
    output logic                                                      apb_pslverr,
    // Scan chains
    output logic       [         NUM_CHAINS-1:0]                      lbist_chain_scan_in,
    input  logic       [         NUM_CHAINS-1:0]                      chain_lbist_scan_out,
    // Partition controls
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_clk,
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_se,
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_rst_n,
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_iso,
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_macro_hold,
    output logic       [     NUM_PARTITIONS-1:0]                      lbist_part_macro_wblock,
    output logic       [       NUM_CLUSTERS-1:0]                      lbist_clu_pe_clk_force,
    // Accelerator handshake and wrapper cells
    output logic                                                      lbist_acc_quiesce_req,
    input  logic                                                      acc_lbist_quiesce_ack,
    input  logic       [      ACC_OUT_WIDTH-1:0]                      acc_wrap_out,
    output logic       [      ACC_OUT_WIDTH-1:0]                      wrap_soc_out,
    input  logic       [       ACC_IN_WIDTH-1:0]                      soc_wrap_in,
    output logic       [       ACC_IN_WIDTH-1:0]                      wrap_acc_in,
    // Reporting
    output logic                                                      lbist_soc_busy,
    output logic       [       NUM_CLUSTERS-1:0]                      lbist_soc_fence,
    output logic                                                      lbist_soc_irq,
    output logic       [MBIST_ERROR_CLASSES-1:0]                      lbist_soc_alarm,
    // Testbench controls: collar power-on reset, PE gates and functional access
    input  logic       [     NUM_PARTITIONS-1:0]                      tb_collar_por_n,
    input  logic       [       NUM_CLUSTERS-1:0]                      tb_pe_gate_closed,
    input  logic                                                      tb_func_valid,
    input  logic                                                      tb_func_write,
    input  partition_t                                                tb_func_partition,
    input  position_t                                                 tb_func_position,
    input  mem_addr_t                                                 tb_func_addr,
    input  logic       [    MBIST_MAX_WIDTH-1:0]                      tb_func_write_data,
    output logic       [    MBIST_MAX_WIDTH-1:0]                      tb_func_read_data,
    // Collar paths at the block, observed
    output logic       [                    3:0]                      tb_mbist_stages,
    output logic       [     NUM_PARTITIONS-1:0][MBIST_POSITIONS-1:0] tb_mem_active,
    output mem_cmd_t   [     NUM_PARTITIONS-1:0]                      tb_mem_cmd,
    output logic       [     NUM_PARTITIONS-1:0][MBIST_POSITIONS-1:0] tb_mem_fail,
    output mem_chain_t [     NUM_PARTITIONS-1:0]                      tb_mem_chain,
    output logic       [     NUM_PARTITIONS-1:0]                      tb_mem_chain_out
);

  assign tb_mbist_stages = 4'(MBIST_STAGES);

  wkl_lbist_insys #(
      .ACC_OUT_WIDTH(ACC_OUT_WIDTH),
      .ACC_IN_WIDTH(ACC_IN_WIDTH),
      .ACC_OUT_CONTROL_MASK(ACC_OUT_CONTROL_MASK),
      .ACC_OUT_SAFE_VALUE(ACC_OUT_SAFE_VALUE),
      .ACC_IN_IDLE_VALUE(ACC_IN_IDLE_VALUE),
      .MBIST_STAGES(MBIST_STAGES)
  ) u_block (
      .clk_core(clk_core),
      .rst_core_n(rst_core_n),
      .pll_lock(pll_lock),
      .soc_lbist_abort(soc_lbist_abort),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .lbist_chain_scan_in(lbist_chain_scan_in),
      .chain_lbist_scan_out(chain_lbist_scan_out),
      .lbist_part_clk(lbist_part_clk),
      .lbist_part_se(lbist_part_se),
      .lbist_part_rst_n(lbist_part_rst_n),
      .lbist_part_iso(lbist_part_iso),
      .lbist_part_macro_hold(lbist_part_macro_hold),
      .lbist_part_macro_wblock(lbist_part_macro_wblock),
      .lbist_clu_pe_clk_force(lbist_clu_pe_clk_force),
      .lbist_acc_quiesce_req(lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack(acc_lbist_quiesce_ack),
      .acc_wrap_out(acc_wrap_out),
      .wrap_soc_out(wrap_soc_out),
      .soc_wrap_in(soc_wrap_in),
      .wrap_acc_in(wrap_acc_in),
      .lbist_soc_busy(lbist_soc_busy),
      .lbist_soc_fence(lbist_soc_fence),
      .lbist_soc_irq(lbist_soc_irq),
      .lbist_soc_alarm(lbist_soc_alarm),
      .lbist_mem_active(tb_mem_active),
      .lbist_mem_cmd(tb_mem_cmd),
      .mem_lbist_fail(tb_mem_fail),
      .lbist_mem_chain(tb_mem_chain),
      .mem_lbist_chain(tb_mem_chain_out)
  );

  wkl_tb_memories #(
      .MBIST_STAGES(MBIST_STAGES)
  ) u_memories (
      .clk_core         (clk_core),
      .rst_core_n       (rst_core_n),
      .part_clk         (lbist_part_clk),
      .part_macro_wblock(lbist_part_macro_wblock),
      .pe_clk_force     (lbist_clu_pe_clk_force),
      .collar_por_n     (tb_collar_por_n),
      .pe_gate_closed   (tb_pe_gate_closed),
      .lbist_mem_active (tb_mem_active),
      .lbist_mem_cmd    (tb_mem_cmd),
      .mem_lbist_fail   (tb_mem_fail),
      .lbist_mem_chain  (tb_mem_chain),
      .mem_lbist_chain  (tb_mem_chain_out),
      .func_valid       (tb_func_valid),
      .func_write       (tb_func_write),
      .func_partition   (tb_func_partition),
      .func_position    (tb_func_position),
      .func_addr        (tb_func_addr),
      .func_write_data  (tb_func_write_data),
      .func_read_data   (tb_func_read_data)
  );

endmodule
