// Bound checker for wkl_apb
module wkl_apb_checker
  import wkl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      apb_psel,
    input logic                      apb_penable,
    input logic                      apb_pwrite,
    input logic [REG_ADDR_WIDTH-1:0] apb_paddr,
    input logic [REG_DATA_WIDTH-1:0] apb_pwdata,
    input logic [REG_STRB_WIDTH-1:0] apb_pstrb,
    input logic                      apb_pready,
    input logic [REG_DATA_WIDTH-1:0] apb_prdata,
    input logic                      apb_pslverr,
    input logic                      request_valid,
    input logic                      request_write,
    input logic [REG_ADDR_WIDTH-1:0] request_addr,
    input logic                      response_ready,
    input logic [REG_DATA_WIDTH-1:0] response_rdata,
    input logic                      response_error
);

  logic access_phase;
  logic transfer_done;

  assign access_phase  = apb_psel && apb_penable;
  assign transfer_done = access_phase && apb_pready;

  // Master protocol
  setup_then_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);

  penable_after_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase |-> $past(
      apb_psel && (!apb_penable || !apb_pready)
  ));

  access_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase |-> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  write_data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_phase && apb_pwrite |-> $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // Slave outputs
  // Checked one edge late, since a simulation that starts from random flops only sees
  // the reset take effect at the first edge. The late check also covers the cycle after
  // the last edge that samples the reset low.
  pready_low_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !apb_pready);

  pslverr_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> transfer_done);

  prdata_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) !transfer_done |-> apb_prdata == '0);

  // Register request
  // One serve cycle per transfer, in its first access-phase cycle or in the first cycle
  // out of reset, and the transfer completes in the next cycle.
  request_in_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> access_phase && !apb_pready);

  request_then_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |=> transfer_done);

  done_after_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> $past(request_valid));

  request_matches_bus_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> request_addr == apb_paddr && request_write == apb_pwrite);

  request_served_a :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> response_ready);

  // Registered response
  response_registered_a :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_done |-> apb_prdata == $past(
      response_rdata
  ) && apb_pslverr == $past(
      response_error
  ));

endmodule

bind wkl_apb wkl_apb_checker apb_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_pready    (apb_pready),
    .apb_prdata    (apb_prdata),
    .apb_pslverr   (apb_pslverr),
    .request_valid (apb_regs_req.valid),
    .request_write (apb_regs_req.write),
    .request_addr  (apb_regs_req.addr),
    .response_ready(regs_apb_rsp.ready),
    .response_rdata(regs_apb_rsp.rdata),
    .response_error(regs_apb_rsp.error)
);
