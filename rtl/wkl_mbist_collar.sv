// Memory BIST collar between one macro and the accelerator logic that uses it
//
// While the MBIST-active level is low the collar passes the accelerator's accesses to the
// macro and serves the committed repair from its spare words. While it is high it takes one
// test operation per cycle, forms write and expected data from the background code, compares
// each read in the cycle after the macro returns it and sends back a registered fail bit.
// Pass 1 allocates spares into the pending repair, pass 2 confirms them against the macro
// word, and COMMIT copies a clean result into the committed repair, which together with the
// repair-chain segment is reset by the power-on reset alone. A collar whose power-on reset
// falls inside a session sits out the rest of it and answers that it is unrepairable.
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

  // A collar without spares keeps one slot that never becomes valid, so that no
  // array has zero size.
  localparam int unsigned Slots = (SPARES > 0) ? SPARES : 1;
  localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned RowShift = $clog2(WORDS_PER_ROW);
  localparam int unsigned SegmentLength = 2 + WIDTH + SPARES * (AddrWidth + 2);
  localparam logic [Slots-1:0] SlotExists = (SPARES > 0) ? Slots'((1 << SPARES) - 1) : '0;
  localparam logic [MBIST_ADDR_WIDTH:0] DepthLimit = (MBIST_ADDR_WIDTH + 1)'(DEPTH);

  // Parameter ranges
  if (DEPTH < 2 || DEPTH > MBIST_MAX_DEPTH) begin : g_depth_check
    $error("wkl_mbist_collar: DEPTH %0d is outside 2 to %0d", DEPTH, MBIST_MAX_DEPTH);
  end
  if (WIDTH < 1 || WIDTH > MBIST_MAX_WIDTH) begin : g_width_check
    $error("wkl_mbist_collar: WIDTH %0d is outside 1 to %0d", WIDTH, MBIST_MAX_WIDTH);
  end
  if (SPARES > MBIST_MAX_SPARES) begin : g_spares_check
    $error("wkl_mbist_collar: SPARES %0d is above %0d", SPARES, MBIST_MAX_SPARES);
  end
  if (WORDS_PER_ROW < 1 || WORDS_PER_ROW > MBIST_MAX_WORDS_PER_ROW
      || (1 << RowShift) != WORDS_PER_ROW) begin : g_row_check
    $error(
        "wkl_mbist_collar: WORDS_PER_ROW %0d is not a power of two up to %0d",
        WORDS_PER_ROW,
        MBIST_MAX_WORDS_PER_ROW
    );
  end
  if (POSITION >= MBIST_POSITIONS) begin : g_position_check
    $error("wkl_mbist_collar: POSITION %0d is above %0d", POSITION, MBIST_POSITIONS - 1);
  end

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [WIDTH-1:0] word_t;
  typedef logic [Slots-1:0] slots_t;

  // Repair entry of one spare, laid out as its chain-segment field
  typedef struct packed {
    addr_t addr;
    logic  retired;
    logic  valid;
  } spare_entry_t;

  // Write and expected data of a background, as a function of address and bit
  function automatic word_t background_word(background_e background, mem_addr_t addr, logic invert);
    word_t column_odd;
    word_t word;
    logic  row_odd;
    row_odd = addr[RowShift];
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      column_odd[bit_index] = (WORDS_PER_ROW == 1) ? bit_index[0] : addr[0];
    end
    unique case (background)
      BACKGROUND_SOLID:        word = '0;
      BACKGROUND_CHECKERBOARD: word = column_odd ^ {WIDTH{row_odd}};
      BACKGROUND_ROW_STRIPE:   word = {WIDTH{row_odd}};
      default:                 word = column_odd;
    endcase
    return word ^ {WIDTH{invert}};
  endfunction

  function automatic logic [SlotWidth-1:0] lowest_slot(slots_t slots);
    logic [SlotWidth-1:0] index;
    index = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slots[slot]) begin
        index = SlotWidth'(slot);
      end
    end
    return index;
  endfunction

  // Resets
  // Session state clears with either reset. The committed repair and the chain
  // segment clear with the power-on reset only, so a repair survives every core reset.
  logic session_rst_n;
  assign session_rst_n = rst_core_n && rst_por_n;

  // State
  spare_entry_t [Slots-1:0] committed_q;
  spare_entry_t [Slots-1:0] pending_q;
  slots_t start_valid_q;
  slots_t new_q;
  slots_t confirmed_q;
  logic pass2_mark_q;
  logic fail_seen_q;
  logic unrepairable_q;
  word_t first_bits_q;
  logic [SegmentLength-1:0] chain_q;
  word_t spare_word_q[Slots];

  slots_t kept;
  slots_t released;

  assign kept = new_q & confirmed_q & {Slots{pass2_mark_q}} & SlotExists;
  assign released = new_q & ~confirmed_q & {Slots{pass2_mark_q}} & SlotExists;

  // Command stage
  typedef struct packed {
    mem_op_e     op;
    mem_addr_t   addr;
    background_e background;
    logic        invert;
    logic        pass2;
  } command_t;

  logic active_q;
  logic command_valid_q;
  command_t command_q;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      active_q <= 1'b0;
      command_valid_q <= 1'b0;
    end else begin
      active_q <= lbist_mem_active;
      command_valid_q <= lbist_mem_active && lbist_mem_cmd.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lbist_mem_active && lbist_mem_cmd.valid) begin
      command_q.op <= lbist_mem_cmd.op;
      command_q.addr <= lbist_mem_cmd.addr;
      command_q.background <= lbist_mem_cmd.background;
      command_q.invert <= lbist_mem_cmd.invert;
      command_q.pass2 <= lbist_mem_cmd.pass2;
    end
  end

  // Sitting out after a power-on reset
  // The power-on reset sets lost_q and only a START clears it. A reset inside a session
  // has cleared the repair and cut the march short, so until the next START the collar
  // takes no operation, commits nothing and answers UNREPAIRABLE, rather than inventing
  // fails from words it never wrote or passing with a repair it has lost.
  logic lost_q;
  logic start_seen;

  always_ff @(posedge clk or negedge rst_por_n) begin
    if (!rst_por_n) begin
      lost_q <= 1'b1;
    end else if (start_seen) begin
      lost_q <= 1'b0;
    end
  end

  // Command decode
  logic  in_range;
  logic  taking;
  logic  test_read;
  logic  test_write;
  logic  start_command;
  logic  pass2_command;
  logic  query_command;
  logic  commit_command;
  logic  orphan_command;
  addr_t test_addr;
  word_t test_data;

  assign in_range = {1'b0, command_q.addr} < DepthLimit;
  assign start_seen = command_valid_q
      && (command_q.op == MEM_OP_START || command_q.op == MEM_OP_START_FRESH);
  assign taking = command_valid_q && !lost_q;
  assign test_read = taking && command_q.op == MEM_OP_READ && in_range;
  assign test_write = taking && command_q.op == MEM_OP_WRITE && in_range;
  assign start_command = start_seen;
  assign pass2_command = taking && command_q.op == MEM_OP_PASS2;
  assign query_command = taking && command_q.op == MEM_OP_QUERY;
  assign commit_command = taking && command_q.op == MEM_OP_COMMIT;
  assign orphan_command = command_valid_q && lost_q && !start_seen;
  assign test_addr = command_q.addr[AddrWidth-1:0];
  assign test_data = background_word(command_q.background, command_q.addr, command_q.invert);

  // Access cycle
  // Test operations and functional accesses share the match logic. The applied
  // repair is the committed one in functional mode, the starting one in pass 1 and
  // the pending one in pass 2, so a spare never serves the pass that allocated it.
  logic access_rd_en;
  logic access_wr_en;
  addr_t access_rd_addr;
  addr_t access_wr_addr;
  word_t access_wr_data;
  slots_t apply_valid;
  slots_t match_rd;
  slots_t match_wr;
  logic read_hit;
  logic [SlotWidth-1:0] read_slot;

  assign access_rd_en   = active_q ? test_read : acc_mem_rd_en;
  assign access_wr_en   = active_q ? test_write : acc_mem_wr_en;
  assign access_rd_addr = active_q ? test_addr : acc_mem_rd_addr;
  assign access_wr_addr = active_q ? test_addr : acc_mem_wr_addr;
  assign access_wr_data = active_q ? test_data : acc_mem_wr_data;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (!active_q) begin
        apply_valid[slot] = committed_q[slot].valid;
      end else if (command_q.pass2) begin
        apply_valid[slot] = pending_q[slot].valid;
      end else begin
        apply_valid[slot] = start_valid_q[slot];
      end
      match_rd[slot] = apply_valid[slot] && SlotExists[slot]
          && (active_q ? pending_q[slot].addr : committed_q[slot].addr) == access_rd_addr;
      match_wr[slot] = apply_valid[slot] && SlotExists[slot]
          && (active_q ? pending_q[slot].addr : committed_q[slot].addr) == access_wr_addr;
    end
  end

  assign read_hit = access_rd_en && (match_rd != '0);
  assign read_slot = lowest_slot(match_rd);

  // Macro ports
  // A single-port bank takes its one address from the write address port.
  assign mem_macro_rd_en = access_rd_en;
  assign mem_macro_wr_en = access_wr_en;
  assign mem_macro_wr_addr = (SINGLE_PORT && !access_wr_en) ? access_rd_addr : access_wr_addr;
  assign mem_macro_rd_addr = SINGLE_PORT ? mem_macro_wr_addr : access_rd_addr;
  assign mem_macro_wr_data = access_wr_data;

  // Spare words
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (access_wr_en && match_wr[slot]) begin
        spare_word_q[slot] <= access_wr_data;
      end
    end
  end

  // Read stage
  logic read_hit_q;
  logic [SlotWidth-1:0] read_slot_q;
  word_t spare_read_q;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      read_hit_q <= 1'b0;
    end else begin
      read_hit_q <= read_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (access_rd_en) begin
      read_slot_q  <= read_slot;
      spare_read_q <= spare_word_q[read_slot];
    end
  end

  // The functional read path gains only this multiplexer after the macro
  assign mem_acc_rd_data = read_hit_q ? spare_read_q : macro_mem_rd_data;

  // Query answers
  logic query_answer;
  logic [3:0] query_code;

  assign query_code = command_q.addr[3:0];

  always_comb begin
    query_answer = 1'b0;
    if (query_code == MEM_QUERY_UNREPAIRABLE) begin
      query_answer = unrepairable_q;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      if (query_code == MEM_QUERY_KEPT + 4'(slot)) begin
        query_answer = kept[slot];
      end
      if (query_code == MEM_QUERY_RELEASED + 4'(slot)) begin
        query_answer = released[slot];
      end
    end
  end

  // Test pipeline
  // Stage 2 waits for the macro data, stage 3 holds it for the compare. Only the read
  // and answer bits are reset.
  typedef struct packed {
    logic        pass2;
    mem_addr_t   addr;
    background_e background;
    logic        invert;
  } test_tag_t;

  logic read_2_q;
  logic read_3_q;
  logic answer_2_q;
  logic answer_3_q;
  test_tag_t tag_2_q;
  test_tag_t tag_3_q;
  logic served_3_q;
  logic [SlotWidth-1:0] slot_3_q;
  word_t macro_data_3_q;
  word_t spare_data_3_q;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      read_2_q   <= 1'b0;
      read_3_q   <= 1'b0;
      answer_2_q <= 1'b0;
      answer_3_q <= 1'b0;
    end else begin
      read_2_q   <= test_read;
      read_3_q   <= read_2_q;
      answer_2_q <= query_command && query_answer;
      answer_3_q <= answer_2_q;
    end
  end

  always_ff @(posedge clk) begin
    tag_2_q.pass2 <= command_q.pass2;
    tag_2_q.addr <= command_q.addr;
    tag_2_q.background <= command_q.background;
    tag_2_q.invert <= command_q.invert;
    tag_3_q <= tag_2_q;
    served_3_q <= read_hit_q;
  end

  always_ff @(posedge clk) begin
    if (read_2_q) begin
      slot_3_q <= read_slot_q;
      macro_data_3_q <= macro_mem_rd_data;
      spare_data_3_q <= spare_read_q;
    end
  end

  // Compare
  word_t expected;
  word_t returned;
  word_t difference;
  logic  mismatch;
  logic  macro_mismatch;

  assign expected = background_word(tag_3_q.background, tag_3_q.addr, tag_3_q.invert);
  assign returned = served_3_q ? spare_data_3_q : macro_data_3_q;
  assign difference = returned ^ expected;
  assign mismatch = read_3_q && (difference != '0);
  assign macro_mismatch = (macro_data_3_q ^ expected) != '0;

  // Allocation and confirmation
  // A failing pass-1 read takes the lowest free spare unless a pending spare already
  // holds its address. A read served by a starting spare that is still pending
  // retires that spare when a free one takes the address, and leaves it in service
  // otherwise. A pass-2 read confirms every new spare that holds its address, also
  // one behind a lower-numbered spare that serves the read after a chain update.
  addr_t fail_addr;
  slots_t free_slots;
  slots_t held_slots;
  logic [SlotWidth-1:0] free_slot;
  logic retire_case;
  logic allocate;
  logic retire;
  slots_t confirm_slots;

  assign fail_addr = tag_3_q.addr[AddrWidth-1:0];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      free_slots[slot] = SlotExists[slot] && !pending_q[slot].valid && !pending_q[slot].retired;
      held_slots[slot] = SlotExists[slot] && pending_q[slot].valid
          && pending_q[slot].addr == fail_addr;
    end
  end

  assign free_slot = lowest_slot(free_slots);
  assign retire_case = served_3_q && pending_q[slot_3_q].valid;
  assign allocate = mismatch && !tag_3_q.pass2 && (free_slots != '0)
      && (retire_case || held_slots == '0);
  assign retire = allocate && retire_case;
  assign confirm_slots = (read_3_q && tag_3_q.pass2 && macro_mismatch) ? held_slots & new_q : '0;

  // Fail bit
  logic fail_q;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      fail_q <= 1'b0;
    end else begin
      fail_q <= mismatch || answer_3_q;
    end
  end

  // UNREPAIRABLE answer of a collar that sits out
  // This line runs on the core reset alone and keeps the timing of the answer pipeline,
  // so the answer is given also while the power-on reset is still held.
  logic lost_query_q;
  logic lost_answer_2_q;
  logic lost_answer_3_q;
  logic lost_fail_q;

  always_ff @(posedge clk or negedge rst_core_n) begin
    if (!rst_core_n) begin
      lost_query_q    <= 1'b0;
      lost_answer_2_q <= 1'b0;
      lost_answer_3_q <= 1'b0;
      lost_fail_q     <= 1'b0;
    end else begin
      lost_query_q <= lbist_mem_active && lbist_mem_cmd.valid && lbist_mem_cmd.op == MEM_OP_QUERY
          && lbist_mem_cmd.addr[3:0] == MEM_QUERY_UNREPAIRABLE;
      lost_answer_2_q <= lost_query_q && lost_q;
      lost_answer_3_q <= lost_answer_2_q;
      lost_fail_q <= lost_answer_3_q;
    end
  end

  assign mem_lbist_fail = fail_q || lost_fail_q;

  // Pending repair
  // START loads the pending repair from the committed one (without valid spares for
  // a fresh analysis) and clears the session state. The controller never sends it
  // while a compare is in flight.
  spare_entry_t [Slots-1:0] pending_next;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      spare_entry_t entry;
      entry = pending_q[slot];
      if (start_command) begin
        entry = committed_q[slot];
        entry.valid = committed_q[slot].valid && command_q.op == MEM_OP_START;
      end else begin
        if (allocate && free_slot == SlotWidth'(slot)) begin
          entry.addr  = fail_addr;
          entry.valid = 1'b1;
        end
        if (retire && slot_3_q == SlotWidth'(slot)) begin
          entry.valid   = 1'b0;
          entry.retired = 1'b1;
        end
      end
      pending_next[slot] = entry;
    end
  end

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      pending_q <= '0;
      start_valid_q <= '0;
      new_q <= '0;
      confirmed_q <= '0;
    end else begin
      pending_q <= pending_next;
      if (start_command) begin
        for (int slot = 0; slot < Slots; slot++) begin
          start_valid_q[slot] <= committed_q[slot].valid && command_q.op == MEM_OP_START;
        end
        new_q <= '0;
        confirmed_q <= '0;
      end else begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (allocate && free_slot == SlotWidth'(slot)) begin
            new_q[slot] <= 1'b1;
          end
          if (confirm_slots[slot]) begin
            confirmed_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Session status
  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      pass2_mark_q <= 1'b0;
      fail_seen_q <= 1'b0;
      unrepairable_q <= 1'b0;
      first_bits_q <= '0;
    end else if (start_command) begin
      pass2_mark_q <= 1'b0;
      fail_seen_q <= 1'b0;
      unrepairable_q <= 1'b0;
      first_bits_q <= '0;
    end else begin
      if (pass2_command) begin
        pass2_mark_q <= 1'b1;
      end
      if (mismatch && !fail_seen_q) begin
        fail_seen_q  <= 1'b1;
        first_bits_q <= difference;
      end
      if ((mismatch && tag_3_q.pass2) || orphan_command) begin
        unrepairable_q <= 1'b1;
      end
    end
  end

  // Committed repair
  // COMMIT keeps a new spare only when pass 2 confirmed it. A chain update replaces
  // the whole repair and is never sent during a session.
  spare_entry_t [Slots-1:0] chain_entries;
  spare_entry_t [Slots-1:0] commit_entries;
  logic [SegmentLength-1:0] capture_word;

  if (SPARES > 0) begin : g_spare_fields
    assign chain_entries = chain_q[SegmentLength-1:2+WIDTH];
    assign capture_word  = {committed_q, first_bits_q, unrepairable_q, fail_seen_q};
  end else begin : g_no_spare_fields
    assign chain_entries = '0;
    assign capture_word  = {first_bits_q, unrepairable_q, fail_seen_q};
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      spare_entry_t entry;
      entry = pending_q[slot];
      entry.valid = pending_q[slot].valid && !(new_q[slot] && !kept[slot]);
      commit_entries[slot] = entry;
    end
  end

  always_ff @(posedge clk or negedge rst_por_n) begin
    if (!rst_por_n) begin
      committed_q <= '0;
    end else if (commit_command && !unrepairable_q) begin
      committed_q <= commit_entries;
    end else if (lbist_mem_chain.update) begin
      for (int slot = 0; slot < Slots; slot++) begin
        committed_q[slot] <= chain_entries[slot];
      end
    end
  end

  // Repair-chain segment
  // Bit 0 sits at the chain input end, and the last bit drives the chain output.
  always_ff @(posedge clk or negedge rst_por_n) begin
    if (!rst_por_n) begin
      chain_q <= '0;
    end else if (lbist_mem_chain.capture) begin
      chain_q <= capture_word;
    end else if (lbist_mem_chain.shift) begin
      chain_q <= {chain_q[SegmentLength-2:0], lbist_mem_chain.data};
    end
  end

  assign mem_lbist_chain = chain_q[SegmentLength-1];

endmodule
