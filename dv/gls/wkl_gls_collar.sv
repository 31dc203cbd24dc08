// The collar's module name over the collar netlists of make gls, one per harness size

module wkl_mbist_collar
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned WORDS_PER_ROW = 1,
    parameter int unsigned SPARES = MBIST_DEFAULT_SPARES,
    parameter int unsigned POSITION = 0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                       clk,
    input  logic                       rst_core_n,
    input  logic                       rst_por_n,
    input  logic                       lbist_mem_active,
    input  mem_cmd_t                   lbist_mem_cmd,
    output logic                       mem_lbist_fail,
    input  mem_chain_t                 lbist_mem_chain,
    output logic                       mem_lbist_chain,
    input  logic                       acc_mem_rd_en,
    input  logic       [AddrWidth-1:0] acc_mem_rd_addr,
    output logic       [    WIDTH-1:0] mem_acc_rd_data,
    input  logic                       acc_mem_wr_en,
    input  logic       [AddrWidth-1:0] acc_mem_wr_addr,
    input  logic       [    WIDTH-1:0] acc_mem_wr_data,
    output logic                       mem_macro_rd_en,
    output logic       [AddrWidth-1:0] mem_macro_rd_addr,
    input  logic       [    WIDTH-1:0] macro_mem_rd_data,
    output logic                       mem_macro_wr_en,
    output logic       [AddrWidth-1:0] mem_macro_wr_addr,
    output logic       [    WIDTH-1:0] mem_macro_wr_data
);

  // Parameter sets synthesized by make gls, which must match GLS_COLLAR_PARAMS_* of
  // dv/gls/gls.mk. Every parameter is compared, POSITION included, so that a netlist
  // stands only where the harness placed the collar that it was made from.
  function automatic bit sized(int unsigned depth, int unsigned width, bit single_port,
                               int unsigned words_per_row, int unsigned spares,
                               int unsigned position);
    return DEPTH == depth && WIDTH == width && SINGLE_PORT == single_port
        && WORDS_PER_ROW == words_per_row && SPARES == spares && POSITION == position;
  endfunction

  if (sized(32, 16, 1'b0, 2, 2, 0)) begin : g_32x16
    wkl_gls_collar_32x16 u_netlist (.*);
  end else if (sized(12, 16, 1'b0, 1, 0, 1)) begin : g_12x16
    wkl_gls_collar_12x16 u_netlist (.*);
  end else if (sized(24, 32, 1'b0, 4, 4, 2)) begin : g_24x32
    wkl_gls_collar_24x32 u_netlist (.*);
  end else if (sized(64, 64, 1'b1, 4, 2, 0)) begin : g_64x64
    wkl_gls_collar_64x64 u_netlist (.*);
  end else if (sized(48, 64, 1'b1, 8, 3, 3)) begin : g_48x64
    wkl_gls_collar_48x64 u_netlist (.*);
  end else begin : g_no_netlist
    $error(
        "wkl_mbist_collar: no collar netlist for DEPTH %0d WIDTH %0d SINGLE_PORT %0d WORDS_PER_ROW %0d SPARES %0d POSITION %0d",
        DEPTH,
        WIDTH,
        SINGLE_PORT,
        WORDS_PER_ROW,
        SPARES,
        POSITION
    );
  end

endmodule
