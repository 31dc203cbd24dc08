// Unit test for wkl_mbist_collar against its reference model
//
// Directed cases with expected values worked out by hand come first, then random
// sessions: march and random operation streams, stuck bits and one-read corruptions
// in the macro, commits, discards, chain captures, shifts and updates, functional
// traffic, commands with the active level low, and each reset alone. The bound port
// checker compares every output with the model in every cycle.
module wkl_mbist_collar_tb
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned WIDTH = 8,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned WORDS_PER_ROW = 1,
    parameter int unsigned SPARES = 2,
    parameter int unsigned SEED = 1,
    parameter int unsigned SESSIONS = 200,
    parameter bit TRACE = 1'b0,
    // 1 runs only the case of a new spare that shares its address with an older one
    parameter bit SHARED_ADDRESS_CASE = 1'b0
);

  localparam int HalfPeriod = 5;
  localparam int AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SpareSlots = (SPARES > 0) ? SPARES : 1;
  localparam int SegmentLength = 2 + WIDTH + SPARES * (AddrWidth + 2);
  localparam int SpareBase = 2 + WIDTH;
  localparam int SessionGap = 8;  // last read or write to a session command, as the controller spaces them
  localparam int ChainGap = 8;
  localparam int DrainCycles = 6;
  localparam int HotAddresses = 6;
  localparam int FullMarchDepth = 80;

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
  logic [WIDTH-1:0] mem_acc_rd_data;
  logic acc_mem_wr_en = 1'b0;
  logic [AddrWidth-1:0] acc_mem_wr_addr = '0;
  logic [WIDTH-1:0] acc_mem_wr_data = '0;
  logic mem_macro_rd_en;
  logic [AddrWidth-1:0] mem_macro_rd_addr;
  logic [WIDTH-1:0] macro_mem_rd_data;
  logic mem_macro_wr_en;
  logic [AddrWidth-1:0] mem_macro_wr_addr;
  logic [WIDTH-1:0] mem_macro_wr_data;
  logic [WIDTH-1:0] corrupt_mask = '0;

  always #(HalfPeriod) clk = ~clk;

  wkl_mbist_collar #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .SINGLE_PORT  (SINGLE_PORT),
      .WORDS_PER_ROW(WORDS_PER_ROW),
      .SPARES       (SPARES),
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

  wkl_mbist_macro_model #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .SINGLE_PORT(SINGLE_PORT)
  ) u_macro (
      .clk         (clk),
      .rd_en       (mem_macro_rd_en),
      .rd_addr     (mem_macro_rd_addr),
      .rd_data     (macro_mem_rd_data),
      .wr_en       (mem_macro_wr_en),
      .wr_addr     (mem_macro_wr_addr),
      .wr_data     (mem_macro_wr_data),
      .corrupt_mask(corrupt_mask)
  );

  int errors;
  int unsigned now;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_mbist_collar_tb: %s (cycle %0d)", message, now);
  endtask

  task automatic expect_true(input logic condition, input string message);
    if (!condition) fail(message);
  endtask

  // Random numbers
  int unsigned seed_state;

  function automatic int unsigned random_word();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random_word() % limit;
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [63:0] value;
    value = {random_word(), random_word()};
    return value[WIDTH-1:0];
  endfunction

  // Model state, read from the bound checker
  `define MODEL dut.u_port_checker

  function automatic logic model_pending_valid(input int k);
    return `MODEL.pending_valid[k];
  endfunction

  function automatic logic model_pending_retired(input int k);
    return `MODEL.pending_retired[k];
  endfunction

  // Cycle driver
  // Inputs are set between negative edges. Commands, chain controls and functional
  // accesses last one cycle unless set again.
  int unsigned last_rw;
  int unsigned last_command;
  int unsigned last_chain;
  logic [WIDTH-1:0] corruption[int unsigned];

  task automatic step();
    corrupt_mask = corruption.exists(now) ? corruption[now] : '0;
    if (TRACE) begin
      $display(
          "%0d: rst %b%b active %b cmd %h chain %b rd %b %0d wr %b %0d | fail %b model %b%b | %b %b %p %b %b %b %p | corrupt %h macro %h %b %0d",
          now, rst_core_n, rst_por_n, lbist_mem_active, lbist_mem_cmd, lbist_mem_chain,
          acc_mem_rd_en, acc_mem_rd_addr, acc_mem_wr_en, acc_mem_wr_addr, mem_lbist_fail,
          `MODEL.fail_expected, `MODEL.fail_known, `MODEL.committed_valid, `MODEL.pending_valid,
          `MODEL.pending_addr, `MODEL.starting_valid, `MODEL.spare_new, `MODEL.spare_confirmed,
          `MODEL.u_model.spare_word_q, corrupt_mask, macro_mem_rd_data, mem_macro_rd_en,
          mem_macro_rd_addr);
    end
    @(negedge clk);
    now++;
    lbist_mem_cmd   = '0;
    lbist_mem_chain = '0;
    acc_mem_rd_en   = 1'b0;
    acc_mem_wr_en   = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic wait_quiet(input int unsigned since, input int gap);
    while (now < since + gap) step();
  endtask

  // Commands
  task automatic command(input mem_op_e op, input mem_addr_t address = '0,
                         input background_e background = BACKGROUND_SOLID,
                         input logic invert = 1'b0, input logic pass2 = 1'b0,
                         input logic [WIDTH-1:0] corrupt = '0);
    if (op != MEM_OP_READ && op != MEM_OP_WRITE) wait_quiet(last_rw, SessionGap);
    wait_quiet(last_chain, 4);
    if (corrupt != '0) corruption[now+2] = corrupt;
    lbist_mem_cmd.valid = 1'b1;
    lbist_mem_cmd.op = op;
    lbist_mem_cmd.addr = address;
    lbist_mem_cmd.background = background;
    lbist_mem_cmd.invert = invert;
    lbist_mem_cmd.pass2 = pass2;
    if (op == MEM_OP_READ || op == MEM_OP_WRITE) last_rw = now;
    last_command = now;
    step();
  endtask

  task automatic read_op(input int address, input logic invert, input logic pass2 = 1'b0,
                         input background_e background = BACKGROUND_SOLID,
                         input logic [WIDTH-1:0] corrupt = '0);
    command(MEM_OP_READ, mem_addr_t'(address), background, invert, pass2, corrupt);
  endtask

  task automatic write_op(input int address, input logic invert, input logic pass2 = 1'b0,
                          input background_e background = BACKGROUND_SOLID);
    command(MEM_OP_WRITE, mem_addr_t'(address), background, invert, pass2);
  endtask

  // Raises the active level with the start command, as the controller does
  task automatic begin_session(input logic fresh = 1'b0);
    wait_quiet(last_chain, ChainGap);
    lbist_mem_active = 1'b1;
    command(fresh ? MEM_OP_START_FRESH : MEM_OP_START);
  endtask

  task automatic end_session(input logic commit);
    command(commit ? MEM_OP_COMMIT : MEM_OP_DISCARD);
    idle(DrainCycles);
    lbist_mem_active = 1'b0;
    step();
  endtask

  // Query answers, returned as a vector in query order. Query q leaves in cycle
  // first + q and its answer is on the fail bit from cycle first + q + 4.
  task automatic query_all(output logic [MBIST_QUERIES-1:0] answers);
    wait_quiet(last_rw, SessionGap);
    wait_quiet(last_chain, 4);
    for (int i = 0; i < MBIST_QUERIES + MBIST_COLLAR_LATENCY; i++) begin
      if (i >= MBIST_COLLAR_LATENCY) answers[i-MBIST_COLLAR_LATENCY] = mem_lbist_fail;
      if (i < MBIST_QUERIES) begin
        lbist_mem_cmd.valid = 1'b1;
        lbist_mem_cmd.op = MEM_OP_QUERY;
        lbist_mem_cmd.addr = mem_addr_t'(i);
        last_command = now;
      end
      step();
    end
  endtask

  // Repair chain
  task automatic chain_pulse(input logic capture, input logic update);
    wait_quiet(last_command, ChainGap);
    wait_quiet(last_chain, 1);
    lbist_mem_chain.capture = capture;
    lbist_mem_chain.update = update;
    last_chain = now;
    step();
  endtask

  // Captures and shifts the whole segment out, refilling it with the same bits
  task automatic chain_read(output logic [SegmentLength-1:0] bits);
    chain_pulse(1'b1, 1'b0);
    for (int j = 0; j < SegmentLength; j++) begin
      bits[SegmentLength-1-j] = mem_lbist_chain;
      lbist_mem_chain.shift = 1'b1;
      lbist_mem_chain.data = mem_lbist_chain;
      last_chain = now;
      step();
    end
  endtask

  task automatic chain_write(input logic [SegmentLength-1:0] bits, input logic update);
    wait_quiet(last_command, ChainGap);
    for (int j = SegmentLength - 1; j >= 0; j--) begin
      lbist_mem_chain.shift = 1'b1;
      lbist_mem_chain.data = bits[j];
      last_chain = now;
      step();
    end
    if (update) chain_pulse(1'b0, 1'b1);
  endtask

  // Segment fields
  function automatic logic [SegmentLength-1:0] segment_of(
      input logic [SpareSlots-1:0] valid, input logic [SpareSlots-1:0] retired,
      input logic [SpareSlots-1:0][AddrWidth-1:0] address);
    logic [SegmentLength-1:0] bits;
    bits = '0;
    for (int k = 0; k < SPARES; k++) begin
      bits[SpareBase+k*(AddrWidth+2)] = valid[k];
      bits[SpareBase+k*(AddrWidth+2)+1] = retired[k];
      bits[SpareBase+k*(AddrWidth+2)+2+:AddrWidth] = address[k];
    end
    return bits;
  endfunction

  function automatic logic seg_valid(input logic [SegmentLength-1:0] bits, input int k);
    if (k >= SPARES) return 1'b0;
    return bits[SpareBase+k*(AddrWidth+2)];
  endfunction

  function automatic logic seg_retired(input logic [SegmentLength-1:0] bits, input int k);
    if (k >= SPARES) return 1'b0;
    return bits[SpareBase+k*(AddrWidth+2)+1];
  endfunction

  function automatic int seg_addr(input logic [SegmentLength-1:0] bits, input int k);
    if (k >= SPARES) return -1;
    return int'(bits[SpareBase+k*(AddrWidth+2)+2+:AddrWidth]);
  endfunction

  // Functional access
  task automatic func_write(input int address, input logic [WIDTH-1:0] data);
    acc_mem_wr_en   = 1'b1;
    acc_mem_wr_addr = AddrWidth'(address);
    acc_mem_wr_data = data;
    step();
  endtask

  task automatic func_read(input int address, output logic [WIDTH-1:0] data);
    acc_mem_rd_en   = 1'b1;
    acc_mem_rd_addr = AddrWidth'(address);
    step();
    data = mem_acc_rd_data;
  endtask

  // Resets, asserted and released away from the clock edge
  task automatic pulse_reset(input logic core, input logic por, input int cycles);
    #2;
    if (core) rst_core_n = 1'b0;
    if (por) rst_por_n = 1'b0;
    if (core) lbist_mem_active = 1'b0;
    idle(cycles);
    #2;
    rst_core_n = 1'b1;
    rst_por_n  = 1'b1;
    step();
  endtask

  // A march over addresses 0 to DEPTH - 1: w0 up, then r0 up
  task automatic simple_pass(input logic pass2, input int corrupt_address = -1,
                             input logic [WIDTH-1:0] corrupt = '0);
    for (int a = 0; a < DEPTH; a++) write_op(a, 1'b0, pass2);
    for (int a = 0; a < DEPTH; a++)
      read_op(a, 1'b0, pass2, BACKGROUND_SOLID, a == corrupt_address ? corrupt : '0);
  endtask

  // Pass 1, pass 2 when pass 1 failed, the queries and the end of the session
  task automatic simple_session(
      input logic fresh, input logic commit, output logic [MBIST_QUERIES-1:0] answers,
      input int corrupt_address = -1, input logic [WIDTH-1:0] corrupt = '0);
    logic saw_fail;
    begin_session(fresh);
    simple_pass(1'b0, corrupt_address, corrupt);
    wait_quiet(last_rw, SessionGap);
    saw_fail = `MODEL.status_fail;
    if (saw_fail) begin
      command(MEM_OP_PASS2);
      simple_pass(1'b1);
    end
    query_all(answers);
    end_session(commit);
  endtask

  function automatic logic kept(input logic [MBIST_QUERIES-1:0] answers, input int k);
    return answers[int'(MEM_QUERY_KEPT)+k];
  endfunction

  function automatic logic released(input logic [MBIST_QUERIES-1:0] answers, input int k);
    return answers[int'(MEM_QUERY_RELEASED)+k];
  endfunction

  // Directed cases
  localparam logic [WIDTH-1:0] LowBit = WIDTH'(1);

  int address_a, address_b, address_c;

  task automatic directed_cases();
    logic [MBIST_QUERIES-1:0] answers;
    logic [SegmentLength-1:0] bits;
    logic [WIDTH-1:0] data;
    logic [SpareSlots-1:0] none_valid, none_retired;
    logic [SpareSlots-1:0][AddrWidth-1:0] zero_addr;

    none_valid = '0;
    none_retired = '0;
    zero_addr = '0;
    address_a = DEPTH - 1;
    address_b = DEPTH / 2;
    address_c = 1;

    // Clean pass: no fail, nothing kept, committed repair stays empty
    simple_session(1'b0, 1'b1, answers);
    expect_true(answers == '0, "clean session answered a query");
    chain_read(bits);
    expect_true(bits == '0, $sformatf("segment after a clean session %h", bits));

    // Stuck bit: allocated in pass 1, confirmed in pass 2, kept and committed
    u_macro.set_stuck(address_a, LowBit, LowBit);
    simple_session(1'b0, 1'b1, answers);
    if (SPARES > 0) begin
      expect_true(!answers[MEM_QUERY_UNREPAIRABLE], "stuck bit left the collar unrepairable");
      expect_true(kept(answers, 0) && !released(answers, 0), "stuck bit not kept in spare 0");
      chain_read(bits);
      expect_true(bits[0] && !bits[1] && bits[SpareBase-1:2] == LowBit,
                  "FAIL or first failing bits after a stuck bit");
      expect_true(seg_valid(bits, 0) && !seg_retired(bits, 0) && seg_addr(bits, 0) == address_a,
                  "spare 0 not committed at the stuck address");
      // Functional access to the repaired address is served by the spare
      data = random_data() | LowBit;
      func_write(address_a, data & ~LowBit);
      func_read(address_a, data);
      expect_true(data[0] == 1'b0, "functional read of a repaired address came from the macro");
      // The next session runs clean with the repair applied
      simple_session(1'b0, 1'b1, answers);
      expect_true(answers == '0, "session over a committed repair answered a query");
      expect_true(`MODEL.committed_valid[0], "committed repair lost by a clean session");
    end else begin
      expect_true(answers[MEM_QUERY_UNREPAIRABLE], "collar without spares not unrepairable");
    end

    // A stuck bit at address 0, whose pass-2 write comes in the cycle after PASS2
    if (SPARES > 0) begin
      pulse_reset(1'b0, 1'b1, 2);
      u_macro.clear_faults();
      u_macro.set_stuck(0, LowBit, LowBit);
      simple_session(1'b0, 1'b1, answers);
      expect_true(!answers[MEM_QUERY_UNREPAIRABLE] && kept(answers, 0),
                  "stuck bit at address 0 not repaired when pass 2 follows PASS2 at once");
      pulse_reset(1'b0, 1'b1, 2);
    end

    // One-read corruption: allocated, released as transient, nothing committed
    u_macro.clear_faults();
    if (SPARES > 1) begin
      simple_session(1'b1, 1'b1, answers, address_b, LowBit << (WIDTH - 1));
      expect_true(!answers[MEM_QUERY_UNREPAIRABLE] && released(answers, 0) && !kept(answers, 0),
                  "one-read corruption not released from spare 0");
      chain_read(bits);
      expect_true(!seg_valid(bits, 0) && !seg_valid(bits, 1),
                  "fresh session with a transient left a spare valid");
    end

    // A failing spare of the starting repair with a free spare: retired and replaced
    if (SPARES > 1) begin
      chain_write(segment_of(SpareSlots'(1), none_retired, {SpareSlots{AddrWidth'(address_c)}}),
                  1'b1);
      u_macro.set_stuck(address_c, LowBit, LowBit);
      begin_session();
      write_op(address_c, 1'b0);
      read_op(address_c, 1'b1);  // spare 0 holds 0 and fails
      wait_quiet(last_rw, SessionGap);
      expect_true(model_pending_retired(0) && model_pending_valid(1), "failing spare not replaced");
      command(MEM_OP_PASS2);
      write_op(address_c, 1'b0, 1'b1);
      read_op(address_c, 1'b0, 1'b1);
      query_all(answers);
      expect_true(!answers[MEM_QUERY_UNREPAIRABLE] && kept(answers, 1),
                  "replacement spare not kept");
      end_session(1'b1);
      chain_read(bits);
      expect_true(!seg_valid(bits, 0) && seg_retired(bits, 0) && seg_valid(bits, 1) && seg_addr(
                  bits, 1) == address_c, "retired spare or its replacement not committed");

      // The retired spare stays retired through a fresh analysis
      simple_session(1'b1, 1'b1, answers);
      chain_read(bits);
      expect_true(seg_retired(bits, 0) && !seg_valid(bits, 0),
                  "fresh analysis brought a retired spare back");
      expect_true(seg_valid(bits, 1) && seg_addr(bits, 1) == address_c,
                  "fresh analysis did not repair the stuck address with the next free spare");
    end

    // A failing spare with no free spare stays in service and pass 2 decides
    if (SPARES > 0) begin
      pulse_reset(1'b0, 1'b1, 2);
      chain_write(segment_of({SpareSlots{1'b1}}, none_retired, {SpareSlots{AddrWidth'(address_c)}}),
                  1'b1);
      begin_session();
      write_op(address_c, 1'b0);
      read_op(address_c, 1'b1);
      wait_quiet(last_rw, SessionGap);
      expect_true(model_pending_valid(0) && !model_pending_retired(0),
                  "failing spare retired with no free spare");
      command(MEM_OP_PASS2);
      write_op(address_c, 1'b0, 1'b1);
      read_op(address_c, 1'b0, 1'b1);
      query_all(answers);
      expect_true(!answers[MEM_QUERY_UNREPAIRABLE], "spare kept in service failed pass 2");
      end_session(1'b1);
    end

    // More failing addresses than spares: unrepairable, nothing committed
    u_macro.clear_faults();
    pulse_reset(1'b0, 1'b1, 2);
    for (int a = 0; a <= SPARES && a < DEPTH; a++) u_macro.set_stuck(a, LowBit, LowBit);
    simple_session(1'b0, 1'b1, answers);
    expect_true(answers[MEM_QUERY_UNREPAIRABLE],
                "more failing addresses than spares not unrepairable");
    chain_read(bits);
    expect_true(bits[1] && seg_valid(bits, 0) == 1'b0, "unrepairable collar committed a spare");
    u_macro.clear_faults();

    // A discard and an active level that falls alone commit nothing
    if (SPARES > 0) begin
      u_macro.set_stuck(address_a, LowBit, LowBit);
      simple_session(1'b0, 1'b0, answers);
      expect_true(kept(answers, 0) && `MODEL.committed_valid == '0, "discard committed a spare");
      begin_session();
      simple_pass(1'b0);
      command(MEM_OP_PASS2);
      simple_pass(1'b1);
      idle(DrainCycles);
      lbist_mem_active = 1'b0;
      step();
      chain_read(bits);
      expect_true(!seg_valid(bits, 0), "active level falling without a commit committed a spare");
      u_macro.clear_faults();
    end

    // Two spares at one address: the lower-numbered serves the read and both take the write
    if (SPARES > 1) begin
      logic [WIDTH-1:0] word0, word1;
      word0 = random_data();
      word1 = ~word0;
      pulse_reset(1'b0, 1'b1, 2);
      chain_write(segment_of(SpareSlots'(1), none_retired, {SpareSlots{AddrWidth'(address_b)}}),
                  1'b1);
      func_write(address_b, word0);
      chain_write(segment_of(SpareSlots'(2), none_retired, {SpareSlots{AddrWidth'(address_b)}}),
                  1'b1);
      func_write(address_b, word1);
      chain_write(segment_of(SpareSlots'(3), none_retired, {SpareSlots{AddrWidth'(address_b)}}),
                  1'b1);
      func_read(address_b, data);
      expect_true(data == word0, "two spares at one address: spare 0 did not serve the read");
      func_write(address_b, word1);
      chain_write(segment_of(SpareSlots'(1), none_retired, {SpareSlots{AddrWidth'(address_b)}}),
                  1'b1);
      func_read(address_b, data);
      expect_true(data == word1, "two spares at one address: spare 0 missed the write");
      pulse_reset(1'b0, 1'b1, 2);
    end

    // Commands with the active level low change nothing
    begin
      logic [SegmentLength-1:0] segment_before;
      chain_read(segment_before);
      for (int n = 0; n < 40; n++) begin
        lbist_mem_cmd = '{
            valid: 1'b1,
            op: mem_op_e'(random_below(8)),
            addr: mem_addr_t'(random_below(DEPTH)),
            background: background_e'(random_below(4)),
            invert: 1'(random_below(2)),
            pass2: 1'(random_below(2))
        };
        step();
        expect_true(!mem_macro_wr_en, "command with the active level low wrote the macro");
      end
      idle(DrainCycles);
      chain_read(bits);
      expect_true(bits == segment_before, "command with the active level low changed the segment");
    end

    // Core reset alone in mid-session keeps the committed repair and the segment
    if (SPARES > 0) begin
      u_macro.set_stuck(address_a, LowBit, LowBit);
      simple_session(1'b0, 1'b1, answers);
      chain_pulse(1'b1, 1'b0);
      begin_session();
      write_op(0, 1'b0);
      read_op(0, 1'b1);
      pulse_reset(1'b1, 1'b0, 3);
      expect_true(`MODEL.committed_valid[0], "core reset cleared the committed repair");
      data = random_data();
      func_write(address_a, data);
      func_read(address_a, data);
      chain_read(bits);
      expect_true(seg_valid(bits, 0) && seg_addr(bits, 0) == address_a,
                  "core reset lost the committed spare");
      expect_true(bits[1:0] == 2'b00, "core reset kept the session status");

      // Power-on reset alone in pass 1 clears the repair, and the collar sits out the rest
      // of the session: no macro access and no fail bit, only UNREPAIRABLE answered and
      // nothing committed. Its segment shows UNREPAIRABLE without FAIL.
      begin_session();
      for (int a = 0; a < DEPTH; a++) write_op(a, 1'b0);
      pulse_reset(1'b0, 1'b1, 2);
      for (int a = 0; a < DEPTH; a++) begin
        read_op(a, 1'b0);
        expect_true(!mem_macro_rd_en && !mem_macro_wr_en,
                    "collar reset in a session accessed the macro");
      end
      wait_quiet(last_rw, SessionGap);
      command(MEM_OP_PASS2);
      simple_pass(1'b1);
      query_all(answers);
      expect_true(answers == MBIST_QUERIES'(1) << MEM_QUERY_UNREPAIRABLE,
                  $sformatf("collar reset in a session answered %b", answers));
      end_session(1'b1);
      chain_read(bits);
      expect_true(!bits[0] && bits[1] && !seg_valid(bits, 0),
                  "segment after a power-on reset in a session");

      // A power-on reset still held at the queries gives the same answers
      begin_session();
      simple_pass(1'b0);
      #2;
      rst_por_n = 1'b0;
      query_all(answers);
      expect_true(answers == MBIST_QUERIES'(1) << MEM_QUERY_UNREPAIRABLE,
                  $sformatf("collar in power-on reset answered %b", answers));
      end_session(1'b1);
      #2;
      rst_por_n = 1'b1;
      step();
      chain_read(bits);
      expect_true(bits == '0, "commit or status of a collar in power-on reset");

      // The next session repairs the stuck address again
      simple_session(1'b0, 1'b1, answers);
      chain_read(bits);
      expect_true(seg_valid(bits, 0) && seg_addr(bits, 0) == address_a,
                  "session after a power-on reset did not repair the stuck address");
      u_macro.clear_faults();
    end
  endtask

  // Random sessions
  int hot[HotAddresses];
  int unsigned sessions_with_pass2, retirements, releases, keeps, unrepairable_sessions;
  int unsigned spare_reads, functional_spare_reads, transients, commits, updates;

  // Coverage of the model's events
  logic [SpareSlots-1:0] retired_before;

  always @(posedge clk) begin
    if (rst_core_n && rst_por_n) begin
      if (`MODEL.read_from_spare) spare_reads++;
      if ((`MODEL.pending_retired & ~retired_before) != '0) retirements++;
      if (`MODEL.commit_taken) commits++;
      if (`MODEL.update_taken) updates++;
      if (`MODEL.unknown_read) fail("the model met a read of a spare word never written");
      retired_before <= `MODEL.pending_retired;
    end
  end

  function automatic int random_address();
    int choice;
    choice = int'(random_below(20));
    if (choice == 0) return DEPTH + int'(random_below(MBIST_MAX_DEPTH - DEPTH));
    if (choice < 4) return int'(random_below(DEPTH));
    return hot[random_below(HotAddresses)];
  endfunction

  typedef struct {
    logic write;
    int address;
    background_e background;
    logic invert;
  } operation_t;

  operation_t stream[$];

  // A random march table over the whole depth, or random operations on a few addresses.
  // The march reads what its last write left, as a real algorithm does, so it fails only
  // on the macro's faults. The random operations read the value last written to the
  // address most of the time and anything otherwise.
  logic [1:0] written_background[int];
  logic written_invert[int];

  task automatic make_stream();
    stream.delete();
    if (DEPTH <= FullMarchDepth && random_below(2) == 0) begin
      int elements;
      logic [3:0] backgrounds;
      elements = 1 + int'(random_below(4));
      backgrounds = 4'(random_below(16));
      if (backgrounds == 0) backgrounds = 4'b0001;
      for (int b = 0; b < 4; b++) begin
        logic data;
        if (!backgrounds[b]) continue;
        data = 1'b0;
        for (int e = 0; e < elements; e++) begin
          int   ops;
          logic down;
          logic [5:0] writes, values;
          logic start_data;
          ops = 1 + int'(random_below(4));
          down = 1'(random_below(2));
          writes = 6'(random_word());
          values = 6'(random_word());
          if (e == 0) writes = '1;
          start_data = data;
          for (int n = 0; n < DEPTH; n++) begin
            data = start_data;
            for (int i = 0; i < ops; i++) begin
              if (writes[i]) data = values[i];
              stream.push_back('{writes[i], down ? DEPTH - 1 - n : n, background_e'(b), data});
            end
          end
        end
      end
    end else begin
      int count;
      count = 20 + int'(random_below(50));
      for (int n = 0; n < count; n++) begin
        operation_t operation;
        operation = '{
            1'(random_below(2)),
            random_address(),
            background_e'(random_below(4)),
            1'(random_below(2))
        };
        if (!operation.write && written_invert.exists(
                operation.address
            ) && random_below(
                4
            ) != 0) begin
          operation.background = background_e'(written_background[operation.address]);
          operation.invert = written_invert[operation.address];
        end
        if (operation.write) begin
          written_background[operation.address] = operation.background;
          written_invert[operation.address] = operation.invert;
        end
        stream.push_back(operation);
      end
    end
  endtask

  task automatic run_stream(input logic pass2);
    foreach (stream[n]) begin
      if (random_below(40) == 0) idle(1 + int'(random_below(3)));
      // Functional traffic with the active level high must be ignored
      if (random_below(25) == 0) begin
        if (random_below(2) == 0 || SINGLE_PORT) begin
          acc_mem_wr_en   = 1'b1;
          acc_mem_wr_addr = AddrWidth'(random_below(DEPTH));
          acc_mem_wr_data = random_data();
        end else begin
          acc_mem_rd_en   = 1'b1;
          acc_mem_rd_addr = AddrWidth'(random_below(DEPTH));
        end
      end
      if (stream[n].write) begin
        write_op(stream[n].address, stream[n].invert, pass2, stream[n].background);
      end else begin
        logic [WIDTH-1:0] corrupt;
        corrupt = (random_below(120) == 0) ? (random_data() | LowBit) : '0;
        if (corrupt != '0) transients++;
        read_op(stream[n].address, stream[n].invert, pass2, stream[n].background, corrupt);
      end
    end
  endtask

  task automatic random_faults();
    u_macro.clear_faults();
    for (int h = 0; h < HotAddresses; h++) begin
      if (random_below(4) == 0) u_macro.set_stuck(hot[h], random_data() | LowBit, random_data());
    end
  endtask

  task automatic random_functional();
    int count;
    logic [WIDTH-1:0] data;
    count = 4 + int'(random_below(20));
    for (int n = 0; n < count; n++) begin
      int address;
      address = (SPARES > 0 && random_below(2) == 0) ?
          int'(`MODEL.committed_addr[random_below(SpareSlots)]) : int'(random_below(DEPTH));
      if (address >= DEPTH) address = 0;
      if (random_below(2) == 0) begin
        func_write(address, random_data());
      end else begin
        if (SPARES > 0 && |(`MODEL.committed_valid)) functional_spare_reads++;
        func_read(address, data);
      end
      if (random_below(4) == 0) idle(1);
    end
  endtask

  task automatic random_update();
    logic [SpareSlots-1:0] valid, retired;
    logic [SpareSlots-1:0][AddrWidth-1:0] address;
    for (int k = 0; k < SpareSlots; k++) begin
      valid[k]   = 1'(random_below(2));
      retired[k] = random_below(5) == 0;
      address[k] = AddrWidth'(hot[random_below(HotAddresses)]);
    end
    chain_write(segment_of(valid, retired, address), 1'b1);
  endtask

  task automatic random_session();
    logic [MBIST_QUERIES-1:0] answers;
    int ending;
    logic fresh;
    logic [SegmentLength-1:0] bits;
    logic core_reset_mid;

    fresh = random_below(5) == 0;
    core_reset_mid = random_below(25) == 0;
    if (random_below(3) == 0) random_faults();
    make_stream();
    begin_session(fresh);
    run_stream(1'b0);
    if (core_reset_mid) begin
      pulse_reset(1'b1, 1'b0, 1 + int'(random_below(3)));
      return;
    end
    wait_quiet(last_rw, SessionGap);
    if (`MODEL.status_fail || random_below(10) == 0) begin
      sessions_with_pass2++;
      command(MEM_OP_PASS2);
      if (random_below(6) == 0) make_stream();
      run_stream(1'b1);
    end
    if (random_below(10) == 0) begin
      chain_read(bits);
    end
    if (random_below(8) != 0) begin
      query_all(answers);
      if (answers[MEM_QUERY_UNREPAIRABLE]) unrepairable_sessions++;
      for (int k = 0; k < SPARES; k++) begin
        if (kept(answers, k)) keeps++;
        if (released(answers, k)) releases++;
      end
    end
    ending = int'(random_below(20));
    if (ending < 14) begin
      end_session(1'b1);
    end else if (ending < 17) begin
      end_session(1'b0);
    end else begin
      idle(DrainCycles);
      lbist_mem_active = 1'b0;
      step();
    end
  endtask

  task automatic between_sessions();
    logic [SegmentLength-1:0] bits;
    if (random_below(2) == 0) random_functional();
    if (random_below(2) == 0) chain_read(bits);
    if (random_below(10) == 0) random_update();
    if (random_below(20) == 0) pulse_reset(1'b0, 1'b1, 1 + int'(random_below(2)));
    if (random_below(20) == 0) pulse_reset(1'b1, 1'b0, 1 + int'(random_below(2)));
    if (random_below(10) == 0) begin
      for (int n = 0; n < 8; n++) begin
        lbist_mem_cmd = '{
            valid: 1'b1,
            op: mem_op_e'(random_below(8)),
            addr: mem_addr_t'(random_address()),
            background: background_e'(random_below(4)),
            invert: 1'(random_below(2)),
            pass2: 1'(random_below(2))
        };
        step();
      end
      idle(DrainCycles);
    end
  endtask

  // Spare words have no reset, so every spare is written once through a repair before
  // the model can predict a read of it
  task automatic initialize();
    logic [SpareSlots-1:0][AddrWidth-1:0] address;
    logic [SpareSlots-1:0] none;
    none = '0;
    u_macro.fill(random_data());
    pulse_reset(1'b1, 1'b1, 3);
    for (int k = 0; k < SpareSlots; k++) address[k] = AddrWidth'(k % DEPTH);
    for (int k = 0; k < SPARES; k++) begin
      logic [SpareSlots-1:0] one;
      one = '0;
      one[k] = 1'b1;
      chain_write(segment_of(one, none, address), 1'b1);
      func_write(k % DEPTH, random_data());
    end
    pulse_reset(1'b0, 1'b1, 2);
  endtask

  // Spares 0 and 1 both hold address_b from a chain update, spare 0 fails in pass 1 and
  // spare 3 takes the address. In pass 2 spare 1 serves the reads, and the macro word
  // behind new spare 3 fails, so spare 3 is kept. The random sessions reach this case
  // only rarely.
  task automatic shared_address_case();
    logic [MBIST_QUERIES-1:0] answers;
    logic [SpareSlots-1:0] none_retired;
    none_retired = '0;
    address_b = DEPTH / 2;
    u_macro.set_stuck(address_b, LowBit, LowBit);
    chain_write(segment_of(SpareSlots'(7), none_retired, {SpareSlots{AddrWidth'(address_b)}}),
                1'b1);
    begin_session();
    write_op(address_b, 1'b0);
    read_op(address_b, 1'b1);
    wait_quiet(last_rw, SessionGap);
    command(MEM_OP_PASS2);
    write_op(address_b, 1'b0, 1'b1);
    read_op(address_b, 1'b0, 1'b1);
    query_all(answers);
    expect_true(!answers[MEM_QUERY_UNREPAIRABLE] && kept(answers, 3),
                "new spare 3 behind spare 1 not kept");
    end_session(1'b1);
  endtask

  initial begin
    errors = 0;
    now = 0;
    last_rw = 0;
    last_command = 0;
    last_chain = 0;
    seed_state = SEED * 32'h9E3779B9 + 32'h1234567;
    retired_before = '0;
    for (int h = 0; h < HotAddresses; h++) hot[h] = int'(random_below(DEPTH));

    @(negedge clk);
    initialize();
    if (SHARED_ADDRESS_CASE) begin
      shared_address_case();
      $display("%s wkl_mbist_collar_tb: shared-address case", errors == 0 ? "PASS" : "FAIL");
      $finish;
    end
    directed_cases();

    for (int s = 0; s < SESSIONS; s++) begin
      random_session();
      between_sessions();
    end

    // The random part must reach the repair rules it is meant to check
    if (SPARES > 0) begin
      expect_true(keeps > 0, "no spare kept in the random sessions");
      expect_true(releases > 0, "no spare released in the random sessions");
      expect_true(spare_reads > 0, "no test read served by a spare");
      expect_true(functional_spare_reads > 0, "no functional read with a repair in place");
    end
    if (SPARES > 1) expect_true(retirements > 0, "no spare retired in the random sessions");
    expect_true(unrepairable_sessions > 0, "no unrepairable session in the random sessions");
    expect_true(commits > 0 && updates > 0, "no commit or no chain update");
    expect_true(u_macro.conflicts == 0, "single-port macro saw a read and a write in one cycle");

    $display(
        "collar DEPTH %0d WIDTH %0d SINGLE_PORT %0d WORDS_PER_ROW %0d SPARES %0d: %0d sessions, %0d with pass 2,",
        DEPTH, WIDTH, SINGLE_PORT, WORDS_PER_ROW, SPARES, SESSIONS, sessions_with_pass2);
    $display(
        "  %0d kept, %0d released, %0d retirements, %0d unrepairable, %0d spare reads, %0d transients, %0d commits, %0d updates",
        keeps, releases, retirements, unrepairable_sessions, spare_reads, transients, commits,
        updates);
    if (errors == 0) $display("PASS wkl_mbist_collar_tb");
    else $display("FAIL wkl_mbist_collar_tb: %0d errors", errors);
    $finish;
  end

  // Time-out
  initial begin
    #(HalfPeriod * 2 * 4000000);
    $display("FAIL wkl_mbist_collar_tb: time-out");
    $finish;
  end

endmodule
