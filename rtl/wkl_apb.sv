// APB4 slave in front of the register file
//
// The request is registered in the setup phase and handed to the register file in the
// first access-phase cycle, which serves it. Its read data and error go into response
// flops, and the transfer completes with PREADY high in the next cycle, so every access
// takes three cycles and the three APB outputs leave flops. An access phase that falls in
// reset waits and is captured in the first cycle out of reset.

module wkl_apb
  import wkl_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          apb_psel,
    input  logic                          apb_penable,
    input  logic                          apb_pwrite,
    input  logic     [REG_ADDR_WIDTH-1:0] apb_paddr,
    input  logic     [REG_DATA_WIDTH-1:0] apb_pwdata,
    input  logic     [REG_STRB_WIDTH-1:0] apb_pstrb,
    // PPROT carries no meaning for this slave, every access is served alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [               2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          apb_pready,
    output logic     [REG_DATA_WIDTH-1:0] apb_prdata,
    output logic                          apb_pslverr,
    output reg_req_t                      apb_regs_req,
    // The register file serves every APB request in its own cycle, so ready is only
    // watched by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_rsp_t                      regs_apb_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic apb_idle;
  logic apb_capture;
  logic apb_serve_q;
  logic apb_pready_q;
  logic apb_write_q;
  logic [REG_ADDR_WIDTH-1:0] apb_addr_q;
  logic [REG_DATA_WIDTH-1:0] apb_wdata_q;
  logic [REG_STRB_WIDTH-1:0] apb_wstrb_q;
  logic apb_response_enable;
  logic [REG_DATA_WIDTH-1:0] apb_prdata_q;
  logic apb_pslverr_q;

  // Request capture
  // The slave is idle between the completing cycle of one transfer and the serve cycle
  // of the next, so psel in an idle cycle is either a setup phase or an access phase that
  // waited through reset. Both are captured, and each transfer is served exactly once.
  assign apb_idle    = !apb_serve_q && !apb_pready_q;
  assign apb_capture = apb_psel && apb_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_q <= 1'b0;
      apb_addr_q  <= '0;
      apb_wdata_q <= '0;
      apb_wstrb_q <= '0;
    end else if (apb_capture) begin
      apb_write_q <= apb_pwrite;
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
      apb_wstrb_q <= apb_pwrite ? apb_pstrb : '0;
    end
  end

  // Serve and complete
  // The serve cycle follows every capture, and the completing cycle every serve cycle,
  // since the master holds its access phase until PREADY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_serve_q  <= 1'b0;
      apb_pready_q <= 1'b0;
    end else begin
      apb_serve_q  <= apb_capture;
      apb_pready_q <= apb_serve_q;
    end
  end

  always_comb begin
    apb_regs_req.valid = apb_serve_q;
    apb_regs_req.write = apb_write_q;
    apb_regs_req.addr  = apb_addr_q;
    apb_regs_req.wdata = apb_wdata_q;
    apb_regs_req.wstrb = apb_wstrb_q;
  end

  // Response flops
  // Loaded in the serve cycle and cleared after the completing cycle, so the outputs are
  // 0 outside the completing cycle without a gate at the pins.
  assign apb_response_enable = apb_serve_q || apb_pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata_q  <= '0;
      apb_pslverr_q <= 1'b0;
    end else if (apb_response_enable) begin
      apb_prdata_q  <= apb_serve_q ? regs_apb_rsp.rdata : '0;
      apb_pslverr_q <= apb_serve_q && regs_apb_rsp.error;
    end
  end

  assign apb_pready  = apb_pready_q;
  assign apb_prdata  = apb_prdata_q;
  assign apb_pslverr = apb_pslverr_q;

endmodule
