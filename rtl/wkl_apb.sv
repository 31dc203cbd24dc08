// APB4 slave in front of the register file
//
// The request, valid included, is registered in the setup phase and handed to the
// register file in the access phase, which answers in the same cycle. PREADY is a flop
// that rises on the first edge after the synchronized reset releases, the third after the
// reset pin rises, so no transfer completes in reset. An access phase that falls in reset
// waits for it.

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

  logic apb_pready_q;
  logic apb_capture;
  logic apb_access;
  logic apb_valid_q;
  logic apb_write_q;
  logic [REG_ADDR_WIDTH-1:0] apb_addr_q;
  logic [REG_DATA_WIDTH-1:0] apb_wdata_q;
  logic [REG_STRB_WIDTH-1:0] apb_wstrb_q;

  // Ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q <= 1'b0;
    end else begin
      apb_pready_q <= 1'b1;
    end
  end

  assign apb_pready  = apb_pready_q;

  // Setup capture
  // We also capture in a waiting access phase, where APB holds the signals stable. This
  // covers a setup phase that was sampled while the flops were still in reset.
  assign apb_capture = apb_psel && (!apb_penable || !apb_pready_q);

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

  // Access phase
  // APB follows every setup phase with its access phase, so the request valid is the
  // capture of the cycle before. The TAP select and the read mux then start from flops,
  // and the bus pins, which arrive late in the cycle, only gate the read data and the
  // error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_valid_q <= 1'b0;
    end else begin
      apb_valid_q <= apb_capture;
    end
  end

  assign apb_access = apb_psel && apb_penable && apb_pready_q;

  always_comb begin
    apb_regs_req.valid = apb_valid_q;
    apb_regs_req.write = apb_write_q;
    apb_regs_req.addr  = apb_addr_q;
    apb_regs_req.wdata = apb_wdata_q;
    apb_regs_req.wstrb = apb_wstrb_q;
  end

  assign apb_prdata  = apb_access ? regs_apb_rsp.rdata : '0;
  assign apb_pslverr = apb_access && regs_apb_rsp.error;

endmodule
