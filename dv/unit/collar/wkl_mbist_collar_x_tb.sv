// Four-state check of wkl_mbist_collar in Icarus: reset from unknown flops, then no X
// on an output through a repair session, functional access, the chain and each reset
module wkl_mbist_collar_x_tb
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 20,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned WORDS_PER_ROW = 4,
    parameter int unsigned SPARES = 4
);

  localparam int AddrWidth = $clog2(DEPTH);
  localparam int SegmentLength = 2 + WIDTH + SPARES * (AddrWidth + 2);
  localparam int SpareBase = 2 + WIDTH;
  localparam int StuckAddress = DEPTH - 3;

  // Every input starts unknown, as the flops do
  logic clk = 1'b0;
  logic rst_core_n;
  logic rst_por_n;
  logic lbist_mem_active;
  mem_cmd_t lbist_mem_cmd;
  logic mem_lbist_fail;
  mem_chain_t lbist_mem_chain;
  logic mem_lbist_chain;
  logic acc_mem_rd_en;
  logic [AddrWidth-1:0] acc_mem_rd_addr;
  logic [WIDTH-1:0] mem_acc_rd_data;
  logic acc_mem_wr_en;
  logic [AddrWidth-1:0] acc_mem_wr_addr;
  logic [WIDTH-1:0] acc_mem_wr_data;
  logic mem_macro_rd_en;
  logic [AddrWidth-1:0] mem_macro_rd_addr;
  logic [WIDTH-1:0] macro_mem_rd_data;
  logic mem_macro_wr_en;
  logic [AddrWidth-1:0] mem_macro_wr_addr;
  logic [WIDTH-1:0] mem_macro_wr_data;

  always #5 clk = !clk;

  wkl_mbist_collar #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .WORDS_PER_ROW(WORDS_PER_ROW),
      .SPARES       (SPARES)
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

  // Macro with known contents and bit 0 of one word stuck at 1. Its read data starts
  // known too, so that an unknown read data output can only come from the collar.
  logic [WIDTH-1:0] macro_words[DEPTH];

  initial begin
    for (int a = 0; a < DEPTH; a++) macro_words[a] = WIDTH'(a);
    macro_mem_rd_data = '0;
  end

  always @(posedge clk) begin
    if (mem_macro_wr_en) macro_words[mem_macro_wr_addr] <= mem_macro_wr_data;
    if (mem_macro_rd_en) begin
      macro_mem_rd_data <= macro_words[mem_macro_rd_addr] |
          WIDTH'(int'(mem_macro_rd_addr) == StuckAddress);
    end
  end

  int errors = 0;
  int unsigned cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_mbist_collar_x_tb: %s (cycle %0d)", message, cycle);
  endtask

  // Outputs after reset, sampled just before every rising edge, which includes the
  // part cycle between a reset release and the first edge
  always @(negedge clk) begin
    cycle++;
    #4;
    if (rst_core_n === 1'b1 && rst_por_n === 1'b1) begin
      if ($isunknown(mem_lbist_fail)) fail("mem_lbist_fail unknown");
      if ($isunknown(mem_lbist_chain)) fail("mem_lbist_chain unknown");
      if ($isunknown({mem_macro_rd_en, mem_macro_wr_en})) fail("macro enable unknown");
      if (mem_macro_rd_en && $isunknown(mem_macro_rd_addr)) fail("macro read address unknown");
      if (mem_macro_wr_en && $isunknown({mem_macro_wr_addr, mem_macro_wr_data})) begin
        fail("macro write unknown");
      end
      if ($isunknown(mem_acc_rd_data)) fail("read data unknown");
    end
  end

  int fail_bits = 0;

  always @(posedge clk) fail_bits += int'(mem_lbist_fail === 1'b1);

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic quiet_inputs();
    lbist_mem_active = 1'b0;
    lbist_mem_cmd = '0;
    lbist_mem_chain = '0;
    acc_mem_rd_en = 1'b0;
    acc_mem_wr_en = 1'b0;
    acc_mem_rd_addr = '0;
    acc_mem_wr_addr = '0;
    acc_mem_wr_data = '0;
  endtask

  task automatic command(input mem_op_e op, input int address, input logic invert,
                         input logic pass2);
    lbist_mem_cmd = '0;
    lbist_mem_cmd.valid = 1'b1;
    lbist_mem_cmd.op = op;
    lbist_mem_cmd.addr = MBIST_ADDR_WIDTH'(address);
    lbist_mem_cmd.invert = invert;
    lbist_mem_cmd.pass2 = pass2;
    @(negedge clk);
    lbist_mem_cmd = '0;
  endtask

  // w0 up, r0 up, w1 up, r1 up, and the fail bits it returned
  task automatic march_pass(input logic pass2, output int fails);
    fail_bits = 0;
    for (int data = 0; data < 2; data++) begin
      for (int a = 0; a < DEPTH; a++) command(MEM_OP_WRITE, a, 1'(data), pass2);
      for (int a = 0; a < DEPTH; a++) command(MEM_OP_READ, a, 1'(data), pass2);
    end
    idle(8);
    fails = fail_bits;
  endtask

  task automatic chain_read(output logic [SegmentLength-1:0] bits);
    lbist_mem_chain = '0;
    lbist_mem_chain.capture = 1'b1;
    @(negedge clk);
    lbist_mem_chain = '0;
    for (int j = SegmentLength - 1; j >= 0; j--) begin
      bits[j] = mem_lbist_chain;
      lbist_mem_chain.shift = 1'b1;
      lbist_mem_chain.data = mem_lbist_chain;
      @(negedge clk);
    end
    lbist_mem_chain = '0;
  endtask

  logic [SegmentLength-1:0] segment;
  logic [WIDTH-1:0] data;
  int fails;

  initial begin
    // Both resets from unknown, with the inputs still unknown
    #2;
    rst_core_n = 1'b0;
    rst_por_n = 1'b0;
    #20;
    quiet_inputs();
    idle(2);
    #2;
    rst_core_n = 1'b1;
    rst_por_n = 1'b1;
    idle(2);

    // Power-on reset clears the repair, the status and the segment
    chain_read(segment);
    if (segment !== '0) fail($sformatf("segment after power-on reset %h", segment));

    // Functional access before any repair
    acc_mem_wr_en = 1'b1;
    acc_mem_wr_addr = AddrWidth'(1);
    acc_mem_wr_data = WIDTH'(16'h5A5A);
    @(negedge clk);
    acc_mem_wr_en = 1'b0;
    acc_mem_rd_en = 1'b1;
    acc_mem_rd_addr = AddrWidth'(1);
    @(negedge clk);
    acc_mem_rd_en = 1'b0;
    if (mem_acc_rd_data !== WIDTH'(16'h5A5A)) fail("functional read before a repair");

    // A repair session: the stuck word fails in pass 1 and again in pass 2
    lbist_mem_active = 1'b1;
    command(MEM_OP_START, 0, 1'b0, 1'b0);
    idle(8);
    march_pass(1'b0, fails);
    if (fails == 0) fail("stuck bit not seen in pass 1");
    command(MEM_OP_PASS2, 0, 1'b0, 1'b0);
    idle(8);
    march_pass(1'b1, fails);
    if (fails != 0) fail("repaired word failed in pass 2");
    fail_bits = 0;
    for (int q = 0; q < int'(MBIST_QUERIES); q++) command(MEM_OP_QUERY, q, 1'b0, 1'b0);
    idle(8);
    if (fail_bits != 1) fail($sformatf("%0d query answers, expected KEPT 0 alone", fail_bits));
    command(MEM_OP_COMMIT, 0, 1'b0, 1'b0);
    idle(8);
    lbist_mem_active = 1'b0;
    idle(2);

    chain_read(segment);
    if (!segment[SpareBase] || segment[SpareBase+2+:AddrWidth] !== AddrWidth'(StuckAddress)) begin
      fail($sformatf("spare 0 not committed at the stuck word, segment %h", segment));
    end

    // Functional write and read of the repaired word go through the spare
    acc_mem_wr_en = 1'b1;
    acc_mem_wr_addr = AddrWidth'(StuckAddress);
    acc_mem_wr_data = '0;
    @(negedge clk);
    acc_mem_wr_en = 1'b0;
    acc_mem_rd_en = 1'b1;
    acc_mem_rd_addr = AddrWidth'(StuckAddress);
    @(negedge clk);
    acc_mem_rd_en = 1'b0;
    if (mem_acc_rd_data !== '0) fail("repaired word not read from the spare");

    // A core reset alone keeps the repair
    #2 rst_core_n = 1'b0;
    idle(2);
    #2 rst_core_n = 1'b1;
    idle(2);
    chain_read(segment);
    if (!segment[SpareBase] || segment[1:0] !== 2'b00) fail("core reset changed the segment");

    // A power-on reset alone clears it
    #2 rst_por_n = 1'b0;
    idle(2);
    #2 rst_por_n = 1'b1;
    idle(2);
    chain_read(segment);
    if (segment !== '0) fail("power-on reset left a segment bit");

    if (errors == 0) $display("PASS wkl_mbist_collar_x_tb");
    else $display("FAIL wkl_mbist_collar_x_tb: %0d errors", errors);
    $finish;
  end

endmodule
