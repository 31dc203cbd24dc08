// Unit test for wkl_tap and wkl_tap_cdc with a register-file model
//
// A TAP driver issues register accesses and polls their outcome while TCK drifts
// against the core clock. TRST, Test-Logic-Reset and core resets land at random times
// around each access. Every served request is logged by the register-file model, and
// each access is then checked against the outcome rules of the interface specification:
// executed at most once, never invented, and with a status that the resets allow.
module wkl_tap_cdc_tb
  import wkl_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned ACCESSES = 1500,
    parameter bit ACK_RESET_SWEEP = 1'b0
);

  localparam int CoreHalfPeriod = 1042;
  localparam int TckHalfNominal = 10000;
  localparam int TckHalfMin = 8000;
  localparam int TckHalfMax = 12500;
  localparam int TckPeriodMax = 2 * TckHalfMax;
  localparam int PollLimit = 400;
  localparam int SnapshotAgeLimit = 8;
  localparam int StatusStepCycles = 8;
  localparam int RegWords = 1 << (REG_ADDR_WIDTH - 2);
  localparam logic [REG_DATA_WIDTH-1:0] ResetPattern = 32'h5A5A_0000;
  localparam logic [REG_DATA_WIDTH-1:0] RegIdCode = TAP_IDCODE_DEFAULT;
  localparam int unsigned StatusValueWidth = $bits(tap_core_status_t);
  localparam int unsigned StatusFieldLow = 32;
  // Margin around a TCK edge within which a reset may land on either side of it
  localparam int EdgeMargin = 200;

  localparam logic [1:0] OpNone = 2'd0;
  localparam logic [1:0] OpRead = 2'd1;
  localparam logic [1:0] OpWrite = 2'd2;

  // Clocks and resets start known without an edge at time zero
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic clk_core = 1'b0;
  logic rst_core_n = 1'b1;
  logic rst_n;
  tap_access_t tap_cdc_access;
  logic tap_cdc_reset;
  tap_result_t cdc_tap_result;
  tap_status_t cdc_tap_status;
  reg_req_t cdc_regs_req;
  reg_rsp_t regs_cdc_rsp;
  tap_core_status_t regs_cdc_status;

  wkl_reset_sync u_core_reset_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  wkl_tap u_tap (
      .tck           (tck),
      .trst_n        (trst_n),
      .tms           (tms),
      .tdi           (tdi),
      .tdo           (tdo),
      .tdo_en        (tdo_en),
      .tap_cdc_access(tap_cdc_access),
      .tap_cdc_reset (tap_cdc_reset),
      .cdc_tap_result(cdc_tap_result),
      .cdc_tap_status(cdc_tap_status)
  );

  wkl_tap_cdc u_tap_cdc (
      .tck                  (tck),
      .trst_n               (trst_n),
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .rst_n                (rst_n),
      .tap_cdc_access       (tap_cdc_access),
      .tap_cdc_reset        (tap_cdc_reset),
      .cdc_tap_result       (cdc_tap_result),
      .cdc_tap_status       (cdc_tap_status),
      .cdc_regs_req         (cdc_regs_req),
      .regs_cdc_rsp         (regs_cdc_rsp),
      .regs_cdc_status      (regs_cdc_status),
      .regs_cdc_mbist_status('0)
  );

  int errors;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_tap_cdc: %s at %0t", message, $time);
  endfunction

  // Clocks
  // TCK takes a random walk in its half period, so its phase against the core clock
  // sweeps every offset.
  int tck_half;

  initial begin
    forever #(CoreHalfPeriod) clk_core = ~clk_core;
  end

  initial begin
    tck_half = TckHalfNominal;
    forever begin
      #(tck_half) tck = 1'b1;
      #(tck_half) tck = 1'b0;
      tck_half += int'($urandom_range(80)) - 40;
      if (tck_half < TckHalfMin) tck_half = TckHalfMin;
      if (tck_half > TckHalfMax) tck_half = TckHalfMax;
    end
  end

  // Register-file model
  // Addresses with both top bits set fail. The model serves a waiting request on a
  // random share of cycles, with occasional long stalls, as an APB master would.
  typedef struct {
    logic write;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [REG_DATA_WIDTH-1:0] data;
    logic [REG_DATA_WIDTH-1:0] rdata;
    logic error;
    time at;
  } served_t;

  logic [REG_DATA_WIDTH-1:0] registers[RegWords];
  served_t served_log[$];
  logic serve_enable_q;
  int stall_cycles;
  // Held low by the rounds that pick the cycle in which a request is served
  logic serve_gate;

  function automatic logic address_fails(input logic [REG_ADDR_WIDTH-1:0] addr);
    return &addr[REG_ADDR_WIDTH-1-:2];
  endfunction

  function automatic logic [REG_DATA_WIDTH-1:0] reset_value(input int word);
    return ResetPattern | REG_DATA_WIDTH'(word);
  endfunction

  assign regs_cdc_rsp.ready = cdc_regs_req.valid && serve_enable_q && serve_gate && rst_n;
  assign regs_cdc_rsp.error = address_fails(cdc_regs_req.addr);
  assign regs_cdc_rsp.rdata = (address_fails(
      cdc_regs_req.addr
  ) || cdc_regs_req.write) ? '0 : registers[cdc_regs_req.addr[REG_ADDR_WIDTH-1:2]];

  always @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      for (int word = 0; word < RegWords; word++) registers[word] = reset_value(word);
      serve_enable_q <= 1'b0;
    end else begin
      if (regs_cdc_rsp.ready) begin
        served_log.push_back('{cdc_regs_req.write, cdc_regs_req.addr, cdc_regs_req.wdata,
                             regs_cdc_rsp.rdata, regs_cdc_rsp.error, $time});
        if (cdc_regs_req.write && !regs_cdc_rsp.error)
          registers[cdc_regs_req.addr[REG_ADDR_WIDTH-1:2]] = cdc_regs_req.wdata;
      end
      if (stall_cycles > 0) begin
        stall_cycles--;
        serve_enable_q <= 1'b0;
      end else begin
        serve_enable_q <= $urandom_range(3) != 0;
      end
    end
  end

  // Core status
  // A counter stands for the core status, so a captured value tells its age.
  int unsigned status_count;
  int status_divider;

  always @(posedge clk_core or negedge rst_n) begin
    if (!rst_n) begin
      status_divider = 0;
    end else begin
      status_divider++;
      if (status_divider == StatusStepCycles) begin
        status_divider = 0;
        status_count++;
      end
    end
  end

  assign regs_cdc_status = rst_n ? tap_core_status_t'(status_count[StatusValueWidth-1:0]) : '0;

  // Reset history
  time core_reset_start[$];
  time core_reset_end[$];
  time tap_reset_at[$];
  int tap_resets;

  always @(negedge rst_core_n) core_reset_start.push_back($time);
  always @(posedge rst_core_n)
    if (core_reset_end.size() < core_reset_start.size())
      core_reset_end.push_back($time);
  always @(negedge trst_n) begin
    tap_reset_at.push_back($time);
    tap_resets++;
  end

  function automatic logic core_reset_between(input time first, input time last);
    for (int i = 0; i < core_reset_start.size(); i++) begin
      if (core_reset_start[i] <= last && (i >= core_reset_end.size() || core_reset_end[i] >= first))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic trst_between(input time first, input time last);
    foreach (tap_reset_at[i]) if (tap_reset_at[i] >= first && tap_reset_at[i] <= last) return 1'b1;
    return 1'b0;
  endfunction

  // Resets around an access
  task automatic pulse_trst(input int delay, input int width);
    #(delay) trst_n = 1'b0;
    #(width) trst_n = 1'b1;
  endtask

  task automatic pulse_core_reset(input int delay, input int width);
    #(delay) rst_core_n = 1'b0;
    #(width) rst_core_n = 1'b1;
  endtask

  // TAP driver
  // TMS and TDI change on the falling edge and TDO is read at the rising edge.
  time last_rise;
  time capture_at;
  time update_at;
  int unsigned capture_count;
  // Resets that the next Update-DR edge starts, delays from that edge, negative for none
  int trst_delay;
  int trst_delay_taken;
  int trst_width;
  int core_delay;
  int core_width;
  logic [TAP_IR_WIDTH-1:0] ir_loaded;
  int ir_loaded_resets;

  task automatic step(input logic tms_value, input logic tdi_value, output logic tdo_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
    last_rise = $time;
  endtask

  task automatic move(input logic tms_value);
    logic unused;
    step(tms_value, 1'b0, unused);
  endtask

  task automatic reset_by_tms();
    repeat (5) move(1'b1);
    move(1'b0);
  endtask

  task automatic scan_ir(input logic [TAP_IR_WIDTH-1:0] code, output logic [TAP_IR_WIDTH-1:0] out);
    logic bit_out;
    move(1'b1);
    move(1'b1);
    move(1'b0);
    move(1'b0);
    for (int i = 0; i < TAP_IR_WIDTH; i++) begin
      step(i == TAP_IR_WIDTH - 1, code[i], bit_out);
      out[i] = bit_out;
    end
    move(1'b1);
    move(1'b0);
  endtask

  // Shift a data register from Run-Test/Idle and back, with an optional pause
  task automatic scan_dr(input logic [TAP_REG_ACCESS_WIDTH-1:0] in, input int length,
                         input logic pause, output logic [TAP_REG_ACCESS_WIDTH-1:0] out);
    logic bit_out;
    out = '0;
    move(1'b1);
    move(1'b0);
    move(1'b0);
    capture_at = last_rise;
    capture_count = status_count;
    for (int i = 0; i < length; i++) begin
      step(i == length - 1, in[i], bit_out);
      out[i] = bit_out;
    end
    if (pause) begin
      move(1'b0);
      repeat ($urandom_range(3)) move(1'b0);
      move(1'b1);
    end
    move(1'b1);
    move(1'b0);
    update_at = last_rise;
    trst_delay_taken = trst_delay;
    if (trst_delay >= 0) begin
      fork
        automatic int delay = trst_delay;
        automatic int width = trst_width;
        pulse_trst(delay, width);
      join_none
    end
    if (core_delay >= 0) begin
      fork
        automatic int delay = core_delay;
        automatic int width = core_width;
        pulse_core_reset(delay, width);
      join_none
    end
    trst_delay = -1;
    core_delay = -1;
  endtask

  // Load REG_ACCESS after any TAP reset, checking the captured IR pattern
  task automatic select(input logic [TAP_IR_WIDTH-1:0] code);
    logic [TAP_IR_WIDTH-1:0] captured;
    int resets_before;
    do begin
      resets_before = tap_resets;
      reset_by_tms();
      scan_ir(code, captured);
      if (tap_resets == resets_before && captured != TAP_IR_CAPTURE)
        fail($sformatf("Capture-IR gave %b", captured));
    end while (tap_resets != resets_before || !trst_n);
    ir_loaded = code;
    ir_loaded_resets = tap_resets;
  endtask

  // Access bookkeeping
  typedef struct {
    logic write;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [REG_DATA_WIDTH-1:0] data;
    time issued;  // TCK edge that hands the access to the crossing
    logic maybe;  // a reset landed so close to that edge that it may not be issued
    int expected;  // executions the resets allow, -1 for zero or one
  } access_t;

  int executed_count;
  int outcome_count[tap_status_e];
  int ignored_count;
  int snapshot_count;
  logic [REG_DATA_WIDTH-1:0] next_data;

  // Poll REG_ACCESS until the outcome is final, reselecting after TAP resets
  task automatic poll(output tap_status_e status, output logic [REG_DATA_WIDTH-1:0] rdata,
                      output time read_at);
    logic [TAP_REG_ACCESS_WIDTH-1:0] out;
    int resets_before;
    for (int attempt = 0; attempt < PollLimit; attempt++) begin
      if (tap_resets != ir_loaded_resets || ir_loaded != TAP_IR_REG_ACCESS || !trst_n) begin
        wait (trst_n);
        select(TAP_IR_REG_ACCESS);
      end
      resets_before = tap_resets;
      scan_dr({OpNone, REG_ADDR_WIDTH'(0), REG_DATA_WIDTH'(0)}, TAP_REG_ACCESS_WIDTH, 1'b0, out);
      if (tap_resets != resets_before) continue;
      status  = tap_status_e'(out[StatusFieldLow+:3]);
      rdata   = out[REG_DATA_WIDTH-1:0];
      read_at = capture_at;
      if (out[TAP_REG_ACCESS_WIDTH-1:StatusFieldLow+3] != '0) fail("REG_ACCESS upper bits set");
      if (status != TAP_STATUS_PENDING && rdata != '0 && status != TAP_STATUS_OK)
        fail($sformatf("rdata %h with status %s", rdata, status.name()));
      if (status == TAP_STATUS_PENDING && rdata != '0) fail("rdata while pending");
      if (status != TAP_STATUS_PENDING) return;
    end
    fail("access still pending after the poll limit");
    status  = TAP_STATUS_PENDING;
    rdata   = '0;
    read_at = $time;
  endtask

  // Served entries of one access since the log was last drained
  function automatic int executions(input access_t access, output served_t entry);
    int count = 0;
    foreach (served_log[i]) begin
      if (served_log[i].write == access.write && served_log[i].addr == access.addr
          && (!access.write || served_log[i].data == access.data)) begin
        count++;
        entry = served_log[i];
        if (served_log[i].at < access.issued) fail("access served before it was issued");
      end
    end
    return count;
  endfunction

  // Check one round of one or two accesses against the outcome rules
  task automatic check_round(input access_t accesses[$], input tap_status_e status,
                             input logic [REG_DATA_WIDTH-1:0] rdata, input time read_at);
    int counts[$];
    served_t entries[$];
    served_t entry;
    int matched = 0;
    int last;
    logic tap_reset;
    logic core_reset;
    time window_start;

    foreach (accesses[i]) begin
      counts.push_back(executions(accesses[i], entry));
      entries.push_back(entry);
      matched += counts[i];
      if (counts[i] > 1) fail($sformatf("access %0d of round executed %0d times", i, counts[i]));
      if (accesses[i].expected >= 0 && counts[i] != accesses[i].expected)
        fail($sformatf(
             "access %0d of round executed %0d times, expected %0d",
             i,
             counts[i],
             accesses[i].expected
             ));
    end
    if (matched != served_log.size())
      fail($sformatf("%0d served requests that no access issued", served_log.size() - matched));
    executed_count += matched;

    // The outcome belongs to the last access that was taken
    last = 0;
    foreach (accesses[i]) if (counts[i] != 0) last = i;
    if (accesses.size() > 1 && counts[1] == 0) ignored_count++;
    window_start = accesses[0].issued - SnapshotAgeLimit * TckPeriodMax;
    tap_reset = trst_between(accesses[0].issued - time'(TckPeriodMax), read_at) ||
        accesses[0].maybe;
    core_reset = core_reset_between(window_start, read_at);
    outcome_count[status]++;

    unique case (status)
      TAP_STATUS_OK, TAP_STATUS_ERROR: begin
        if (tap_reset) fail($sformatf("status %s after a TAP reset", status.name()));
        if (counts[last] != 1)
          fail($sformatf("status %s, executed %0d times", status.name(), counts[last]));
        else begin
          if ((status == TAP_STATUS_ERROR) != entries[last].error)
            fail($sformatf(
                 "status %s for a request the model served with error %b",
                 status.name(),
                 entries[last].error
                 ));
          if (rdata != (status == TAP_STATUS_OK ? entries[last].rdata : '0))
            fail($sformatf("rdata %h, model %h", rdata, entries[last].rdata));
        end
      end
      TAP_STATUS_DISCARDED: begin
        if (!tap_reset) fail("DISCARDED without a TAP reset");
        if (counts[last] != 1) fail($sformatf("DISCARDED, executed %0d times", counts[last]));
      end
      TAP_STATUS_CORE_RESET: begin
        if (!core_reset) fail("CORE_RESET without a core reset");
      end
      TAP_STATUS_NONE: begin
        if (!tap_reset) fail("NONE without a TAP reset");
      end
      default: fail($sformatf("final status %0d", status));
    endcase
    served_log.delete();
  endtask

  // STATUS register: the core field must come from the last 8 TCK periods
  task automatic check_status_register();
    logic [TAP_REG_ACCESS_WIDTH-1:0] out;
    tap_status_t captured;
    int unsigned newest;
    int unsigned age;
    int resets_before;
    time oldest;
    select(TAP_IR_STATUS);
    resets_before = tap_resets;
    scan_dr('0, TAP_STATUS_WIDTH, 1'b0, out);
    newest = capture_count;
    if (tap_resets != resets_before) return;
    captured = tap_status_t'(out[TAP_STATUS_WIDTH-1:0]);
    if (captured.zero != '0) fail("STATUS upper bits set");
    oldest = capture_at - SnapshotAgeLimit * TckPeriodMax;
    if (!core_reset_between(oldest, capture_at)) begin
      snapshot_count++;
      if (captured.core_reset) fail("STATUS.CORE_RESET set with the core running");
      age = (newest - int'(captured.core)) & ((1 << StatusValueWidth) - 1);
      if (age > SnapshotAgeLimit * 2 * tck_half / (2 * CoreHalfPeriod * StatusStepCycles) + 1)
        fail($sformatf("STATUS snapshot %0d steps old", age));
    end
  endtask

  // One round: an access, perhaps a second one straight after it, and the resets of
  // its scenario
  typedef enum int {
    PLAIN,
    TRST_AFTER,
    TLR_AFTER,
    CORE_AFTER,
    CORE_AROUND,
    BOTH_AFTER,
    BACK_TO_BACK,
    AFTER_CORE_RESET,
    AFTER_TRST
  } scenario_e;

  function automatic access_t random_access();
    access_t access;
    access.write = 1'($urandom_range(1));
    access.addr  = REG_ADDR_WIDTH'($urandom_range(RegWords - 1) << 2);
    if ($urandom_range(7) == 0) access.addr[REG_ADDR_WIDTH-1-:2] = 2'b11;
    else if (access.addr[REG_ADDR_WIDTH-1-:2] == 2'b11) access.addr[REG_ADDR_WIDTH-1] = 1'b0;
    access.data = next_data;
    next_data++;
    access.maybe = 1'b0;
    access.expected = 1;
    return access;
  endfunction

  task automatic issue(inout access_t access);
    logic [TAP_REG_ACCESS_WIDTH-1:0] out;
    if (tap_resets != ir_loaded_resets || ir_loaded != TAP_IR_REG_ACCESS) select(TAP_IR_REG_ACCESS);
    scan_dr({access.write ? OpWrite : OpRead, access.addr, access.data}, TAP_REG_ACCESS_WIDTH,
            $urandom_range(7) == 0, out);
    // The crossing takes the access at the edge after the one that leaves Update-DR
    access.issued = update_at + time'(2 * tck_half);
  endtask

  task automatic run_round(input scenario_e scenario);
    access_t accesses[$];
    access_t first;
    access_t second;
    tap_status_e status;
    logic [REG_DATA_WIDTH-1:0] rdata;
    time read_at;
    time trst_at;
    int count;
    int matched;
    served_t entry;

    if ($urandom_range(9) == 0) stall_cycles = $urandom_range(2000);
    first = random_access();

    unique case (scenario)
      TRST_AFTER, AFTER_TRST: begin
        // Sweep the first 10 ns after Update-DR, then anywhere in the handshake
        trst_delay = ($urandom_range(1) == 0) ? $urandom_range(10000) : $urandom_range(300000);
        trst_width = $urandom_range(40000) + 100;
        first.expected = -1;
      end
      CORE_AFTER: begin
        core_delay = $urandom_range(200000);
        core_width = $urandom_range(100000) + 500;
        first.expected = -1;
      end
      CORE_AROUND: begin
        // The reset starts during the scan and may cover the edge that takes the access
        fork
          automatic int delay = $urandom_range(TAP_REG_ACCESS_WIDTH * 2 * TckHalfNominal);
          automatic int width = $urandom_range(400000) + 500;
          pulse_core_reset(delay, width);
        join_none
        first.expected = -1;
      end
      BOTH_AFTER: begin
        trst_delay = $urandom_range(200000);
        trst_width = $urandom_range(40000) + 100;
        core_delay = $urandom_range(200000);
        core_width = $urandom_range(100000) + 500;
        first.expected = -1;
      end
      AFTER_CORE_RESET: begin
        // The reset ends within a few TCK periods of the edge that takes the access
        rst_core_n = 1'b0;
        #($urandom_range(30000));
        fork
          automatic
          int
          delay = $urandom_range(
              TAP_REG_ACCESS_WIDTH * 2 * TckHalfNominal,
              (TAP_REG_ACCESS_WIDTH + 8) * 2 * TckHalfNominal
          );
          begin
            #(delay) rst_core_n = 1'b1;
          end
        join_none
        first.expected = -1;
      end
      default: ;
    endcase

    issue(first);
    accesses.push_back(first);

    unique case (scenario)
      TRST_AFTER, AFTER_TRST: begin
        // A TRST before the edge that takes the access cancels it, and one after it
        // cannot stop it
        trst_at = update_at + time'(trst_delay_taken);
        if (trst_at + time'(EdgeMargin) < accesses[0].issued) accesses[0].expected = 0;
        else if (trst_at > accesses[0].issued + time'(EdgeMargin)) accesses[0].expected = 1;
        else accesses[0].maybe = 1'b1;
        if (scenario == AFTER_TRST) begin
          wait (!trst_n);
          wait (trst_n);
          // Ignored if the first access is still in flight
          second = random_access();
          if (second.addr == first.addr) second.addr ^= REG_ADDR_WIDTH'(4);
          second.expected = -1;
          issue(second);
          accesses.push_back(second);
        end
      end
      TLR_AFTER: begin
        repeat ($urandom_range(4)) move(1'b0);
        reset_by_tms();
        ir_loaded = TAP_IR_IDCODE;
        tap_reset_at.push_back(last_rise);
      end
      BACK_TO_BACK: begin
        second = random_access();
        if (second.addr == first.addr) second.addr ^= REG_ADDR_WIDTH'(4);
        second.expected = -1;
        issue(second);
        accesses.push_back(second);
      end
      default: ;
    endcase

    poll(status, rdata, read_at);
    if ($test$plusargs("trace"))
      $display(
          "%0t round %s issued %0t update %0t trst %0d status %s log %0d",
          $time,
          scenario.name(),
          accesses[0].issued,
          update_at,
          trst_delay_taken,
          status.name(),
          served_log.size()
      );

    // Wait for the resets of this round to end before checking
    wait (trst_n && rst_core_n);
    #(4 * TckPeriodMax);
    if (scenario inside {BOTH_AFTER, AFTER_TRST}) begin
      // Either reset can come first, so only the executions are checked
      matched = 0;
      foreach (accesses[i]) begin
        count = executions(accesses[i], entry);
        matched += count;
        if (count > 1) fail($sformatf("access executed %0d times", count));
        if (accesses[i].expected >= 0 && count != accesses[i].expected)
          fail($sformatf("access executed %0d times, expected %0d", count, accesses[i].expected));
      end
      if (matched != served_log.size()) fail("served request that no access issued");
      executed_count += matched;
      outcome_count[status]++;
      served_log.delete();
    end else begin
      check_round(accesses, status, rdata, read_at);
    end
  endtask

  // TAP resets on the edge that sees the acknowledge
  // The request waits at the register file until the round opens serve_gate. A TAP
  // reset then starts on a chosen TCK edge after the serve, from just before to just
  // after it, so that over the sweep it lands on the edge whose synchronizer sees the
  // acknowledge and on those around it. The access has taken effect by then. It must
  // end DISCARDED when the crossing still showed it PENDING as the reset began, NONE or
  // DISCARDED otherwise, and it is served exactly once.
  localparam int AckResetEdges = 14;
  localparam int AckResetPolls = 12;
  localparam int AckResetServeLimit = 4000;
  localparam int AckResetOffsets[5] = '{-EdgeMargin, -1, 0, 1, EdgeMargin};

  time tck_edge_at;
  time tck_rise_at[$];
  int ack_reset_rounds;
  int ack_reset_seen[string];

  always @(tck) tck_edge_at = $time;

  always @(posedge tck) begin
    tck_rise_at.push_back($time);
    if (tck_rise_at.size() > 64) void'(tck_rise_at.pop_front());
  end

  // Rising tck edges in (first, last]
  function automatic int rises_between(input time first, input time last);
    int count = 0;
    foreach (tck_rise_at[i]) if (tck_rise_at[i] > first && tck_rise_at[i] <= last) count++;
    return count;
  endfunction

  task automatic wait_served(output logic served);
    served = 1'b1;
    for (int cycle = 0; served_log.size() == 0; cycle++) begin
      if (cycle == AckResetServeLimit) begin
        served = 1'b0;
        return;
      end
      @(negedge clk_core);
    end
  endtask

  // From Test-Logic-Reset: Run-Test/Idle and REG_ACCESS without another TAP reset
  task automatic reselect_after_reset();
    logic [TAP_IR_WIDTH-1:0] captured;
    wait (trst_n);
    move(1'b0);
    scan_ir(TAP_IR_REG_ACCESS, captured);
    if (captured != TAP_IR_CAPTURE)
      fail($sformatf("Capture-IR gave %b after a TAP reset", captured));
    ir_loaded = TAP_IR_REG_ACCESS;
    ir_loaded_resets = tap_resets;
  endtask

  task automatic poll_once(output tap_status_e status, output logic [REG_DATA_WIDTH-1:0] rdata);
    logic [TAP_REG_ACCESS_WIDTH-1:0] out;
    scan_dr({OpNone, REG_ADDR_WIDTH'(0), REG_DATA_WIDTH'(0)}, TAP_REG_ACCESS_WIDTH, 1'b0, out);
    status = tap_status_e'(out[StatusFieldLow+:3]);
    rdata  = out[REG_DATA_WIDTH-1:0];
  endtask

  // by_tms clear: trst_n falls offset ps from TCK edge number edge_index (both
  // polarities) after the serve and stays low for width ps. by_tms set: Test-Logic-Reset
  // is entered on about the rising edge number edge_index after the serve, which is
  // measured again because the serve can slip past an edge.
  task automatic ack_reset_round(input logic by_tms, input int edge_index, input int offset,
                                 input int width);
    access_t access;
    logic served;
    logic outstanding;
    logic on_edge;
    time served_at;
    time reset_at;
    int rises;
    tap_status_e first_status;
    tap_status_e final_status;
    string source;
    logic [REG_DATA_WIDTH-1:0] first_rdata;
    logic [REG_DATA_WIDTH-1:0] final_rdata;
    served_t entry;
    int count;
    string what;

    access = random_access();
    serve_gate = 1'b0;
    issue(access);
    wait (cdc_regs_req.valid);

    if (!by_tms) begin
      longint target;
      source = "trst";
      repeat ($urandom_range(3) + 1) @(negedge clk_core);
      serve_gate = 1'b1;
      wait_served(served);
      if (!served) begin
        fail("held request never served");
        return;
      end
      served_at = served_log[0].at;
      repeat (edge_index - 1) @(tck);
      #1;
      target = longint'(tck_edge_at) + longint'(tck_half) + longint'(offset);
      if (target > longint'($time)) #(target - longint'($time));
      // The crossing's result as the reset begins. On the edge itself it may be the
      // value of either side of that edge, so there the value after it must agree.
      outstanding = cdc_tap_result.status == TAP_STATUS_PENDING;
      on_edge = offset == 0;
      reset_at = $time;
      trst_n = 1'b0;
      if (on_edge) begin
        #1;
        outstanding = outstanding && cdc_tap_result.status == TAP_STATUS_PENDING;
        if (width > 1) #(width - 1);
      end else begin
        #(width);
      end
      trst_n = 1'b1;
    end else begin
      // Five TMS-high cycles from Run-Test/Idle after pre idle ones. Cycle pre + 2 enters
      // Test-Logic-Reset, and the gate opens in the low phase of the cycle whose rising
      // edge is the edge_index-th before that one.
      int pre = (edge_index > 3) ? edge_index - 3 : int'($urandom_range(2));
      int gate_cycle = pre + 3 - edge_index;
      source = "tms";
      for (int cycle = 0; cycle <= pre + 4; cycle++) begin
        @(negedge tck);
        tms = cycle >= pre;
        tdi = 1'b0;
        if (cycle == gate_cycle) begin
          fork
            begin
              repeat ($urandom_range(2) + 1) @(negedge clk_core);
              serve_gate = 1'b1;
            end
          join_none
        end
        @(posedge tck);
        last_rise = $time;
        if (cycle == pre + 2) begin
          reset_at = last_rise;
          #1;
          outstanding = cdc_tap_result.status == TAP_STATUS_PENDING;
        end
      end
      tap_reset_at.push_back(reset_at);
      ir_loaded = TAP_IR_IDCODE;
      wait_served(served);
      if (!served) begin
        fail("held request never served");
        return;
      end
      served_at = served_log[0].at;
    end
    rises = reset_at < served_at ? -rises_between(reset_at, served_at) :
        rises_between(served_at, reset_at);
    what = $sformatf("%s %0d rising edges after the serve, offset %0d", source, rises, offset);

    // Outcome, read without another TAP reset
    reselect_after_reset();
    poll_once(first_status, first_rdata);
    repeat (AckResetPolls) move(1'b0);
    poll_once(final_status, final_rdata);
    if ($test$plusargs("trace"))
      $display(
          "%0t ack reset %s: width %0d, outstanding %b, %s then %s",
          $time,
          what,
          width,
          outstanding,
          first_status.name(),
          final_status.name()
      );
    if (!(first_status inside {TAP_STATUS_NONE, TAP_STATUS_DISCARDED}))
      fail($sformatf("%s: status %s right after the reset", what, first_status.name()));
    if (!(final_status inside {TAP_STATUS_NONE, TAP_STATUS_DISCARDED}))
      fail($sformatf("%s: status %s after the reset", what, final_status.name()));
    if (first_rdata != '0 || final_rdata != '0) fail($sformatf("%s: rdata after the reset", what));
    if (first_status == TAP_STATUS_DISCARDED && final_status == TAP_STATUS_NONE)
      fail($sformatf("%s: DISCARDED turned into NONE", what));
    if (outstanding && final_status != TAP_STATUS_DISCARDED)
      fail($sformatf(
           "%s: status %s, but the access was PENDING as the reset began", what, final_status.name()
           ));

    // Served once, and nothing else served
    count = executions(access, entry);
    if (count != 1) fail($sformatf("%s: access served %0d times", what, count));
    if (served_log.size() != count)
      fail($sformatf(
           "%s: %0d requests served that no access issued", what, served_log.size() - count));
    executed_count += count;
    served_log.delete();

    ack_reset_rounds++;
    if (final_status == TAP_STATUS_DISCARDED) what = "DISCARDED";
    else what = "NONE";
    what = $sformatf("%s %0d %s", source, rises > 8 ? 8 : rises, what);
    ack_reset_seen[what]++;

    // The next access completes normally
    run_round(PLAIN);
  endtask

  task automatic run_ack_reset_sweep();
    string summary;
    int outstanding_by_trst;
    int outstanding_by_tms;
    foreach (AckResetOffsets[index]) begin
      for (int edge_index = 1; edge_index <= AckResetEdges; edge_index++) begin
        for (int pass = 0; pass < 2; pass++) begin
          int width;
          if ((pass + edge_index) % 2 == 0) width = $urandom_range(3000, 100);
          else width = $urandom_range(120000, 30000);
          ack_reset_round(1'b0, edge_index, AckResetOffsets[index], width);
        end
      end
    end
    for (int round = 0; round < 5 * AckResetEdges / 2; round++)
      ack_reset_round(1'b1, 1 + round % (AckResetEdges / 2), 0, 0);

    outstanding_by_trst = 0;
    outstanding_by_tms  = 0;
    foreach (ack_reset_seen[key]) begin
      summary = {summary, $sformatf(", %s %0d", key, ack_reset_seen[key])};
      if (key.substr(key.len() - 9, key.len() - 1) == "DISCARDED") begin
        if (key.substr(0, 3) == "trst") outstanding_by_trst += ack_reset_seen[key];
        else outstanding_by_tms += ack_reset_seen[key];
      end
    end
    $display("wkl_tap_cdc: TAP resets by rising edges after the serve and final status%s", summary);
    if (outstanding_by_trst == 0 || outstanding_by_tms == 0)
      fail("no TAP reset met an outstanding access, the sweep missed the acknowledge");
  endtask

  initial begin
    automatic scenario_e scenario;
    void'($urandom(SEED));
    errors = 0;
    tap_resets = 0;
    stall_cycles = 0;
    serve_gate = 1'b1;
    ack_reset_rounds = 0;
    status_count = 0;
    trst_delay = -1;
    core_delay = -1;
    next_data = 32'hC000_0000;
    tms = 1'b1;
    tdi = 1'b0;
    // Both resets fall after time zero, so that they act on the random initial state
    #(1);
    trst_n = 1'b0;
    rst_core_n = 1'b0;
    #(50000);
    rst_core_n = 1'b1;
    #(20000);
    trst_n = 1'b1;

    // IDCODE is selected after reset
    begin
      logic [TAP_REG_ACCESS_WIDTH-1:0] out;
      reset_by_tms();
      scan_dr('0, TAP_IDCODE_WIDTH, 1'b0, out);
      if (out[TAP_IDCODE_WIDTH-1:0] != RegIdCode) fail($sformatf("IDCODE %h", out));
      scan_ir(TAP_IR_BYPASS, out[TAP_IR_WIDTH-1:0]);
      scan_dr(46'h2A, 8, 1'b0, out);
      if (out[7:0] != 8'h54) fail($sformatf("BYPASS shifted %h", out[7:0]));
    end
    ir_loaded = TAP_IR_BYPASS;
    ir_loaded_resets = tap_resets;

    for (int round = 0; round < ACCESSES; round++) begin
      automatic int pick = $urandom_range(99);
      if (pick < 45) scenario = PLAIN;
      else if (pick < 55) scenario = TRST_AFTER;
      else if (pick < 60) scenario = TLR_AFTER;
      else if (pick < 70) scenario = CORE_AFTER;
      else if (pick < 75) scenario = CORE_AROUND;
      else if (pick < 80) scenario = BOTH_AFTER;
      else if (pick < 88) scenario = BACK_TO_BACK;
      else if (pick < 94) scenario = AFTER_CORE_RESET;
      else scenario = AFTER_TRST;
      run_round(scenario);
      if (round % 16 == 0) check_status_register();
    end
    if (ACK_RESET_SWEEP) run_ack_reset_sweep();

    #(100000);
    if (served_log.size() != 0) fail("served request after the last access");

    if (errors == 0) begin
      $display(
          "PASS wkl_tap_cdc: %0d accesses, %0d executed, %0d ignored, OK %0d, ERROR %0d, CORE_RESET %0d, DISCARDED %0d, NONE %0d, %0d snapshots, %0d resets on the acknowledge",
          ACCESSES, executed_count, ignored_count, outcome_count[TAP_STATUS_OK],
          outcome_count[TAP_STATUS_ERROR], outcome_count[TAP_STATUS_CORE_RESET],
          outcome_count[TAP_STATUS_DISCARDED], outcome_count[TAP_STATUS_NONE], snapshot_count,
          ack_reset_rounds);
      $finish;
    end else begin
      $display("FAIL wkl_tap_cdc: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  // A passing run ends by 6 ms. We stop at 20 ms so that a hung run fails well inside
  // the mutant runner's wall-clock limit, where it runs without C++ optimization.
  initial begin
    #(64'd20_000_000_000);
    $display("FAIL wkl_tap_cdc: watchdog");
    $fatal(1);
  end

endmodule
