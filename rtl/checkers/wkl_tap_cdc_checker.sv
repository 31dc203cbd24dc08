// Bound checker for wkl_tap_cdc
module wkl_tap_cdc_checker
  import wkl_pkg::*;
(
    input logic                                  tck,
    input logic                                  tck_rst_n,
    input logic                                  trst_n,
    input logic                                  clk_core,
    input logic                                  rst_n,
    input logic                                  rst_core_n,
    input tap_access_t                           tap_cdc_access,
    input logic                                  tap_cdc_reset,
    input logic                                  tck_req_q,
    input logic                                  tck_write_q,
    input logic             [REG_ADDR_WIDTH-1:0] tck_addr_q,
    input logic             [REG_DATA_WIDTH-1:0] tck_data_q,
    input logic                                  sync_ack_request,
    input logic                                  in_flight,
    input logic                                  issue,
    input logic                                  issue_in_reset,
    input tap_status_e                           result_status,
    input logic             [REG_DATA_WIDTH-1:0] result_rdata,
    input logic                                  sync_req,
    input logic                                  armed_q,
    input logic                                  core_ack_q,
    input reg_req_t                              cdc_regs_req,
    input logic                                  regs_ready,
    input logic             [REG_DATA_WIDTH-1:0] regs_rdata,
    input logic                                  regs_error,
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

  // Access model
  // The model follows the one access that can be open, from the TCK edge that takes it
  // to the first capture that reads its outcome, as the formal harness does. Resets are
  // counted by their own processes, and the TCK side compares each count with its
  // value when the access was taken.
  localparam int unsigned ProgressEdges = 18;
  localparam int unsigned CoreResetEdges = 4;

  logic take;
  logic handshake;
  logic capture_pending;

  assign take = issue || issue_in_reset;
  assign handshake = tck_req_q || core_ack_q;
  assign capture_pending = result_status == TAP_STATUS_PENDING;

  // Resets met by the open access
  // A core reset that falls after the handshake ended, while the TAP still reads
  // PENDING, comes near the access and may count as met or not.
  logic access_open_q;
  int unsigned core_meet_count;
  int unsigned core_near_count;
  int unsigned trst_meet_count;
  int unsigned trst_after_count;
  int unsigned trst_count;

  always @(negedge rst_core_n) begin
    if (access_open_q && handshake) begin
      core_meet_count <= core_meet_count + 1;
    end else if (access_open_q && capture_pending) begin
      core_near_count <= core_near_count + 1;
    end
  end

  always @(negedge trst_n) begin
    trst_count <= trst_count + 1;
    if (access_open_q && handshake) begin
      trst_meet_count <= trst_meet_count + 1;
    end else if (access_open_q) begin
      trst_after_count <= trst_after_count + 1;
    end
  end

  // Core reset as counted on tck
  logic [2:0] core_down_edges_q;
  logic core_down;

  always_ff @(posedge tck or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_down_edges_q <= '0;
    end else if (core_down_edges_q != 3'(CoreResetEdges)) begin
      core_down_edges_q <= core_down_edges_q + 3'd1;
    end
  end

  assign core_down = !rst_core_n || core_down_edges_q != 3'(CoreResetEdges);

  // Serves
  int unsigned serve_count;
  int unsigned stall_count;
  logic stall_q;
  logic [REG_DATA_WIDTH-1:0] serve_rdata_q;
  logic serve_error_q;
  logic core_served;

  assign core_served = served && rst_n;

  always @(posedge clk_core) begin
    stall_q <= cdc_regs_req.valid && !regs_ready;
    if (cdc_regs_req.valid && !regs_ready && stall_q) begin
      stall_count <= stall_count + 1;
    end
    if (core_served) begin
      serve_count   <= serve_count + 1;
      serve_rdata_q <= regs_rdata;
      serve_error_q <= regs_error;
    end
  end

  // Open access, on tck
  logic tap_up_q;
  logic reset_seen_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_up_q     <= 1'b0;
      reset_seen_q <= 1'b1;
    end else begin
      tap_up_q     <= 1'b1;
      reset_seen_q <= tap_cdc_reset;
    end
  end

  logic issued_in_reset_q;
  logic access_write_q;
  logic [REG_ADDR_WIDTH-1:0] access_addr_q;
  logic [REG_DATA_WIDTH-1:0] access_data_q;
  int unsigned serve_base_q;
  int unsigned stall_base_q;
  int unsigned core_meet_base_q;
  int unsigned core_near_base_q;
  int unsigned trst_meet_base_q;
  int unsigned trst_after_base_q;
  int unsigned trst_base_q;
  int unsigned trst_edge_q;
  logic core_down_base_q;
  logic tlr_met_q;
  logic tlr_after_q;
  logic tap_any_q;
  int unsigned edges_q;
  int unsigned core_reset_edges_q;
  logic held_q;
  tap_status_e held_status_q;
  logic [REG_DATA_WIDTH-1:0] held_rdata_q;

  int unsigned access_served;
  logic core_met;
  logic core_near;
  logic tap_met;
  logic tap_after;
  logic tap_any;
  logic capture;
  logic outcome;
  logic superseded;
  logic trst_since_edge;
  logic tap_reset_begins;

  assign access_served = serve_count - serve_base_q;
  assign core_met = core_meet_count != core_meet_base_q || core_down_base_q;
  assign core_near = core_near_count != core_near_base_q;
  assign tap_met = trst_meet_count != trst_meet_base_q || tlr_met_q;
  assign tap_after = trst_after_count != trst_after_base_q || tlr_after_q;
  assign tap_any = trst_count != trst_base_q || tap_any_q;
  assign capture = trst_n && tap_up_q;
  assign outcome = access_open_q && capture && !capture_pending;
  assign superseded = access_open_q && take && !outcome;
  assign trst_since_edge = trst_count != trst_edge_q;
  assign tap_reset_begins = trst_since_edge || (tap_cdc_reset && !reset_seen_q);

  always @(posedge tck) begin
    trst_edge_q   <= trst_count;
    access_open_q <= take || (access_open_q && !outcome);
    if (take) begin
      issued_in_reset_q  <= core_down;
      access_write_q     <= tap_cdc_access.write;
      access_addr_q      <= tap_cdc_access.addr;
      access_data_q      <= tap_cdc_access.data;
      serve_base_q       <= serve_count;
      stall_base_q       <= stall_count;
      core_meet_base_q   <= core_meet_count;
      core_near_base_q   <= core_near_count;
      trst_meet_base_q   <= trst_meet_count;
      trst_after_base_q  <= trst_after_count;
      trst_base_q        <= trst_count;
      core_down_base_q   <= !rst_core_n;
      tlr_met_q          <= 1'b0;
      tlr_after_q        <= 1'b0;
      tap_any_q          <= tap_cdc_reset;
      edges_q            <= 0;
      core_reset_edges_q <= 0;
    end else if (access_open_q) begin
      tlr_met_q <= tlr_met_q || (tap_cdc_reset && handshake);
      tlr_after_q <= tlr_after_q || (tap_cdc_reset && !handshake);
      tap_any_q <= tap_any_q || tap_cdc_reset;
      edges_q <= edges_q + 1;
      if (core_met) begin
        core_reset_edges_q <= core_reset_edges_q + 1;
      end
    end
    if (take || (access_open_q && !outcome)) begin
      held_q <= 1'b0;
    end else if (tap_reset_begins) begin
      held_q        <= 1'b1;
      held_status_q <= TAP_STATUS_NONE;
      held_rdata_q  <= '0;
    end else if (outcome) begin
      held_q        <= 1'b1;
      held_status_q <= result_status;
      held_rdata_q  <= result_rdata;
    end
  end

  // Expected outcome
  tap_status_e normal_status;
  logic [REG_DATA_WIDTH-1:0] normal_rdata;
  logic normal_outcome;
  logic discarded_outcome;
  logic none_outcome;
  logic core_reset_outcome;
  logic outcome_unmet;
  logic outcome_met;
  logic outcome_allowed;

  always_comb begin
    if (issued_in_reset_q) begin
      normal_status = TAP_STATUS_CORE_RESET;
      normal_rdata  = '0;
    end else if (serve_error_q) begin
      normal_status = TAP_STATUS_ERROR;
      normal_rdata  = '0;
    end else begin
      normal_status = TAP_STATUS_OK;
      normal_rdata  = access_write_q ? '0 : serve_rdata_q;
    end
  end

  assign normal_outcome = result_status == normal_status && result_rdata == normal_rdata;
  assign discarded_outcome = result_status == TAP_STATUS_DISCARDED && result_rdata == '0;
  assign none_outcome = result_status == TAP_STATUS_NONE && result_rdata == '0;
  assign core_reset_outcome = result_status == TAP_STATUS_CORE_RESET && result_rdata == '0;

  always_comb begin
    if (!tap_any) begin
      outcome_unmet = normal_outcome;
      outcome_met   = core_reset_outcome;
    end else if (!tap_met) begin
      outcome_unmet = normal_outcome || none_outcome || discarded_outcome;
      outcome_met   = core_reset_outcome || none_outcome;
    end else begin
      outcome_unmet = discarded_outcome || (tap_after && none_outcome);
      outcome_met   = discarded_outcome || none_outcome;
    end
  end

  assign outcome_allowed = core_met ? outcome_met : (outcome_unmet || (core_near && outcome_met));

  // The model keeps its state through every reset, so it starts once at time zero
  initial begin
    access_open_q      = 1'b0;
    core_meet_count    = 0;
    core_near_count    = 0;
    trst_meet_count    = 0;
    trst_after_count   = 0;
    trst_count         = 0;
    serve_count        = 0;
    stall_count        = 0;
    stall_q            = 1'b0;
    serve_rdata_q      = '0;
    serve_error_q      = 1'b0;
    issued_in_reset_q  = 1'b0;
    access_write_q     = 1'b0;
    access_addr_q      = '0;
    access_data_q      = '0;
    serve_base_q       = 0;
    stall_base_q       = 0;
    core_meet_base_q   = 0;
    core_near_base_q   = 0;
    trst_meet_base_q   = 0;
    trst_after_base_q  = 0;
    trst_base_q        = 0;
    trst_edge_q        = 0;
    core_down_base_q   = 1'b0;
    tlr_met_q          = 1'b0;
    tlr_after_q        = 1'b0;
    tap_any_q          = 1'b0;
    edges_q            = 0;
    core_reset_edges_q = 0;
    held_q             = 1'b0;
    held_status_q      = TAP_STATUS_NONE;
    held_rdata_q       = '0;
  end

  // Access taken and served
  access_taken_when_valid_a :
  assert property (@(posedge tck) take |-> tap_cdc_access.valid && !(access_open_q && handshake));

  served_once_a :
  assert property (@(posedge clk_core) core_served |->
      access_open_q && !issued_in_reset_q && !core_met && access_served == 0);

  served_as_issued_a :
  assert property (@(posedge clk_core) core_served |->
      cdc_regs_req.write == access_write_q && cdc_regs_req.addr == access_addr_q
      && cdc_regs_req.wdata == access_data_q);

  served_exactly_once_a :
  assert property (@(posedge tck) (outcome || superseded) && !core_met |->
      access_served == (issued_in_reset_q ? 0 : 1));

  superseded_after_handshake_a :
  assert property (@(posedge tck) superseded |-> !handshake);

  // Outcome
  update_ignored_only_while_open_a :
  assert property (@(posedge tck) tap_cdc_access.valid && !take |-> access_open_q);

  outcome_defined_a :
  assert property (@(posedge tck) outcome && !core_met |-> outcome_allowed);

  outcome_core_reset_a :
  assert property (@(posedge tck) outcome && core_met |-> outcome_allowed);

  outcome_discarded_served_a :
  assert property (@(posedge tck) outcome && result_status == TAP_STATUS_DISCARDED |->
      access_served == 1);

  no_pending_without_access_a :
  assert property (@(posedge tck) capture && !access_open_q |-> !capture_pending);

  outcome_held_a :
  assert property (@(posedge tck) capture && !access_open_q && held_q && !trst_since_edge |->
      result_status == held_status_q && result_rdata == held_rdata_q);

  // Progress
  access_progress_a :
  assert property (@(posedge tck) access_open_q && !core_met && !tap_any
      && stall_count == stall_base_q |-> edges_q <= ProgressEdges);

  core_reset_completes_a :
  assert property (@(posedge tck) capture && access_open_q && core_met && !tap_any
      && core_reset_edges_q >= CoreResetEdges |-> !capture_pending);

endmodule

bind wkl_tap_cdc wkl_tap_cdc_checker tap_cdc_checker (
    .tck             (tck),
    .tck_rst_n       (tck_rst_n),
    .trst_n          (trst_n),
    .clk_core        (clk_core),
    .rst_n           (rst_n),
    .rst_core_n      (rst_core_n),
    .tap_cdc_access  (tap_cdc_access),
    .tap_cdc_reset   (tap_cdc_reset),
    .tck_req_q       (tck_req_q),
    .tck_write_q     (tck_write_q),
    .tck_addr_q      (tck_addr_q),
    .tck_data_q      (tck_data_q),
    .sync_ack_request(sync_ack_request),
    .in_flight       (in_flight),
    .issue           (issue),
    .issue_in_reset  (issue_in_reset),
    .result_status   (cdc_tap_result.status),
    .result_rdata    (cdc_tap_result.rdata),
    .sync_req        (sync_req),
    .armed_q         (armed_q),
    .core_ack_q      (core_ack_q),
    .cdc_regs_req    (cdc_regs_req),
    .regs_ready      (regs_cdc_rsp.ready),
    .regs_rdata      (regs_cdc_rsp.rdata),
    .regs_error      (regs_cdc_rsp.error),
    .sync_snap_req   (sync_snap_req),
    .core_snap_ack_q (core_snap_ack_q),
    .core_snap_q     (core_snap_q)
);
