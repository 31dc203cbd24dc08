// Layout unit: quiesce and restore with the safety reporting

module wkl_pnr_quiesce
  import wkl_pkg::*;
(
    input  logic                                   clk_core,
    input  logic                                   rst_n,
    input  phase_e                                 seq_phase,
    input  logic                                   occ_functional,
    input  logic                                   regs_quiesce_compressed,
    input  logic                                   regs_quiesce_iso_off,
    output quiesce_seq_t                           quiesce_seq,
    output logic                                   lbist_acc_quiesce_req,
    input  logic                                   acc_lbist_quiesce_ack,
    input  logic           [                 31:0] acc_wrap_out,
    output logic           [                 31:0] wrap_soc_out,
    input  logic           [                 31:0] soc_wrap_in,
    output logic           [                 31:0] wrap_acc_in,
    output logic           [   NUM_PARTITIONS-1:0] lbist_part_rst_n,
    output logic           [   NUM_PARTITIONS-1:0] lbist_part_iso,
    output logic           [   NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    input  session_event_t                         seq_report_event,
    input  logic                                   seq_start_allowed,
    input  logic                                   regs_seq_start,
    input  logic                                   regs_seq_abort,
    input  report_write_t                          regs_report_write,
    input  logic                                   regs_report_parity_rise,
    output logic                                   report_regs_sched_allowed,
    output logic                                   report_seq_sched_start,
    output report_status_t                         report_regs_status,
    output logic                                   lbist_soc_irq,
    output logic           [NUM_ERROR_CLASSES-1:0] lbist_soc_alarm,
    output logic           [     NUM_CLUSTERS-1:0] lbist_soc_fence
);

  wkl_quiesce u_quiesce (
      .clk                    (clk_core),
      .rst_n                  (rst_n),
      .seq_phase              (seq_phase),
      .occ_functional         (occ_functional),
      .regs_quiesce_compressed(regs_quiesce_compressed),
      .regs_quiesce_iso_off   (regs_quiesce_iso_off),
      .quiesce_seq            (quiesce_seq),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_wblock(lbist_part_macro_wblock)
  );

  wkl_report u_report (
      .clk                      (clk_core),
      .rst_n                    (rst_n),
      .seq_report_event         (seq_report_event),
      .seq_start_allowed        (seq_start_allowed),
      .regs_seq_start           (regs_seq_start),
      .regs_seq_abort           (regs_seq_abort),
      .regs_report_write        (regs_report_write),
      .regs_report_parity_rise  (regs_report_parity_rise),
      .report_regs_sched_allowed(report_regs_sched_allowed),
      .report_seq_sched_start   (report_seq_sched_start),
      .report_regs_status       (report_regs_status),
      .lbist_soc_irq            (lbist_soc_irq),
      .lbist_soc_alarm          (lbist_soc_alarm),
      .lbist_soc_fence          (lbist_soc_fence)
  );

endmodule
