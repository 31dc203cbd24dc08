// Layout unit: the TAP and its crossing into the core domain

module wkl_pnr_tap
  import wkl_pkg::*;
(
    input  logic                   tck,
    input  logic                   trst_n,
    input  logic                   tms,
    input  logic                   tdi,
    output logic                   tdo,
    output logic                   tdo_en,
    input  logic                   clk_core,
    input  logic                   rst_core_n,
    input  logic                   rst_n,
    output reg_req_t               tap_regs_req,
    input  reg_rsp_t               regs_tap_rsp,
    input  tap_core_status_t       regs_cdc_status,
    input  tap_mbist_status_t      regs_cdc_mbist_status
);

  tap_access_t tap_cdc_access;
  logic tap_cdc_reset;
  tap_result_t cdc_tap_result;
  tap_status_t cdc_tap_status;

  wkl_tap u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .tap_cdc_access(tap_cdc_access),
      .tap_cdc_reset (tap_cdc_reset),
      .cdc_tap_result(cdc_tap_result),
      .cdc_tap_status(cdc_tap_status)
  );

  wkl_tap_cdc u_tap_cdc (
      .tck                  (tck),
      .trst_n               (trst_n),
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .rst_n                (rst_n),
      .tap_cdc_access       (tap_cdc_access),
      .tap_cdc_reset        (tap_cdc_reset),
      .cdc_tap_result       (cdc_tap_result),
      .cdc_tap_status       (cdc_tap_status),
      .cdc_regs_req         (tap_regs_req),
      .regs_cdc_rsp         (regs_tap_rsp),
      .regs_cdc_status      (regs_cdc_status),
      .regs_cdc_mbist_status(regs_cdc_mbist_status)
  );

endmodule
