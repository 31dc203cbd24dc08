// TAP register access and status crossing between tck and clk_core
//
// A TAP access raises a four-phase request into the core with its address and data held
// still, and the core acknowledges once the register file has served it, keeping the
// response still until the request falls. The request side on tck is reset by the core
// reset only, and the result side by the TAP reset only, so that neither reset alone
// loses or invents an access. A toggle handshake keeps a copy of the core status on tck.

module wkl_tap_cdc
  import wkl_pkg::*;
(
    input  logic                   tck,
    input  logic                   trst_n,
    input  logic                   clk_core,
    input  logic                   rst_core_n,
    input  logic                   rst_n,
    input  tap_access_t            tap_cdc_access,
    input  logic                   tap_cdc_reset,
    output tap_result_t            cdc_tap_result,
    output tap_status_t            cdc_tap_status,
    output reg_req_t               cdc_regs_req,
    input  reg_rsp_t               regs_cdc_rsp,
    input  tap_core_status_t       regs_cdc_status,
    input  tap_mbist_status_t      regs_cdc_mbist_status
);

  // Core reset on tck
  // The request side uses the synchronizer output as its asynchronous reset, so a core
  // reset drops the request at once. The result side sees the same reset through a data
  // synchronizer, because it must keep its state through a core reset.
  logic tck_rst_n;
  logic sync_core_up;

  wkl_reset_sync u_tck_reset_sync (
      .clk        (tck),
      .rst_async_n(rst_core_n),
      .rst_sync_n (tck_rst_n)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_core_up (
      .clk     (tck),
      .rst_n   (trst_n),
      .async_in(tck_rst_n),
      .sync_out(sync_core_up)
  );

  // Acknowledge on tck
  // Each side has its own synchronizer, reset with it, so a TAP reset never makes the
  // request side think the acknowledge has fallen.
  logic core_ack_q;
  logic sync_ack_request;
  logic sync_ack_result;

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_ack_request (
      .clk     (tck),
      .rst_n   (tck_rst_n),
      .async_in(core_ack_q),
      .sync_out(sync_ack_request)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_ack_result (
      .clk     (tck),
      .rst_n   (trst_n),
      .async_in(core_ack_q),
      .sync_out(sync_ack_result)
  );

  // Issue
  // An access is only taken once both holds have run out, so that no acknowledge or
  // core reset of the last access is still on its way through a synchronizer.
  localparam int unsigned HoldEdges = 2;
  localparam int unsigned HoldWidth = $clog2(HoldEdges + 1);

  logic tck_req_q;
  logic wait_q;
  logic [HoldWidth-1:0] request_hold_q;
  logic [HoldWidth-1:0] result_hold_q;
  logic request_busy_q;
  logic request_pending;
  logic view_in_flight;
  logic in_flight;
  logic issue;
  logic issue_in_reset;

  assign in_flight = request_pending || view_in_flight;
  assign issue = tap_cdc_access.valid && !in_flight && sync_core_up;
  assign issue_in_reset = tap_cdc_access.valid && !in_flight && !sync_core_up;

  // Request side, reset by the core reset only
  // Address and data follow the TAP's access fields while no request is up, so the
  // edge that raises the request never changes them.
  logic tck_write_q;
  logic [REG_ADDR_WIDTH-1:0] tck_addr_q;
  logic [REG_DATA_WIDTH-1:0] tck_data_q;
  logic request_acked;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tck_req_q <= 1'b0;
    end else if (issue) begin
      tck_req_q <= 1'b1;
    end else if (sync_ack_request) begin
      tck_req_q <= 1'b0;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tck_write_q <= 1'b0;
      tck_addr_q  <= '0;
      tck_data_q  <= '0;
    end else if (!tck_req_q) begin
      tck_write_q <= tap_cdc_access.write;
      tck_addr_q  <= tap_cdc_access.addr;
      tck_data_q  <= tap_cdc_access.data;
    end
  end

  // The access stays pending for HoldEdges rising edges after the acknowledge has
  // fallen. The result side uses that time to see a core reset that met the handshake.
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      request_hold_q <= '0;
    end else if (sync_ack_request) begin
      request_hold_q <= HoldWidth'(HoldEdges);
    end else if (request_hold_q != '0) begin
      request_hold_q <= request_hold_q - 1'b1;
    end
  end

  assign request_acked   = sync_ack_request || request_hold_q != '0;
  assign request_pending = tck_req_q || request_acked;

  // Acknowledge seen while the TAP is in reset
  // A trst_n held low across the whole acknowledge keeps the result side in reset, so
  // the request side remembers the orphan until the result side has taken it. This also
  // covers a TAP reset that begins after the acknowledge arrived, while the access still
  // reads PENDING, when the result side may already have completed it.
  logic orphan_ack_q;
  logic orphan_late_q;
  logic acked_shadow_q;
  logic orphan_taken_q;
  logic orphan_late;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      orphan_ack_q <= 1'b0;
    end else if (request_acked && tap_cdc_reset) begin
      orphan_ack_q <= 1'b1;
    end else if (orphan_taken_q) begin
      orphan_ack_q <= 1'b0;
    end
  end

  // A TAP reset in the high phase of tck is judged against the pending view of the
  // falling edge before it, so the falling edge after it checks a copy of the request
  // side taken on the same edges as that view.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      acked_shadow_q <= 1'b0;
    end else begin
      acked_shadow_q <= request_acked;
    end
  end

  assign orphan_late = acked_shadow_q && tap_cdc_reset;

  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      orphan_late_q <= 1'b0;
    end else if (orphan_late) begin
      orphan_late_q <= 1'b1;
    end else if (orphan_taken_q) begin
      orphan_late_q <= 1'b0;
    end
  end

  // Pending view
  // The request side is cleared by a core reset at any time, so the TAP reads it from a
  // copy taken on the falling edge of tck. A capture then sees one settled value, never
  // a mix of PENDING and the stored status. The copy resets to busy because a request
  // can still be up when trst_n rises, and no capture comes before the next falling edge.
  // It also stays busy until an orphan has been taken and cleared, so that a later TAP
  // reset never finds an old orphan behind an outcome already shown.
  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      request_busy_q <= 1'b1;
    end else begin
      request_busy_q <= request_pending || orphan_ack_q || orphan_late_q || orphan_late;
    end
  end

  // Result side, reset by the TAP reset only
  logic core_error_q;
  logic [REG_DATA_WIDTH-1:0] core_rdata_q;
  logic tap_reset_q;
  logic tap_reset_entry;
  logic done_q;
  logic complete;
  logic orphan;
  logic kill;
  logic reset_seen_late;
  tap_status_e status_q;
  logic [REG_DATA_WIDTH-1:0] rdata_q;

  // A TAP reset orphans the access in flight, and an orphan's acknowledge sets
  // DISCARDED. An acknowledge is only taken while the request side is busy, because one
  // that a core reset caught in the synchronizer belongs to an access that the reset has
  // undone, and the kill reports it.
  assign tap_reset_entry = tap_cdc_reset && !tap_reset_q;
  assign complete = sync_ack_result && !done_q && sync_core_up && request_busy_q;
  assign orphan = !wait_q || tap_cdc_reset;
  assign kill = wait_q && !sync_core_up;
  assign reset_seen_late = !sync_core_up && result_hold_q != '0
      && (status_q == TAP_STATUS_OK || status_q == TAP_STATUS_ERROR);

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_reset_q <= 1'b1;
    end else begin
      tap_reset_q <= tap_cdc_reset;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      wait_q <= 1'b0;
    end else if (tap_cdc_reset || kill || complete) begin
      wait_q <= 1'b0;
    end else if (issue) begin
      wait_q <= 1'b1;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      orphan_taken_q <= 1'b0;
    end else begin
      orphan_taken_q <= orphan_ack_q || orphan_late_q;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      done_q <= 1'b0;
    end else if (complete) begin
      done_q <= 1'b1;
    end else if (!sync_ack_result) begin
      done_q <= 1'b0;
    end
  end

  // Completed access held PENDING until a core reset that met it has been seen
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      result_hold_q <= '0;
    end else if (!sync_core_up) begin
      result_hold_q <= '0;
    end else if (complete || (done_q && sync_ack_result)) begin
      result_hold_q <= HoldWidth'(HoldEdges);
    end else if (result_hold_q != '0) begin
      result_hold_q <= result_hold_q - 1'b1;
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      status_q <= TAP_STATUS_NONE;
      rdata_q  <= '0;
    end else if (kill) begin
      status_q <= TAP_STATUS_CORE_RESET;
      rdata_q  <= '0;
    end else if (complete) begin
      if (orphan) begin
        status_q <= TAP_STATUS_DISCARDED;
        rdata_q  <= '0;
      end else if (core_error_q) begin
        status_q <= TAP_STATUS_ERROR;
        rdata_q  <= '0;
      end else begin
        status_q <= TAP_STATUS_OK;
        rdata_q  <= core_rdata_q;
      end
    end else if (tap_reset_entry) begin
      status_q <= TAP_STATUS_NONE;
      rdata_q  <= '0;
    end else if (reset_seen_late) begin
      status_q <= TAP_STATUS_CORE_RESET;
      rdata_q  <= '0;
    end else if (issue_in_reset) begin
      status_q <= TAP_STATUS_CORE_RESET;
      rdata_q  <= '0;
    end
  end

  // Orphan taken while the core may be reset
  // The orphan flags are cleared by a core reset at any time, so they decide this one
  // flop alone and never the bits of status_q, which could otherwise settle to a mix of
  // the old status and DISCARDED.
  logic discarded_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      discarded_q <= 1'b0;
    end else if (kill || complete) begin
      discarded_q <= 1'b0;
    end else if (orphan_ack_q || orphan_late_q) begin
      discarded_q <= 1'b1;
    end else if (tap_reset_entry || issue_in_reset) begin
      discarded_q <= 1'b0;
    end
  end

  assign view_in_flight = request_busy_q || wait_q || result_hold_q != '0;

  always_comb begin
    if (view_in_flight) begin
      cdc_tap_result.status = TAP_STATUS_PENDING;
      cdc_tap_result.rdata  = '0;
    end else if (discarded_q) begin
      cdc_tap_result.status = TAP_STATUS_DISCARDED;
      cdc_tap_result.rdata  = '0;
    end else begin
      cdc_tap_result.status = status_q;
      cdc_tap_result.rdata  = rdata_q;
    end
  end

  // Core side
  logic sync_req;
  logic armed_q;
  logic accept;
  logic served;
  logic core_valid_q;
  logic core_write_q;
  logic [REG_ADDR_WIDTH-1:0] core_addr_q;
  logic [REG_DATA_WIDTH-1:0] core_data_q;

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(tck_req_q),
      .sync_out(sync_req)
  );

  // After a core reset a request is only taken once it has been seen low
  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (!sync_req) begin
      armed_q <= 1'b1;
    end
  end

  assign accept = armed_q && sync_req && !core_ack_q && !core_valid_q;
  assign served = core_valid_q && regs_cdc_rsp.ready;

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      core_valid_q <= 1'b0;
    end else if (accept) begin
      core_valid_q <= 1'b1;
    end else if (served) begin
      core_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      core_write_q <= 1'b0;
      core_addr_q  <= '0;
      core_data_q  <= '0;
    end else if (accept) begin
      core_write_q <= tck_write_q;
      core_addr_q  <= tck_addr_q;
      core_data_q  <= tck_data_q;
    end
  end

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      core_ack_q <= 1'b0;
    end else if (served) begin
      core_ack_q <= 1'b1;
    end else if (!sync_req) begin
      core_ack_q <= 1'b0;
    end
  end

  // The response has no reset. It stays valid after a core reset for an acknowledge
  // that is still on its way to tck.
  always_ff @(posedge clk_core) begin
    if (served) begin
      core_rdata_q <= core_write_q ? '0 : regs_cdc_rsp.rdata;
      core_error_q <= regs_cdc_rsp.error;
    end
  end

  assign cdc_regs_req.valid = core_valid_q;
  assign cdc_regs_req.write = core_write_q;
  assign cdc_regs_req.addr  = core_addr_q;
  assign cdc_regs_req.wdata = core_data_q;
  assign cdc_regs_req.wstrb = '1;

  // Status snapshot
  // tck toggles its request whenever the last one has come back, and the core copies
  // its status and returns the toggle. The copy is still while tck reads it, because
  // the core only changes it after the next toggle.
  logic snap_req_q;
  logic sync_snap_req;
  logic core_snap_ack_q;
  logic sync_snap_ack;
  logic snap_load;
  tap_core_status_t core_snap_q;
  tap_core_status_t snap_q;
  tap_mbist_status_t core_mbist_snap_q;
  tap_mbist_status_t mbist_snap_q;

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_snap_req (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(snap_req_q),
      .sync_out(sync_snap_req)
  );

  always_ff @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      core_snap_ack_q   <= 1'b0;
      core_snap_q       <= '0;
      core_mbist_snap_q <= '0;
    end else if (sync_snap_req != core_snap_ack_q) begin
      core_snap_ack_q   <= sync_snap_req;
      core_snap_q       <= regs_cdc_status;
      core_mbist_snap_q <= regs_cdc_mbist_status;
    end
  end

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_snap_ack (
      .clk     (tck),
      .rst_n   (tck_rst_n),
      .async_in(core_snap_ack_q),
      .sync_out(sync_snap_ack)
  );

  assign snap_load = sync_snap_ack == snap_req_q;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      snap_req_q   <= 1'b0;
      snap_q       <= '0;
      mbist_snap_q <= '0;
    end else if (snap_load) begin
      snap_req_q   <= !snap_req_q;
      snap_q       <= core_snap_q;
      mbist_snap_q <= core_mbist_snap_q;
    end
  end

  assign cdc_tap_status.zero           = '0;
  assign cdc_tap_status.mbist          = sync_core_up ? mbist_snap_q : '0;
  assign cdc_tap_status.access_pending = view_in_flight;
  assign cdc_tap_status.core_reset     = !sync_core_up;
  assign cdc_tap_status.core           = sync_core_up ? snap_q : '0;

endmodule
