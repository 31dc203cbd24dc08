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

  localparam int Depth = DEPTH;
  localparam int Width = WIDTH;
  localparam int WordsPerRow = WORDS_PER_ROW;
  localparam int Spares = SPARES;
  localparam bit SinglePort = 1'b0;
  localparam int AddrWidth = $clog2(Depth);
  localparam int SegmentLength = 2 + Width + Spares * (AddrWidth + 2);
  localparam int SpareBase = 2 + Width;
  localparam int StuckAddress = Depth - 3;

  `include "wkl_mbist_collar_tb_common.svh"

  // Macro with known contents and bit 0 of one word stuck at 1. Its read data starts
  // known too, so that an unknown read data output can only come from the collar.
  logic [Width-1:0] macro_words[Depth];

  initial begin
    for (int a = 0; a < Depth; a++) macro_words[a] = Width'(a);
    macro_mem_rd_data = '0;
  end

  always @(posedge clk) begin
    if (mem_macro_wr_en) macro_words[mem_macro_wr_addr] <= mem_macro_wr_data;
    if (mem_macro_rd_en) begin
      macro_mem_rd_data <= macro_words[mem_macro_rd_addr] |
          Width'(int'(mem_macro_rd_addr) == StuckAddress);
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

  // w0 up, r0 up, w1 up, r1 up, and the fail bits it returned
  task automatic march_pass(input logic pass2, output int fails);
    fail_bits = 0;
    for (int data = 0; data < 2; data++) begin
      for (int a = 0; a < Depth; a++) send(MEM_OP_WRITE, a, 0, 1'(data), pass2);
      for (int a = 0; a < Depth; a++) send(MEM_OP_READ, a, 0, 1'(data), pass2);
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
  logic [Width-1:0] data;
  int fails;

  initial begin
    // Both resets from unknown flops
    idle(3);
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
    acc_mem_wr_data = Width'(16'h5A5A);
    @(negedge clk);
    acc_mem_wr_en = 1'b0;
    acc_mem_rd_en = 1'b1;
    acc_mem_rd_addr = AddrWidth'(1);
    @(negedge clk);
    acc_mem_rd_en = 1'b0;
    if (mem_acc_rd_data !== Width'(16'h5A5A)) fail("functional read before a repair");

    // A repair session: the stuck word fails in pass 1 and again in pass 2
    lbist_mem_active = 1'b1;
    send(MEM_OP_START, 0, 0, 1'b0, 1'b0);
    idle(8);
    march_pass(1'b0, fails);
    if (fails == 0) fail("stuck bit not seen in pass 1");
    send(MEM_OP_PASS2, 0, 0, 1'b0, 1'b0);
    idle(8);
    march_pass(1'b1, fails);
    if (fails != 0) fail("repaired word failed in pass 2");
    fail_bits = 0;
    for (int q = 0; q < int'(MBIST_QUERIES); q++) send(MEM_OP_QUERY, q, 0, 1'b0, 1'b0);
    idle(8);
    if (fail_bits != 1) fail($sformatf("%0d query answers, expected KEPT 0 alone", fail_bits));
    send(MEM_OP_COMMIT, 0, 0, 1'b0, 1'b0);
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
