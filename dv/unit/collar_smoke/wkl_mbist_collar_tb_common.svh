// Signals, collar instance, clock, background data and command driver shared by the
// collar smoke tests and the collar's Icarus check. The including module defines Depth,
// Width, WordsPerRow, Spares, SinglePort and AddrWidth.

  logic clk = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_por_n = 1'b0;
  logic lbist_mem_active = 1'b0;
  mem_cmd_t lbist_mem_cmd = '0;
  logic mem_lbist_fail;
  mem_chain_t lbist_mem_chain = '0;
  logic mem_lbist_chain;
  logic acc_mem_rd_en = 1'b0;
  logic [AddrWidth-1:0] acc_mem_rd_addr = '0;
  logic [Width-1:0] mem_acc_rd_data;
  logic acc_mem_wr_en = 1'b0;
  logic [AddrWidth-1:0] acc_mem_wr_addr = '0;
  logic [Width-1:0] acc_mem_wr_data = '0;
  logic mem_macro_rd_en;
  logic [AddrWidth-1:0] mem_macro_rd_addr;
  logic [Width-1:0] macro_mem_rd_data;
  logic mem_macro_wr_en;
  logic [AddrWidth-1:0] mem_macro_wr_addr;
  logic [Width-1:0] mem_macro_wr_data;

  wkl_mbist_collar #(
      .DEPTH        (Depth),
      .WIDTH        (Width),
      .WORDS_PER_ROW(WordsPerRow),
      .SINGLE_PORT  (SinglePort),
      .SPARES       (Spares),
      .POSITION     (3)
  ) dut (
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

  always #5 clk = !clk;

  // Background data, from the specification's functions
  function automatic logic [Width-1:0] background_data(int background, int addr, logic invert);
    logic [Width-1:0] word;
    int row;
    int column;
    row = addr / WordsPerRow;
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      column = bit_index * WordsPerRow + addr % WordsPerRow;
      case (background)
        0: word[bit_index] = 1'b0;
        1: word[bit_index] = 1'((row + column) % 2);
        2: word[bit_index] = 1'(row % 2);
        default: word[bit_index] = 1'(column % 2);
      endcase
    end
    return word ^ {Width{invert}};
  endfunction

  // Field by field, since Icarus does not read an assignment pattern of a struct
  task automatic send(mem_op_e op, int addr, int background, logic invert, logic pass2);
    mem_cmd_t command;
    command.valid = 1'b1;
    command.op = op;
    command.addr = MBIST_ADDR_WIDTH'(addr);
    command.background = background_e'(background);
    command.invert = invert;
    command.pass2 = pass2;
    @(negedge clk);
    lbist_mem_cmd <= command;
    @(posedge clk);
    #1 lbist_mem_cmd <= '0;
  endtask
