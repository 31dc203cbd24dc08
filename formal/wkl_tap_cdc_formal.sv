// Formal harness for wkl_tap_cdc
//
// TCK and the core clock are free inputs that the harness samples on every solver step
// (formal_clk), so their edges can fall in any order, together or far apart, and either
// clock can stop. Both resets are free after the first step and act asynchronously, as
// in the block. The harness follows the one access that can be open at a time, from the
// TCK edge that takes it to the first capture that reads its outcome, and counts how
// often the core serves it.
module wkl_tap_cdc_formal
  import wkl_pkg::*;
#(
    parameter bit CHECK_STATUS = 1'b1,
    parameter int unsigned PROGRESS_EDGES = 18
) (
    input logic                                  formal_clk,
    input logic                                  tck,
    input logic                                  trst_n,
    input logic                                  clk_core,
    input logic                                  rst_core_n,
    input tap_access_t                           tap_cdc_access,
    input logic                                  tap_cdc_reset,
    input logic                                  regs_ready,
    input logic             [REG_DATA_WIDTH-1:0] regs_rdata,
    input logic                                  regs_error,
    input tap_core_status_t                      regs_cdc_status
);

  logic rst_n;
  tap_result_t cdc_tap_result;
  tap_status_t cdc_tap_status;
  reg_req_t cdc_regs_req;
  reg_rsp_t regs_cdc_rsp;

  assign regs_cdc_rsp.ready = regs_ready;
  assign regs_cdc_rsp.rdata = regs_rdata;
  assign regs_cdc_rsp.error = regs_error;

  wkl_reset_sync u_core_reset_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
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
      .cdc_regs_req         (cdc_regs_req),
      .regs_cdc_rsp         (regs_cdc_rsp),
      .regs_cdc_status      (regs_cdc_status),
      .regs_cdc_mbist_status(2'b00)
  );

  // Start with both resets asserted
  logic started_q = 1'b0;

  always_ff @(posedge formal_clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!trst_n && !rst_core_n);
    end
  end

  // Last step
  // A flop clocked on an edge takes the values of the step before it, so a TAP capture
  // on a TCK edge reads the result of the last step.
  logic tck_last = 1'b0;
  logic core_last = 1'b0;
  logic trst_n_last = 1'b0;
  logic rst_core_n_last = 1'b0;
  logic reset_active_last = 1'b1;
  logic take_last = 1'b0;
  logic handshake_last = 1'b0;
  tap_access_t access_last = '0;
  tap_result_t result_last = '0;
  reg_req_t request_last = '0;
  reg_rsp_t response_last = '0;
  logic tck_edge;
  logic core_edge;
  logic handshake;
  logic take;

  // The crossing's own decision to take an access is the start of the access. The
  // properties below check that it is only taken when allowed and is then carried out.
  assign take = u_tap_cdc.issue || u_tap_cdc.issue_in_reset;
  assign handshake = u_tap_cdc.tck_req_q || u_tap_cdc.core_ack_q;
  assign tck_edge = tck && !tck_last;
  assign core_edge = clk_core && !core_last;

  always_ff @(posedge formal_clk) begin
    tck_last          <= tck;
    core_last         <= clk_core;
    trst_n_last       <= trst_n;
    rst_core_n_last   <= rst_core_n;
    reset_active_last <= tap_cdc_reset;
    take_last         <= take;
    handshake_last    <= handshake;
    access_last       <= tap_cdc_access;
    result_last       <= cdc_tap_result;
    request_last      <= cdc_regs_req;
    response_last     <= regs_cdc_rsp;
  end

  // TAP side
  // The TAP drives its reset flag and access from TCK flops and holds the access low and
  // the reset flag high while trst_n is low. It takes several TCK edges from
  // Test-Logic-Reset to an Update-DR, and the harness asks for only two.
  logic [1:0] quiet_edges_q;
  logic tap_edge_q;
  logic reset_seen_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      quiet_edges_q <= '0;
      tap_edge_q    <= 1'b0;
      reset_seen_q  <= 1'b1;
    end else begin
      tap_edge_q   <= 1'b1;
      reset_seen_q <= tap_cdc_reset;
      if (tap_cdc_reset) begin
        quiet_edges_q <= '0;
      end else if (quiet_edges_q != 2'd2) begin
        quiet_edges_q <= quiet_edges_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (!trst_n) begin
      assume (tap_cdc_reset && !tap_cdc_access.valid);
    end
    if (trst_n && !tck_edge) begin
      assume (tap_cdc_reset == reset_active_last && tap_cdc_access == access_last);
    end
    if (tap_cdc_access.valid) begin
      assume (!tap_cdc_reset && quiet_edges_q == 2'd2);
    end
  end

  // Captures
  // A capture counts on a TCK edge with trst_n high on both sides of it and after at
  // least one earlier edge out of the TAP reset.
  logic tap_edge_last = 1'b0;
  logic reset_seen_last = 1'b1;
  logic capture;
  logic capture_pending;
  logic tap_reset;
  logic tap_reset_begins;

  always_ff @(posedge formal_clk) begin
    tap_edge_last   <= tap_edge_q;
    reset_seen_last <= reset_seen_q;
  end

  assign capture = tck_edge && trst_n && trst_n_last && tap_edge_last;
  assign capture_pending = result_last.status == TAP_STATUS_PENDING;
  assign tap_reset = !trst_n || tap_cdc_reset;
  assign tap_reset_begins = !trst_n || (tck_edge && reset_active_last && !reset_seen_last);

  // Core reset seen on TCK
  // The TCK side counts the core as in reset from rst_core_n falling to the fourth TCK
  // edge after it rises, or the fifth when it rises together with an edge, and an access
  // taken on one of those edges is never executed.
  logic [2:0] core_down_edges_q = '0;
  logic [2:0] core_down_edges;
  logic core_down;

  assign core_down_edges = !rst_core_n ? 3'd0 :
      core_down_edges_q + {2'd0, tck_edge && rst_core_n_last && core_down_edges_q != 3'd4};
  assign core_down = !rst_core_n || core_down_edges_q != 3'd4;

  always_ff @(posedge formal_clk) begin
    core_down_edges_q <= core_down_edges;
  end

  // Events
  logic issue;
  logic serve;
  logic ignored;

  assign issue   = tck_edge && take_last;
  assign ignored = tck_edge && access_last.valid && !take_last;
  assign serve   = core_edge && request_last.valid && response_last.ready && rst_n;

  // Open access
  logic open_q = 1'b0;
  logic issued_in_reset_q = 1'b0;
  logic write_q = 1'b0;
  logic [REG_ADDR_WIDTH-1:0] addr_q = '0;
  logic [REG_DATA_WIDTH-1:0] data_q = '0;
  logic [1:0] served_q = '0;
  logic [REG_DATA_WIDTH-1:0] rdata_q = '0;
  logic error_q = 1'b0;
  logic core_met_q = 1'b0;
  logic core_near_q = 1'b0;
  logic tap_met_q = 1'b0;
  logic tap_any_q = 1'b0;
  logic tap_after_q = 1'b0;

  logic [1:0] served;
  logic core_met;
  logic core_near;
  logic tap_met;
  logic tap_any;
  logic tap_after;
  logic outcome;
  logic superseded;

  // A core reset meets the access when it falls while request or acknowledge is high.
  // It comes near the access when it falls after the handshake ended while the TAP still
  // reads PENDING, and may then count as met or not.
  // A TAP reset meets it only while request or acknowledge is high on both sides of the
  // step, because a TAP reset in the step that ends the handshake may fall on either
  // side of it.
  assign served = served_q + {1'b0, serve};
  assign core_met = core_met_q || (open_q && !rst_core_n && handshake_last);
  assign core_near = core_near_q
      || (open_q && !rst_core_n && rst_core_n_last && !handshake_last && capture_pending);
  assign tap_met = tap_met_q || (open_q && tap_reset && handshake_last && handshake);
  assign tap_any = tap_any_q || (open_q && tap_reset);
  assign tap_after = tap_after_q || (open_q && tap_reset && !handshake_last && !handshake);
  assign outcome = open_q && capture && !capture_pending;
  assign superseded = open_q && issue && !outcome;

  // A new access starts its counts on the edge that takes it
  always_ff @(posedge formal_clk) begin
    open_q <= issue || (open_q && !outcome);
    if (issue) begin
      issued_in_reset_q <= core_down;
      served_q          <= '0;
      core_met_q        <= !rst_core_n;
      core_near_q       <= 1'b0;
      tap_met_q         <= 1'b0;
      tap_any_q         <= tap_reset;
      tap_after_q       <= 1'b0;
      write_q           <= access_last.write;
      addr_q            <= access_last.addr;
      data_q            <= access_last.data;
    end else begin
      served_q <= (served == 2'd3) ? 2'd2 : served;
      core_met_q <= core_met;
      core_near_q <= core_near;
      tap_met_q <= tap_met;
      tap_any_q <= tap_any;
      tap_after_q <= tap_after;
    end
    if (serve) begin
      rdata_q <= response_last.rdata;
      error_q <= response_last.error;
    end
  end

  // Progress counts
  // Progress is claimed only while the core clock has an edge in every TCK period and
  // the register file keeps the TAP waiting no more than one cycle, as it does behind
  // an APB access.
  logic [4:0] edges_q = '0;
  logic [2:0] reset_edges_q = '0;
  logic core_seen_q = 1'b0;
  logic stall_q = 1'b0;
  logic fair_q = 1'b0;
  logic [4:0] edges;
  logic [2:0] reset_edges;
  logic fair;

  assign edges = issue ? 5'd0 : edges_q + {4'd0, tck_edge && edges_q != '1};
  assign reset_edges = (issue || !core_met_q) ? 3'd0 :
      reset_edges_q + {2'd0, tck_edge && reset_edges_q != 3'd7};
  assign fair = (issue || fair_q)
      && !(tck_edge && !issue && !core_seen_q && !core_edge)
      && !(core_edge && request_last.valid && !response_last.ready && stall_q);

  always_ff @(posedge formal_clk) begin
    edges_q       <= edges;
    reset_edges_q <= reset_edges;
    fair_q        <= fair;
    if (tck_edge) begin
      core_seen_q <= 1'b0;
    end else if (core_edge) begin
      core_seen_q <= 1'b1;
    end
    if (core_edge) begin
      stall_q <= request_last.valid && !response_last.ready;
    end
  end

  // Outcome held after the access
  // Once read, the outcome stays until the next access, and a TAP reset that begins
  // after it turns it into NONE.
  logic held_q = 1'b0;
  tap_status_e held_status_q = TAP_STATUS_NONE;
  logic [REG_DATA_WIDTH-1:0] held_rdata_q = '0;

  always_ff @(posedge formal_clk) begin
    if (issue || (open_q && !outcome)) begin
      held_q <= 1'b0;
    end else if (tap_reset_begins) begin
      held_q        <= 1'b1;
      held_status_q <= TAP_STATUS_NONE;
      held_rdata_q  <= '0;
    end else if (outcome) begin
      held_q        <= 1'b1;
      held_status_q <= result_last.status;
      held_rdata_q  <= result_last.rdata;
    end
  end

  // Expected outcome
  tap_status_e normal_status;
  logic [REG_DATA_WIDTH-1:0] normal_rdata;
  logic normal_outcome;
  logic discarded_outcome;
  logic none_outcome;
  logic core_reset_outcome;

  always_comb begin
    if (issued_in_reset_q) begin
      normal_status = TAP_STATUS_CORE_RESET;
      normal_rdata  = '0;
    end else if (error_q) begin
      normal_status = TAP_STATUS_ERROR;
      normal_rdata  = '0;
    end else begin
      normal_status = TAP_STATUS_OK;
      normal_rdata  = write_q ? '0 : rdata_q;
    end
  end

  assign normal_outcome = result_last.status == normal_status
      && result_last.rdata == normal_rdata && served == (issued_in_reset_q ? 2'd0 : 2'd1);
  assign discarded_outcome = result_last.status == TAP_STATUS_DISCARDED
      && result_last.rdata == '0 && served == 2'd1;
  assign none_outcome = result_last.status == TAP_STATUS_NONE && result_last.rdata == '0;
  assign core_reset_outcome = result_last.status == TAP_STATUS_CORE_RESET
      && result_last.rdata == '0;

  // Outcome table
  // A core reset near the access may end it as a met one would, or as if it had not come.
  // A second TAP reset after the handshake may set NONE over the DISCARDED of one that met
  // it, because it can begin while PENDING or after it.
  logic outcome_unmet;
  logic outcome_met;
  logic outcome_allowed;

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

  // Access properties
  always_comb begin
    if (started_q) begin

      // Taking and serving
      if (issue) begin
        assert (access_last.valid && !(open_q && handshake_last));
      end
      if (serve) begin
        assert (open_q && !issued_in_reset_q && !core_met_q && served == 2'd1);
        assert (request_last.write == write_q && request_last.addr == addr_q
            && request_last.wdata == data_q && request_last.wstrb == '1);
      end
      assert (served <= 2'd1);

      // Exactly once unless a core reset undid it
      if (outcome || superseded) begin
        if (issued_in_reset_q) begin
          assert (served == 2'd0);
        end else if (!core_met) begin
          assert (served == 2'd1);
        end
      end
      if (superseded) begin
        assert (!handshake_last);
      end

      // Progress
      if (open_q && fair && !core_met && !tap_any) begin
        assert (edges <= PROGRESS_EDGES);
      end
      if (capture && open_q && core_met_q && !tap_any && reset_edges_q >= 3'd4) begin
        assert (!capture_pending);
      end
    end
  end

  // Status properties
  always_comb begin
    if (CHECK_STATUS && started_q) begin

      // An update is ignored only while an access is open
      if (ignored) begin
        assert (open_q);
      end

      // Outcome read by the TAP
      if (outcome) begin
        assert (outcome_allowed);
      end

      // Nothing stale
      if (capture && !open_q) begin
        assert (!capture_pending);
        if (held_q) begin
          assert (result_last.status == held_status_q && result_last.rdata == held_rdata_q);
        end
      end
    end
  end

endmodule
