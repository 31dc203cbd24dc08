// Reference model of wkl_mbist_collar at its ports
//
// We keep the repair state of the interface specification and predict, cycle by cycle,
// the fail bit, the repair-chain output, the functional read data and the macro
// accesses of a test operation. Every command is taken in order at one point, three
// edges after the collar registers it, so a read sees every write sent before it. The
// testbench, the port checker and the formal harness all use this model.
module wkl_mbist_collar_ref
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned WORDS_PER_ROW = 1,
    parameter int unsigned SPARES = MBIST_DEFAULT_SPARES,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned SpareSlots = (SPARES > 0) ? SPARES : 1,
    localparam int unsigned SegmentLength = 2 + WIDTH + SPARES * (AddrWidth + 2)
) (
    input logic clk,
    input logic rst_core_n,
    input logic rst_por_n,
    input logic lbist_mem_active,
    input mem_cmd_t lbist_mem_cmd,
    input mem_chain_t lbist_mem_chain,
    input logic acc_mem_rd_en,
    input logic [AddrWidth-1:0] acc_mem_rd_addr,
    input logic acc_mem_wr_en,
    input logic [AddrWidth-1:0] acc_mem_wr_addr,
    input logic [WIDTH-1:0] acc_mem_wr_data,
    input logic [WIDTH-1:0] macro_mem_rd_data,

    // Fail bit or query answer, valid unless it depends on a spare word never written
    output logic fail_expected,
    output logic fail_known,
    output logic chain_expected,

    // Functional read data: checked when check is set
    output logic rd_check,
    output logic [WIDTH-1:0] rd_expected,

    // Macro port: functional pass-through, or the test operation in the command stage
    output logic test_mode,
    output logic test_wr_en,
    output logic [AddrWidth-1:0] test_wr_addr,
    output logic [WIDTH-1:0] test_wr_data,
    output logic test_rd_needed,
    output logic [AddrWidth-1:0] test_rd_addr,

    // Repair state for the property checks and the testbench
    output logic [SpareSlots-1:0] committed_valid,
    output logic [SpareSlots-1:0] committed_retired,
    output logic [SpareSlots-1:0][AddrWidth-1:0] committed_addr,
    output logic [SpareSlots-1:0] pending_valid,
    output logic [SpareSlots-1:0] pending_retired,
    output logic [SpareSlots-1:0][AddrWidth-1:0] pending_addr,
    output logic [SpareSlots-1:0] starting_valid,
    output logic [SpareSlots-1:0] spare_new,
    output logic [SpareSlots-1:0] spare_confirmed,
    output logic pass2_mark,
    output logic status_fail,
    output logic status_unrepairable,
    output logic [WIDTH-1:0] first_bits,
    output logic starting_duplicate,
    output logic pending_duplicate,
    output logic [SegmentLength-1:0] segment,

    // Events, one cycle each, at the edge that ends the cycle
    output logic read_taken,
    output logic read_failed,
    output logic read_pass2,
    output logic read_from_spare,
    output logic [SpareSlots-1:0] read_served,
    output logic commit_taken,
    output logic update_taken,
    output logic unknown_read
);

  localparam int unsigned SpareIndexWidth = (SpareSlots > 1) ? $clog2(SpareSlots) : 1;
  localparam int unsigned RowShift = $clog2(WORDS_PER_ROW);
  localparam int unsigned SpareBase = 2 + WIDTH;
  localparam int unsigned SpareFieldLength = AddrWidth + 2;

  // Written and expected data
  function automatic logic [WIDTH-1:0] pattern(input background_e background,
                                               input mem_addr_t address, input logic invert);
    logic [WIDTH-1:0] word;
    int unsigned row;
    int unsigned column;
    row = int'(address) >> RowShift;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      column = bit_index * WORDS_PER_ROW + (int'(address) & (WORDS_PER_ROW - 1));
      unique case (background)
        BACKGROUND_SOLID: word[bit_index] = 1'b0;
        BACKGROUND_CHECKERBOARD: word[bit_index] = 1'((row + column) & 1);
        BACKGROUND_ROW_STRIPE: word[bit_index] = 1'(row & 1);
        default: word[bit_index] = 1'(column & 1);
      endcase
    end
    return word ^ {WIDTH{invert}};
  endfunction

  function automatic logic in_range(input mem_addr_t address);
    return 32'(address) < DEPTH;
  endfunction

  // Either reset clears the session state
  logic rst_n;
  assign rst_n = rst_core_n && rst_por_n;

  // From its power-on reset to the next START the collar sits out: it ignores every
  // other command, commits nothing and answers 1 to the UNREPAIRABLE query, also while
  // the power-on reset is held
  logic lost_q;

  // Applied repair of an address: the starting repair in pass 1, pending in pass 2
  function automatic logic [SpareSlots-1:0] applied(input mem_addr_t address, input logic pass2);
    logic [SpareSlots-1:0] hit;
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      hit[k] = (k < SPARES) && in_range(address) &&
          (pass2 ? pending_valid[k] : starting_valid[k]) && (32'(pending_addr[k]) == 32'(address));
    end
    return hit;
  endfunction

  function automatic logic [SpareSlots-1:0] lowest(input logic [SpareSlots-1:0] mask);
    logic [SpareSlots-1:0] one;
    one = '0;
    for (int k = SpareSlots - 1; k >= 0; k--) begin
      if (mask[k]) one = '0;
      if (mask[k]) one[k] = 1'b1;
    end
    return one;
  endfunction

  function automatic logic [SpareIndexWidth-1:0] index_of(input logic [SpareSlots-1:0] one);
    logic [SpareIndexWidth-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < SpareSlots; k++) if (one[k]) index = SpareIndexWidth'(k);
    return index;
  endfunction

  // Command stages
  // Session commands and queries act in the cycle after the collar registers them,
  // test writes reach the spares when they reach the macro, and a read takes the
  // spare word at the same point and compares two cycles later.
  mem_cmd_t stage1_q, stage2_q, stage3_q;
  logic [WIDTH-1:0] data3_q;
  logic active_q;
  logic [SpareSlots-1:0] served2_q, served3_q;
  logic [WIDTH-1:0] spare_data2_q, spare_data3_q;
  logic known2_q, known3_q, answer2_q, answer3_q;

  logic [SpareSlots-1:0][WIDTH-1:0] spare_word_q;
  logic [SpareSlots-1:0] spare_known_q = '0;
  logic [SegmentLength-1:0] segment_q;
  logic out_fail_q, out_known_q;

  // Functional read stage
  logic func_valid_q, func_hit_q, func_known_q;
  logic [WIDTH-1:0] func_word_q;

  // Operation in stage 1
  logic [SpareSlots-1:0] stage1_served, stage1_served_one, stage1_new_held;
  logic stage1_write;

  always_comb begin
    stage1_served = applied(stage1_q.addr, stage1_q.pass2);
    stage1_served_one = lowest(stage1_served);
    stage1_write = stage1_q.valid && !lost_q && stage1_q.op == MEM_OP_WRITE &&
        in_range(stage1_q.addr);
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      stage1_new_held[k] = spare_new[k] && pending_valid[k] &&
          (32'(pending_addr[k]) == 32'(stage1_q.addr));
    end
  end

  // Query answers, from the state when the query is registered
  logic query_answer;
  logic [SpareSlots-1:0] kept, released;

  always_comb begin
    kept = {SpareSlots{pass2_mark}} & spare_new & spare_confirmed;
    released = {SpareSlots{pass2_mark}} & spare_new & ~spare_confirmed;
    query_answer = 1'b0;
    if (stage1_q.addr[3:0] == MEM_QUERY_UNREPAIRABLE) begin
      query_answer = status_unrepairable;
    end
    for (int unsigned k = 0; k < SPARES; k++) begin
      if (32'(stage1_q.addr[3:0]) == 32'(MEM_QUERY_KEPT) + k) query_answer = kept[k];
      if (32'(stage1_q.addr[3:0]) == 32'(MEM_QUERY_RELEASED) + k) query_answer = released[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
      data3_q <= '0;
      served2_q <= '0;
      served3_q <= '0;
      spare_data2_q <= '0;
      spare_data3_q <= '0;
      known2_q <= 1'b0;
      known3_q <= 1'b0;
      answer2_q <= 1'b0;
      answer3_q <= 1'b0;
    end else begin
      active_q <= lbist_mem_active;
      stage1_q <= (lbist_mem_active && lbist_mem_cmd.valid) ? lbist_mem_cmd : '0;
      stage2_q <= lost_q ? '0 : stage1_q;
      stage3_q <= stage2_q;
      data3_q <= macro_mem_rd_data;
      served2_q <= stage1_served_one;
      served3_q <= served2_q;
      spare_data2_q <= spare_word_q[index_of(stage1_served_one)];
      spare_data3_q <= spare_data2_q;
      known2_q <= !(|stage1_served) || spare_known_q[index_of(stage1_served_one)];
      known3_q <= known2_q;
      answer2_q <= query_answer;
      answer3_q <= answer2_q;
    end
  end

  // Read in stage 3
  logic is_read;
  logic [WIDTH-1:0] expected_word, returned_word;
  logic [SpareSlots-1:0] new_held;
  logic served, read_fail;

  always_comb begin
    is_read = stage3_q.valid && stage3_q.op == MEM_OP_READ && in_range(stage3_q.addr);
    expected_word = pattern(stage3_q.background, stage3_q.addr, stage3_q.invert);
    served = |served3_q;
    returned_word = served ? spare_data3_q : data3_q;
    read_fail = is_read && known3_q && (returned_word != expected_word);
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      new_held[k] = spare_new[k] && pending_valid[k] && (32'(pending_addr[k]) == 32'(stage3_q.addr));
    end
  end

  // Pass-1 allocation after a failing read
  logic [SpareSlots-1:0] free_mask, free_one, pending_at_address;
  logic by_starting_spare;

  always_comb begin
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      free_mask[k] = (k < SPARES) && !pending_valid[k] && !pending_retired[k];
      pending_at_address[k] = (k < SPARES) && pending_valid[k] &&
          (32'(pending_addr[k]) == 32'(stage3_q.addr));
    end
    free_one = lowest(free_mask);
    by_starting_spare = served && |(served3_q & pending_valid);
  end

  // Session state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
      pending_retired <= '0;
      pending_addr <= '0;
      starting_valid <= '0;
      spare_new <= '0;
      spare_confirmed <= '0;
      pass2_mark <= 1'b0;
      status_fail <= 1'b0;
      status_unrepairable <= 1'b0;
      first_bits <= '0;
      starting_duplicate <= 1'b0;
      out_fail_q <= 1'b0;
      out_known_q <= 1'b1;
    end else begin
      out_fail_q  <= read_fail || (stage3_q.valid && stage3_q.op == MEM_OP_QUERY && answer3_q);
      out_known_q <= !is_read || known3_q;

      // Read results
      if (read_fail && !status_fail) begin
        status_fail <= 1'b1;
        first_bits  <= returned_word ^ expected_word;
      end
      if (read_fail && stage3_q.pass2) status_unrepairable <= 1'b1;
      if (read_fail && !stage3_q.pass2 && |free_mask) begin
        if (by_starting_spare) begin
          pending_valid <= (pending_valid & ~served3_q) | free_one;
          pending_retired <= pending_retired | served3_q;
          spare_new <= spare_new | free_one;
          for (int unsigned k = 0; k < SpareSlots; k++) begin
            if (free_one[k]) pending_addr[k] <= AddrWidth'(stage3_q.addr);
          end
        end else if (!(|pending_at_address)) begin
          pending_valid <= pending_valid | free_one;
          spare_new <= spare_new | free_one;
          for (int unsigned k = 0; k < SpareSlots; k++) begin
            if (free_one[k]) pending_addr[k] <= AddrWidth'(stage3_q.addr);
          end
        end
      end
      if (is_read && stage3_q.pass2 && (data3_q != expected_word)) begin
        spare_confirmed <= spare_confirmed | new_held;
      end

      // Session commands
      if (stage1_q.valid && stage1_q.op inside {MEM_OP_START, MEM_OP_START_FRESH}) begin
        logic [SpareSlots-1:0] loaded;
        loaded = (stage1_q.op == MEM_OP_START) ? committed_valid : '0;
        pending_valid <= loaded;
        pending_retired <= committed_retired;
        pending_addr <= committed_addr;
        starting_valid <= loaded;
        spare_new <= '0;
        spare_confirmed <= '0;
        pass2_mark <= 1'b0;
        status_fail <= 1'b0;
        status_unrepairable <= 1'b0;
        first_bits <= '0;
        starting_duplicate <= 1'b0;
        for (int unsigned j = 0; j < SpareSlots; j++) begin
          for (int unsigned k = j + 1; k < SpareSlots; k++) begin
            if (loaded[j] && loaded[k] && committed_addr[j] == committed_addr[k]) begin
              starting_duplicate <= 1'b1;
            end
          end
        end
      end
      if (stage1_q.valid && !lost_q && stage1_q.op == MEM_OP_PASS2) pass2_mark <= 1'b1;
      if (stage1_q.valid && lost_q && !(stage1_q.op inside {MEM_OP_START, MEM_OP_START_FRESH})) begin
        status_unrepairable <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_por_n) begin
    if (!rst_por_n) begin
      lost_q <= 1'b1;
    end else if (stage1_q.valid && stage1_q.op inside {MEM_OP_START, MEM_OP_START_FRESH}) begin
      lost_q <= 1'b0;
    end
  end

  // The UNREPAIRABLE answer of a collar that sits out, on the core reset alone
  logic lost_query1_q, lost_answer2_q, lost_answer3_q, lost_out_q;

  always_ff @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      lost_query1_q <= 1'b0;
      lost_answer2_q <= 1'b0;
      lost_answer3_q <= 1'b0;
      lost_out_q <= 1'b0;
    end else begin
      lost_query1_q <= lbist_mem_active && lbist_mem_cmd.valid && lbist_mem_cmd.op == MEM_OP_QUERY &&
          lbist_mem_cmd.addr[3:0] == MEM_QUERY_UNREPAIRABLE;
      lost_answer2_q <= lost_query1_q && lost_q;
      lost_answer3_q <= lost_answer2_q;
      lost_out_q <= lost_answer3_q;
    end
  end

  // Committed repair and chain segment, reset by the power-on reset only
  logic commit_now;
  logic [SpareSlots-1:0] commit_valid;

  always_comb begin
    commit_now   = stage1_q.valid && !lost_q && stage1_q.op == MEM_OP_COMMIT && !status_unrepairable;
    commit_valid = pending_valid & ~(spare_new & ~kept);
  end

  always_ff @(posedge clk or negedge rst_por_n) begin
    if (!rst_por_n) begin
      committed_valid <= '0;
      committed_retired <= '0;
      committed_addr <= '0;
      segment_q <= '0;
    end else begin
      if (commit_now) begin
        committed_valid <= commit_valid;
        committed_retired <= pending_retired;
        committed_addr <= pending_addr;
      end
      if (lbist_mem_chain.capture) begin
        segment_q[0] <= status_fail;
        segment_q[1] <= status_unrepairable;
        segment_q[SpareBase-1:2] <= first_bits;
        for (int unsigned k = 0; k < SPARES; k++) begin
          segment_q[SpareBase+k*SpareFieldLength] <= committed_valid[k];
          segment_q[SpareBase+k*SpareFieldLength+1] <= committed_retired[k];
          segment_q[SpareBase+k*SpareFieldLength+2+:AddrWidth] <= committed_addr[k];
        end
      end else if (lbist_mem_chain.shift) begin
        segment_q <= {segment_q[SegmentLength-2:0], lbist_mem_chain.data};
      end
      if (lbist_mem_chain.update) begin
        for (int unsigned k = 0; k < SPARES; k++) begin
          committed_valid[k] <= segment_q[SpareBase+k*SpareFieldLength];
          committed_retired[k] <= segment_q[SpareBase+k*SpareFieldLength+1];
          committed_addr[k] <= segment_q[SpareBase+k*SpareFieldLength+2+:AddrWidth];
        end
      end
    end
  end

  // Spare words, no reset: written by test writes through the applied repair and by
  // functional writes through the committed repair
  logic [SpareSlots-1:0] func_write_hit, func_read_hit;

  always_comb begin
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      func_write_hit[k] = (k < SPARES) && !active_q && acc_mem_wr_en && committed_valid[k] &&
          committed_addr[k] == acc_mem_wr_addr;
      func_read_hit[k] = (k < SPARES) && committed_valid[k] && committed_addr[k] == acc_mem_rd_addr;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < SpareSlots; k++) begin
      if (stage1_write && stage1_served[k]) begin
        spare_word_q[k]  <= test_wr_data;
        spare_known_q[k] <= 1'b1;
      end else if (func_write_hit[k]) begin
        spare_word_q[k]  <= acc_mem_wr_data;
        spare_known_q[k] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_valid_q <= 1'b0;
      func_hit_q   <= 1'b0;
      func_known_q <= 1'b0;
      func_word_q  <= '0;
    end else begin
      func_valid_q <= !active_q && acc_mem_rd_en;
      func_hit_q   <= |func_read_hit;
      func_word_q  <= spare_word_q[index_of(lowest(func_read_hit))];
      func_known_q <= spare_known_q[index_of(lowest(func_read_hit))];
    end
  end

  // Two valid pending spares at one address
  always_comb begin
    pending_duplicate = 1'b0;
    for (int unsigned j = 0; j < SPARES; j++) begin
      for (int unsigned k = j + 1; k < SPARES; k++) begin
        if (pending_valid[j] && pending_valid[k] && pending_addr[j] == pending_addr[k]) begin
          pending_duplicate = 1'b1;
        end
      end
    end
  end

  // Predictions
  always_comb begin
    fail_expected = out_fail_q || lost_out_q;
    fail_known = out_known_q;
    chain_expected = segment_q[SegmentLength-1];
    rd_check = func_valid_q && !active_q && (!func_hit_q || func_known_q);
    rd_expected = func_hit_q ? func_word_q : macro_mem_rd_data;

    test_mode = active_q;
    test_wr_en = stage1_write;
    test_wr_addr = AddrWidth'(stage1_q.addr);
    test_wr_data = pattern(stage1_q.background, stage1_q.addr, stage1_q.invert);
    test_rd_needed = stage1_q.valid && !lost_q && stage1_q.op == MEM_OP_READ && in_range(stage1_q.addr) &&
        (!(|stage1_served) || (stage1_q.pass2 && |stage1_new_held));
    test_rd_addr = AddrWidth'(stage1_q.addr);

    segment = segment_q;
    read_taken = is_read;
    read_failed = read_fail;
    read_pass2 = stage3_q.pass2;
    read_from_spare = is_read && served;
    read_served = served3_q;
    commit_taken = commit_now;
    update_taken = lbist_mem_chain.update;
    unknown_read = is_read && !known3_q;
  end

endmodule
