// Bound checker for wkl_tap_cdc
module wkl_tap_cdc_checker
  import wkl_pkg::*;
(
    input logic                                  tck,
    input logic                                  tck_rst_n,
    input logic                                  trst_n,
    input logic                                  clk_core,
    input logic                                  rst_n,
    input logic                                  tck_req_q,
    input logic                                  tck_write_q,
    input logic             [REG_ADDR_WIDTH-1:0] tck_addr_q,
    input logic             [REG_DATA_WIDTH-1:0] tck_data_q,
    input logic                                  sync_ack_request,
    input logic                                  in_flight,
    input logic                                  issue,
    input tap_status_e                           result_status,
    input logic                                  sync_req,
    input logic                                  armed_q,
    input logic                                  core_ack_q,
    input reg_req_t                              cdc_regs_req,
    input logic                                  regs_ready,
    input logic                                  sync_snap_req,
    input logic                                  core_snap_ack_q,
    input tap_core_status_t                      core_snap_q
);

  logic served;

  assign served = cdc_regs_req.valid && regs_ready;

  // Request on tck
  request_data_stable_a :
  assert property (@(posedge tck) disable iff (!tck_rst_n) tck_req_q |=> !tck_req_q || $stable(
      {tck_write_q, tck_addr_q, tck_data_q}
  ));

  request_rise_a :
  assert property (@(posedge tck) disable iff (!tck_rst_n) $rose(
      tck_req_q
  ) |-> $past(
      !sync_ack_request
  ));

  request_fall_a :
  assert property (@(posedge tck) disable iff (!tck_rst_n) $fell(
      tck_req_q
  ) |-> $past(
      sync_ack_request
  ));

  issue_only_when_idle_a :
  assert property (@(posedge tck) disable iff (!tck_rst_n || !trst_n) issue |-> !in_flight);

  pending_shown_a :
  assert property (@(posedge tck) disable iff (!trst_n)
      in_flight |-> result_status == TAP_STATUS_PENDING);

  // Acknowledge in the core
  ack_rise_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) $rose(core_ack_q) |-> $past(served));

  ack_fall_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) $fell(core_ack_q) |-> $past(!sync_req));

  // Register request in the core
  request_held_a :
  assert property (@(posedge clk_core) disable iff (!rst_n)
      cdc_regs_req.valid && !regs_ready |=> cdc_regs_req.valid && $stable(
      cdc_regs_req
  ));

  request_after_sync_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) $rose(
      cdc_regs_req.valid
  ) |-> $past(
      sync_req && armed_q
  ));

  one_access_per_request_a :
  assert property (@(posedge clk_core) disable iff (!rst_n)
      served |=> core_ack_q && !cdc_regs_req.valid);

  no_access_while_acknowledged_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) core_ack_q |-> !cdc_regs_req.valid);

  no_request_disarmed_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) !armed_q |-> !cdc_regs_req.valid);

  full_strobes_a :
  assert property (@(posedge clk_core) disable iff (!rst_n)
      cdc_regs_req.valid |-> &cdc_regs_req.wstrb);

  // Status snapshot
  snapshot_on_toggle_a :
  assert property (@(posedge clk_core) disable iff (!rst_n) $changed(
      core_snap_q
  ) |-> $past(
      sync_snap_req != core_snap_ack_q
  ));

endmodule

bind wkl_tap_cdc wkl_tap_cdc_checker tap_cdc_checker (
    .tck             (tck),
    .tck_rst_n       (tck_rst_n),
    .trst_n          (trst_n),
    .clk_core        (clk_core),
    .rst_n           (rst_n),
    .tck_req_q       (tck_req_q),
    .tck_write_q     (tck_write_q),
    .tck_addr_q      (tck_addr_q),
    .tck_data_q      (tck_data_q),
    .sync_ack_request(sync_ack_request),
    .in_flight       (in_flight),
    .issue           (issue),
    .result_status   (cdc_tap_result.status),
    .sync_req        (sync_req),
    .armed_q         (armed_q),
    .core_ack_q      (core_ack_q),
    .cdc_regs_req    (cdc_regs_req),
    .regs_ready      (regs_cdc_rsp.ready),
    .sync_snap_req   (sync_snap_req),
    .core_snap_ack_q (core_snap_ack_q),
    .core_snap_q     (core_snap_q)
);
