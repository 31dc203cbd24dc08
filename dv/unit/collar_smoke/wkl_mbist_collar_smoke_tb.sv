// Smoke test of wkl_mbist_collar with a behavioural 1R1W macro, at zero register stages
//
// Runs March C- sessions on a clean macro, a stuck bit, a one-read corruption and more
// failing addresses than spares, then checks the functional read of a repaired address,
// the repair-chain segment and what each reset keeps.
module wkl_mbist_collar_smoke_tb
  import wkl_pkg::*;
#(
    parameter int WORDS_PER_ROW = 2,
    parameter bit SINGLE_PORT   = 1'b0
);

  localparam int Depth = 16;
  localparam int Width = 8;
  localparam int WordsPerRow = WORDS_PER_ROW;
  localparam int Spares = 2;
  localparam bit SinglePort = SINGLE_PORT;
  localparam int AddrWidth = $clog2(Depth);
  localparam int SegmentLength = 2 + Width + Spares * (AddrWidth + 2);
  localparam int FailDelay = 3;  // command-stage edge to the fail-bit edge

  `include "wkl_mbist_collar_tb_common.svh"

  // Behavioural macro with a stuck-at-1 bit and a one-read corruption
  logic [Width-1:0] macro_words[Depth];
  int stuck_addr[$];
  int stuck_bit = 0;
  int corrupt_addr = -1;
  int corrupt_reads_left = 0;

  always @(posedge clk) begin
    if (mem_macro_wr_en) begin
      macro_words[mem_macro_wr_addr] <= mem_macro_wr_data;
    end
    if (mem_macro_rd_en) begin
      logic [Width-1:0] word;
      word = macro_words[mem_macro_rd_addr];
      foreach (stuck_addr[index]) begin
        if (stuck_addr[index] == int'(mem_macro_rd_addr)) begin
          word[stuck_bit] = 1'b1;
        end
      end
      if (int'(mem_macro_rd_addr) == corrupt_addr && corrupt_reads_left > 0) begin
        if (corrupt_reads_left == 1) begin
          word = ~word;
        end
        corrupt_reads_left <= corrupt_reads_left - 1;
      end
      macro_mem_rd_data <= word;
    end
  end

  // Fail-bit monitor
  // cmd_at[n] is the command the collar registered on edge n, and the fail bit seen
  // after edge n + FailDelay belongs to it.
  int edge_count = 0;
  mem_cmd_t cmd_at[int];
  int pass_fails[2];
  logic query_answers[int];
  int errors = 0;

  always @(posedge clk) begin
    cmd_at[edge_count] = lbist_mem_active ? lbist_mem_cmd : '0;
    edge_count = edge_count + 1;
  end

  always @(negedge clk) begin
    if (cmd_at.exists(edge_count - 1 - FailDelay)) begin
      mem_cmd_t command;
      command = cmd_at[edge_count-1-FailDelay];
      if (command.valid && command.op == MEM_OP_QUERY) begin
        query_answers[int'(command.addr[3:0])] = mem_lbist_fail;
      end else if (command.valid && command.op == MEM_OP_READ) begin
        if (mem_lbist_fail) begin
          pass_fails[command.pass2]++;
        end
      end else if (mem_lbist_fail) begin
        $display("ERROR fail bit for a command that is not a read or query");
        errors++;
      end
    end
  end


  // March C- over the solid and checkerboard backgrounds, one operation per cycle
  task automatic march_pass(logic pass2);
    march_element_t element;
    int addr;
    for (int background = 0; background < 2; background++) begin
      for (int element_index = 0; element_index < MARCH_C_MINUS_LENGTH; element_index++) begin
        element = MARCH_C_MINUS[element_index];
        for (int step = 0; step < Depth; step++) begin
          addr = element.down ? Depth - 1 - step : step;
          for (int op = 0; op < int'(element.op_count); op++) begin
            send(element.ops[op].write ? MEM_OP_WRITE : MEM_OP_READ, addr, background,
                 element.ops[op].invert, pass2);
          end
        end
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic run_session(logic fresh);
    pass_fails = '{0, 0};
    query_answers.delete();
    @(negedge clk);
    lbist_mem_active <= 1'b1;
    send(fresh ? MEM_OP_START_FRESH : MEM_OP_START, 0, 0, 1'b0, 1'b0);
    march_pass(1'b0);
    if (pass_fails[0] > 0) begin
      send(MEM_OP_PASS2, 0, 0, 1'b0, 1'b0);
      march_pass(1'b1);
    end
    for (int query = 0; query < MBIST_QUERIES; query++) begin
      send(MEM_OP_QUERY, query, 0, 1'b0, 1'b0);
    end
    send(MEM_OP_COMMIT, 0, 0, 1'b0, 1'b0);
    repeat (6) @(posedge clk);
    @(negedge clk);
    lbist_mem_active <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic expect_equal(string what, int seen, int expected);
    if (seen != expected) begin
      $display("ERROR %s: expected %0d, seen %0d", what, expected, seen);
      errors++;
    end
  endtask

  task automatic expect_queries(logic unrepairable, logic [Spares-1:0] kept,
                                logic [Spares-1:0] released);
    expect_equal("UNREPAIRABLE", int'(query_answers[0]), int'(unrepairable));
    for (int spare = 0; spare < Spares; spare++) begin
      expect_equal($sformatf("KEPT %0d", spare), int'(query_answers[1+spare]), int'(kept[spare]));
      expect_equal($sformatf("RELEASED %0d", spare), int'(query_answers[5+spare]),
                   int'(released[spare]));
    end
  endtask

  task automatic functional_write(int addr, logic [Width-1:0] data);
    @(negedge clk);
    acc_mem_wr_en   <= 1'b1;
    acc_mem_wr_addr <= AddrWidth'(addr);
    acc_mem_wr_data <= data;
    @(negedge clk);
    acc_mem_wr_en <= 1'b0;
  endtask

  task automatic functional_read(int addr, output logic [Width-1:0] data);
    @(negedge clk);
    acc_mem_rd_en   <= 1'b1;
    acc_mem_rd_addr <= AddrWidth'(addr);
    @(negedge clk);
    acc_mem_rd_en <= 1'b0;
    data = mem_acc_rd_data;
  endtask

  // Capture and shift out one segment, bit j of the result being out bit j
  task automatic read_segment(output logic [SegmentLength-1:0] bits_out);
    @(negedge clk);
    lbist_mem_chain <= '{capture: 1'b1, update: 1'b0, shift: 1'b0, data: 1'b0};
    @(negedge clk);
    lbist_mem_chain <= '0;
    for (int shift = 0; shift < SegmentLength; shift++) begin
      bits_out[shift] = mem_lbist_chain;
      lbist_mem_chain <= '{capture: 1'b0, update: 1'b0, shift: 1'b1, data: 1'b0};
      @(negedge clk);
    end
    lbist_mem_chain <= '0;
  endtask

  logic [Width-1:0] read_data;
  logic [SegmentLength-1:0] segment_out;
  logic [SegmentLength-1:0] segment;

  initial begin
    repeat (3) @(posedge clk);
    rst_por_n  <= 1'b1;
    rst_core_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Clean macro
    run_session(1'b0);
    expect_equal("clean pass-1 fails", pass_fails[0], 0);
    expect_queries(1'b0, '0, '0);

    // Stuck bit at address 5 takes spare 0 and is confirmed in pass 2
    stuck_addr.push_back(5);
    stuck_bit = 3;
    run_session(1'b0);
    if (pass_fails[0] == 0) begin
      $display("ERROR stuck bit not seen in pass 1");
      errors++;
    end
    expect_equal("stuck pass-2 fails", pass_fails[1], 0);
    expect_queries(1'b0, 2'b01, 2'b00);

    // A repaired read returns the spare word, the neighbour the macro word
    functional_write(5, 8'h00);
    functional_write(4, 8'h5A);
    functional_read(5, read_data);
    expect_equal("repaired read", int'(read_data), 0);
    functional_read(4, read_data);
    expect_equal("plain read", int'(read_data), 'h5A);

    // Segment: spare 0 valid at address 5, spare 1 free, status of the last session
    read_segment(segment_out);
    for (int shift = 0; shift < SegmentLength; shift++) begin
      segment[SegmentLength-1-shift] = segment_out[shift];
    end
    expect_equal("segment FAIL", int'(segment[0]), 1);
    expect_equal("segment UNREPAIRABLE", int'(segment[1]), 0);
    expect_equal("segment first bits", int'(segment[2+:Width]), 'h08);
    expect_equal("segment spare 0", int'(segment[2+Width+:AddrWidth+2]), (5 << 2) | 1);
    expect_equal("segment spare 1 valid", int'(segment[2+Width+AddrWidth+2]), 0);

    // The next session starts from the committed repair and sees no fail
    run_session(1'b0);
    expect_equal("repaired pass-1 fails", pass_fails[0], 0);
    expect_queries(1'b0, '0, '0);

    // A one-read corruption costs no spare
    corrupt_addr = 9;
    corrupt_reads_left = 2;
    run_session(1'b0);
    expect_equal("transient pass-1 fails", pass_fails[0], 1);
    expect_equal("transient pass-2 fails", pass_fails[1], 0);
    expect_queries(1'b0, 2'b00, 2'b10);

    // A core reset alone keeps the committed repair
    rst_core_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_core_n <= 1'b1;
    repeat (2) @(posedge clk);
    functional_write(5, 8'h00);
    functional_read(5, read_data);
    expect_equal("repair after core reset", int'(read_data), 0);

    // Two more failing addresses than the one free spare leave the collar unrepairable
    stuck_addr.push_back(11);
    stuck_addr.push_back(12);
    run_session(1'b0);
    expect_equal("unrepairable pass-2 fails > 0", int'(pass_fails[1] > 0), 1);
    expect_equal("UNREPAIRABLE", int'(query_answers[0]), 1);

    // The power-on reset alone clears the repair
    rst_por_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_por_n <= 1'b1;
    repeat (2) @(posedge clk);
    functional_write(5, 8'h00);
    functional_read(5, read_data);
    expect_equal("stuck read after power-on reset", int'(read_data), 'h08);

    if (errors == 0) begin
      $display("PASS unit_collar_smoke");
    end else begin
      $display("FAIL unit_collar_smoke: %0d errors", errors);
    end
    $finish;
  end

endmodule
