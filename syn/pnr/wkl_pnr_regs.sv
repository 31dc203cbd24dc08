// Layout unit: APB slave, register file and the core reset and input synchronizers

module wkl_pnr_regs
  import wkl_pkg::*;
(
    input  logic                                       clk_core,
    input  logic                                       rst_core_n,
    input  logic                                       pll_lock,
    input  logic                                       soc_lbist_abort,
    output logic                                       rst_n,
    output logic                                       sync_pll_lock,
    output logic                                       sync_abort_pin,
    input  logic                                       apb_psel,
    input  logic                                       apb_penable,
    input  logic                                       apb_pwrite,
    input  logic              [    REG_ADDR_WIDTH-1:0] apb_paddr,
    input  logic              [    REG_DATA_WIDTH-1:0] apb_pwdata,
    input  logic              [    REG_STRB_WIDTH-1:0] apb_pstrb,
    input  logic              [                   2:0] apb_pprot,
    output logic                                       apb_pready,
    output logic              [    REG_DATA_WIDTH-1:0] apb_prdata,
    output logic                                       apb_pslverr,
    input  reg_req_t                                   tap_regs_req,
    output reg_rsp_t                                   regs_tap_rsp,
    input  logic                                       report_regs_sched_allowed,
    input  seq_status_t                                seq_regs_status,
    input  logic                                       seq_regs_mbist,
    input  logic                                       seq_regs_mbist_allowed,
    input  logic                                       seq_regs_stored,
    input  logic                                       seq_regs_stored_allowed,
    input  mbist_result_e                              seq_regs_mbist_result,
    input  cmp_status_t                                cmp_regs_status,
    input  report_status_t                             report_regs_status,
    input  logic                                       report_regs_memory,
    input  logic                                       report_regs_irq_memory,
    input  logic              [ MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_mbist,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_repair,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_transient,
    input  logic                                       report_regs_image,
    input  logic                                       report_regs_irq_image,
    input  logic              [STORED_SCHED_WIDTH-1:0] report_regs_stored_sched,
    input  image_cause_e                               fetch_regs_cause,
    input  axi_addr_t                                  fetch_regs_bad_addr,
    input  logic                                       fetch_regs_header_ok,
    input  logic              [  SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods,
    input  logic                                       fetch_regs_drain,
    input  logic                                       fetch_regs_bus_reset,
    input  mbist_status_t                              mbist_regs_status,
    input  signature_t        [    NUM_PARTITIONS-1:0] misr_signature,
    output cfg_t                                       regs_cfg,
    output mbist_cfg_t                                 regs_mbist_cfg,
    output image_cfg_t                                 regs_image_cfg,
    output regs_mbist_t                                regs_mbist,
    output logic                                       regs_seq_start,
    output logic                                       regs_seq_mbist,
    output logic                                       regs_seq_stored,
    output logic                                       regs_seq_abort,
    output logic                                       regs_seq_parity_error,
    output logic                                       regs_seq_config_ok,
    output logic                                       regs_seq_parity_ok,
    output logic                                       regs_seq_stored_ok,
    output logic                                       regs_seq_hist_read,
    output logic              [  HIST_INDEX_WIDTH-1:0] regs_seq_hist_index,
    output master_e                                    regs_seq_hist_master,
    output logic                                       regs_cmp_fifo_pop,
    output report_write_t                              regs_report_write,
    output logic                                       regs_report_memory_clear,
    output logic                                       regs_report_irq_memory,
    output logic              [                   2:0] regs_report_mbist_counter_clear,
    output logic                                       regs_report_mbist_sched_write,
    output logic              [ MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched,
    output logic                                       regs_report_parity_rise,
    output logic                                       regs_report_image_clear,
    output logic                                       regs_report_irq_image,
    output logic                                       regs_report_stored_sched_write,
    output logic              [STORED_SCHED_WIDTH-1:0] regs_report_stored_sched,
    output tap_core_status_t                           regs_cdc_status,
    output tap_mbist_status_t                          regs_cdc_mbist_status
);

  reg_req_t apb_regs_req;
  reg_rsp_t regs_apb_rsp;

  // Core reset and asynchronous inputs
  wkl_reset_sync u_reset_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_pll_lock (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(pll_lock),
      .sync_out(sync_pll_lock)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_abort_pin (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(soc_lbist_abort),
      .sync_out(sync_abort_pin)
  );

  wkl_apb u_apb (
      .clk         (clk_core),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .apb_regs_req(apb_regs_req),
      .regs_apb_rsp(regs_apb_rsp)
  );

  wkl_regs #(
      .HYBRID(1'b1)
  ) u_regs (
      .clk                            (clk_core),
      .rst_n                          (rst_n),
      .apb_regs_req                   (apb_regs_req),
      .regs_apb_rsp                   (regs_apb_rsp),
      .tap_regs_req                   (tap_regs_req),
      .regs_tap_rsp                   (regs_tap_rsp),
      .sync_abort_pin                 (sync_abort_pin),
      .sync_pll_lock                  (sync_pll_lock),
      .report_regs_sched_allowed      (report_regs_sched_allowed),
      .seq_regs_status                (seq_regs_status),
      .seq_regs_mbist                 (seq_regs_mbist),
      .seq_regs_mbist_allowed         (seq_regs_mbist_allowed),
      .seq_regs_stored                (seq_regs_stored),
      .seq_regs_stored_allowed        (seq_regs_stored_allowed),
      .seq_regs_mbist_result          (seq_regs_mbist_result),
      .cmp_regs_status                (cmp_regs_status),
      .report_regs_status             (report_regs_status),
      .report_regs_memory             (report_regs_memory),
      .report_regs_irq_memory         (report_regs_irq_memory),
      .report_regs_mbist_sched        (report_regs_mbist_sched),
      .report_regs_count_mbist        (report_regs_count_mbist),
      .report_regs_count_repair       (report_regs_count_repair),
      .report_regs_count_transient    (report_regs_count_transient),
      .report_regs_image              (report_regs_image),
      .report_regs_irq_image          (report_regs_irq_image),
      .report_regs_stored_sched       (report_regs_stored_sched),
      .fetch_regs_cause               (fetch_regs_cause),
      .fetch_regs_bad_addr            (fetch_regs_bad_addr),
      .fetch_regs_header_ok           (fetch_regs_header_ok),
      .fetch_regs_skip_periods        (fetch_regs_skip_periods),
      .fetch_regs_drain               (fetch_regs_drain),
      .fetch_regs_bus_reset           (fetch_regs_bus_reset),
      .mbist_regs_status              (mbist_regs_status),
      .misr_regs_signature            (misr_signature),
      .regs_cfg                       (regs_cfg),
      .regs_mbist_cfg                 (regs_mbist_cfg),
      .regs_image_cfg                 (regs_image_cfg),
      .regs_mbist                     (regs_mbist),
      .regs_seq_start                 (regs_seq_start),
      .regs_seq_mbist                 (regs_seq_mbist),
      .regs_seq_stored                (regs_seq_stored),
      .regs_seq_abort                 (regs_seq_abort),
      .regs_seq_parity_error          (regs_seq_parity_error),
      .regs_seq_config_ok             (regs_seq_config_ok),
      .regs_seq_parity_ok             (regs_seq_parity_ok),
      .regs_seq_stored_ok             (regs_seq_stored_ok),
      .regs_seq_hist_read             (regs_seq_hist_read),
      .regs_seq_hist_index            (regs_seq_hist_index),
      .regs_seq_hist_master           (regs_seq_hist_master),
      .regs_cmp_fifo_pop              (regs_cmp_fifo_pop),
      .regs_report_write              (regs_report_write),
      .regs_report_memory_clear       (regs_report_memory_clear),
      .regs_report_irq_memory         (regs_report_irq_memory),
      .regs_report_mbist_counter_clear(regs_report_mbist_counter_clear),
      .regs_report_mbist_sched_write  (regs_report_mbist_sched_write),
      .regs_report_mbist_sched        (regs_report_mbist_sched),
      .regs_report_parity_rise        (regs_report_parity_rise),
      .regs_report_image_clear        (regs_report_image_clear),
      .regs_report_irq_image          (regs_report_irq_image),
      .regs_report_stored_sched_write (regs_report_stored_sched_write),
      .regs_report_stored_sched       (regs_report_stored_sched),
      .regs_cdc_status                (regs_cdc_status),
      .regs_cdc_mbist_status          (regs_cdc_mbist_status)
  );

endmodule
