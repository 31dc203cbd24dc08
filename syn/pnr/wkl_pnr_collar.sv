// Synthesis and layout unit: the memory collar at its largest size

module wkl_pnr_collar
  import wkl_pkg::*;
#(
    localparam int unsigned Depth = MBIST_MAX_DEPTH,
    localparam int unsigned Width = MBIST_MAX_WIDTH,
    localparam int unsigned AddrWidth = MBIST_ADDR_WIDTH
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
    output logic       [    Width-1:0] mem_acc_rd_data,
    input  logic                       acc_mem_wr_en,
    input  logic       [AddrWidth-1:0] acc_mem_wr_addr,
    input  logic       [    Width-1:0] acc_mem_wr_data,
    output logic                       mem_macro_rd_en,
    output logic       [AddrWidth-1:0] mem_macro_rd_addr,
    input  logic       [    Width-1:0] macro_mem_rd_data,
    output logic                       mem_macro_wr_en,
    output logic       [AddrWidth-1:0] mem_macro_wr_addr,
    output logic       [    Width-1:0] mem_macro_wr_data
);

  wkl_mbist_collar #(
      .DEPTH        (Depth),
      .WIDTH        (Width),
      .SINGLE_PORT  (1'b0),
      .WORDS_PER_ROW(MBIST_MAX_WORDS_PER_ROW),
      .SPARES       (MBIST_MAX_SPARES),
      .POSITION     (MBIST_POSITIONS - 1)
  ) u_collar (
      .clk              (clk),
      .rst_core_n       (rst_core_n),
      .rst_por_n        (rst_por_n),
      .lbist_mem_active (lbist_mem_active),
      .lbist_mem_cmd    (lbist_mem_cmd),
      .mem_lbist_fail   (mem_lbist_fail),
      .lbist_mem_chain  (lbist_mem_chain),
      .mem_lbist_chain  (mem_lbist_chain),
      .acc_mem_rd_en    (acc_mem_rd_en),
      .acc_mem_rd_addr  (acc_mem_rd_addr),
      .mem_acc_rd_data  (mem_acc_rd_data),
      .acc_mem_wr_en    (acc_mem_wr_en),
      .acc_mem_wr_addr  (acc_mem_wr_addr),
      .acc_mem_wr_data  (acc_mem_wr_data),
      .mem_macro_rd_en  (mem_macro_rd_en),
      .mem_macro_rd_addr(mem_macro_rd_addr),
      .macro_mem_rd_data(macro_mem_rd_data),
      .mem_macro_wr_en  (mem_macro_wr_en),
      .mem_macro_wr_addr(mem_macro_wr_addr),
      .mem_macro_wr_data(mem_macro_wr_data)
  );

endmodule
