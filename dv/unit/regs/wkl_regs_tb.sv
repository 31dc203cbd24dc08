// Unit test for the APB slave, register file and reporting, against the register map
module wkl_regs_tb
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0,
    parameter int unsigned SEED = 1
);

  localparam int HalfPeriod = 5;
  localparam int WatchdogCycles = 100000;
  localparam int RandomOperations = 3000;

  // Register map, typed in from the interface specification
  localparam logic [31:0] IdValue = 32'h574B_4C01;
  localparam logic [11:0] OffsetCtrl = 12'h008;
  localparam logic [11:0] OffsetStatus = 12'h00C;
  localparam logic [11:0] OffsetError = 12'h010;
  localparam logic [11:0] OffsetIrqStatus = 12'h014;
  localparam logic [11:0] OffsetIrqEnable = 12'h018;
  localparam logic [11:0] OffsetFence = 12'h01C;
  localparam logic [11:0] OffsetPatterns = 12'h020;
  localparam logic [11:0] OffsetClockCfg = 12'h028;
  localparam logic [11:0] OffsetReseedCfg = 12'h02C;
  localparam logic [11:0] OffsetSchedPeriod = 12'h048;
  localparam logic [11:0] OffsetCounterClear = 12'h050;
  localparam logic [11:0] OffsetCountRun = 12'h054;
  localparam logic [11:0] OffsetCountFail = 12'h058;
  localparam logic [11:0] OffsetCountAbort = 12'h05C;
  localparam logic [11:0] OffsetCountSkip = 12'h060;
  localparam logic [11:0] OffsetProgress = 12'h064;
  localparam logic [11:0] OffsetFailStatus = 12'h068;
  localparam logic [11:0] OffsetFailEntryLo = 12'h06C;
  localparam logic [11:0] OffsetFailEntryHi = 12'h070;
  localparam logic [11:0] OffsetHistIndex = 12'h074;
  localparam logic [11:0] OffsetHistDataLo = 12'h078;
  localparam logic [11:0] OffsetHistDataHi = 12'h07C;
  localparam logic [11:0] OffsetHistStatus = 12'h080;
  localparam logic [11:0] OffsetHistNoMajority0 = 12'h084;
  localparam logic [11:0] OffsetErrInject = 12'h094;
  localparam logic [11:0] OffsetParityStatus = 12'h098;
  localparam logic [11:0] OffsetFirstFail0 = 12'h100;
  localparam logic [11:0] OffsetVoteFail0 = 12'h140;
  localparam logic [11:0] OffsetSignature0 = 12'h180;
  localparam logic [11:0] OffsetSeed0 = 12'h200;
  localparam logic [11:0] OffsetCompCfg = 12'h0A0;
  localparam logic [11:0] OffsetChanClusterEnable = 12'h0A4;

  // Clock, reset and cycle count
  logic clk;
  logic rst_core_n;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  wkl_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  // Design under test
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [REG_ADDR_WIDTH-1:0] apb_paddr;
  logic [REG_DATA_WIDTH-1:0] apb_pwdata;
  logic [REG_STRB_WIDTH-1:0] apb_pstrb;
  logic apb_pready;
  logic [REG_DATA_WIDTH-1:0] apb_prdata;
  logic apb_pslverr;
  reg_req_t apb_regs_req;
  reg_rsp_t regs_apb_rsp;
  reg_req_t tap_regs_req;
  reg_rsp_t regs_tap_rsp;
  logic sync_abort_pin;
  logic sync_pll_lock;
  seq_status_t seq_regs_status;
  cmp_status_t cmp_regs_status;
  report_status_t report_regs_status;
  signature_t [NUM_PARTITIONS-1:0] misr_signature;
  cfg_t regs_cfg;
  logic regs_seq_start;
  logic regs_seq_abort;
  logic regs_seq_parity_error;
  logic regs_seq_config_ok;
  logic regs_seq_hist_read;
  logic [HIST_INDEX_WIDTH-1:0] regs_seq_hist_index;
  master_e regs_seq_hist_master;
  logic regs_cmp_fifo_pop;
  report_write_t regs_report_write;
  logic regs_report_parity_rise;
  tap_core_status_t regs_cdc_status;
  logic report_seq_sched_start;
  logic report_regs_sched_allowed;
  session_event_t seq_report_event;
  logic lbist_soc_irq;
  logic [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm;
  logic [NUM_CLUSTERS-1:0] lbist_soc_fence;

  // MBIST connections between the register file and reporting, controller idle
  logic regs_seq_mbist;
  logic regs_seq_parity_ok;
  mbist_cfg_t regs_mbist_cfg;
  regs_mbist_t regs_mbist;
  logic report_regs_memory;
  logic report_regs_irq_memory;
  logic [MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched;
  logic [COUNTER_WIDTH-1:0] report_regs_count_mbist;
  logic [COUNTER_WIDTH-1:0] report_regs_count_repair;
  logic [COUNTER_WIDTH-1:0] report_regs_count_transient;
  logic regs_report_memory_clear;
  logic regs_report_irq_memory;
  logic [2:0] regs_report_mbist_counter_clear;
  logic regs_report_mbist_sched_write;
  logic [MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched;
  tap_mbist_status_t regs_cdc_mbist_status;
  logic report_seq_sched_mbist;
  mbist_result_e seq_regs_mbist_result;

  assign seq_regs_mbist_result = MBIST_RESULT_NONE;

  wkl_apb u_apb (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (3'b000),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .apb_regs_req(apb_regs_req),
      .regs_apb_rsp(regs_apb_rsp)
  );

  // Stored-pattern registers, idle here
  logic report_regs_image;
  logic report_regs_irq_image;
  logic [STORED_SCHED_WIDTH-1:0] report_regs_stored_sched;
  logic regs_report_image_clear;
  logic regs_report_irq_image;
  logic regs_report_stored_sched_write;
  logic [STORED_SCHED_WIDTH-1:0] regs_report_stored_sched;

  wkl_regs #(
      .HYBRID(HYBRID)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_regs_req           (apb_regs_req),
      .regs_apb_rsp           (regs_apb_rsp),
      .tap_regs_req           (tap_regs_req),
      .regs_tap_rsp           (regs_tap_rsp),
      .sync_abort_pin         (sync_abort_pin),
      .sync_pll_lock          (sync_pll_lock),
      .report_regs_sched_allowed(report_regs_sched_allowed),
      .seq_regs_status        (seq_regs_status),
      .cmp_regs_status        (cmp_regs_status),
      .report_regs_status     (report_regs_status),
      .misr_regs_signature    (misr_signature),
      .regs_cfg               (regs_cfg),
      .regs_seq_start         (regs_seq_start),
      .regs_seq_abort         (regs_seq_abort),
      .regs_seq_parity_error  (regs_seq_parity_error),
      .regs_seq_config_ok     (regs_seq_config_ok),
      .regs_seq_hist_read     (regs_seq_hist_read),
      .regs_seq_hist_index    (regs_seq_hist_index),
      .regs_seq_hist_master   (regs_seq_hist_master),
      .regs_cmp_fifo_pop      (regs_cmp_fifo_pop),
      .regs_report_write      (regs_report_write),
      .regs_report_parity_rise(regs_report_parity_rise),
      .regs_cdc_status        (regs_cdc_status),
      .seq_regs_mbist         (1'b0),
      .seq_regs_mbist_allowed (1'b0),
      .seq_regs_mbist_result  (seq_regs_mbist_result),
      .report_regs_memory     (report_regs_memory),
      .report_regs_irq_memory (report_regs_irq_memory),
      .report_regs_mbist_sched(report_regs_mbist_sched),
      .report_regs_count_mbist(report_regs_count_mbist),
      .report_regs_count_repair(report_regs_count_repair),
      .report_regs_count_transient(report_regs_count_transient),
      .mbist_regs_status      ('0),
      .regs_mbist_cfg         (regs_mbist_cfg),
      .regs_mbist             (regs_mbist),
      .regs_seq_mbist         (regs_seq_mbist),
      .regs_seq_parity_ok     (regs_seq_parity_ok),
      .regs_report_memory_clear(regs_report_memory_clear),
      .regs_report_irq_memory (regs_report_irq_memory),
      .regs_report_mbist_counter_clear(regs_report_mbist_counter_clear),
      .regs_report_mbist_sched_write(regs_report_mbist_sched_write),
      .regs_report_mbist_sched(regs_report_mbist_sched),
      .seq_regs_stored        (1'b0),
      .seq_regs_stored_allowed(1'b0),
      .report_regs_image      (report_regs_image),
      .report_regs_irq_image  (report_regs_irq_image),
      .report_regs_stored_sched(report_regs_stored_sched),
      .fetch_regs_cause       (image_cause_e'(4'd0)),
      .fetch_regs_bad_addr    ('0),
      .fetch_regs_header_ok   (1'b0),
      .fetch_regs_skip_periods('0),
      .fetch_regs_drain       (1'b0),
      .fetch_regs_bus_reset   (1'b0),
      .regs_image_cfg         (),
      .regs_seq_stored        (),
      .regs_seq_stored_ok     (),
      .regs_report_image_clear(regs_report_image_clear),
      .regs_report_irq_image  (regs_report_irq_image),
      .regs_report_stored_sched_write(regs_report_stored_sched_write),
      .regs_report_stored_sched(regs_report_stored_sched),
      .regs_cdc_mbist_status  (regs_cdc_mbist_status)
  );

  wkl_report u_report (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_report_event       (seq_report_event),
      .seq_start_allowed      (seq_regs_status.start_allowed),
      .regs_seq_start         (regs_seq_start),
      .regs_seq_abort         (regs_seq_abort),
      .regs_report_write      (regs_report_write),
      .regs_report_parity_rise(regs_report_parity_rise),
      .report_regs_sched_allowed(report_regs_sched_allowed),
      .report_seq_sched_start (report_seq_sched_start),
      .report_regs_status     (report_regs_status),
      .lbist_soc_irq          (lbist_soc_irq),
      .lbist_soc_alarm        (lbist_soc_alarm),
      .lbist_soc_fence        (lbist_soc_fence),
      .seq_report_memory      (1'b0),
      .seq_report_image       (1'b0),
      .seq_stored_start_allowed(1'b0),
      .regs_report_image_clear(regs_report_image_clear),
      .regs_report_irq_image  (regs_report_irq_image),
      .regs_report_stored_sched_write(regs_report_stored_sched_write),
      .regs_report_stored_sched(regs_report_stored_sched),
      .report_seq_sched_stored(),
      .report_regs_image      (report_regs_image),
      .report_regs_irq_image  (report_regs_irq_image),
      .report_regs_stored_sched(report_regs_stored_sched),
      .seq_report_mbist_start (1'b0),
      .seq_mbist_start_allowed(1'b0),
      .regs_report_memory_clear(regs_report_memory_clear),
      .regs_report_irq_memory (regs_report_irq_memory),
      .regs_report_mbist_counter_clear(regs_report_mbist_counter_clear),
      .regs_report_mbist_sched_write(regs_report_mbist_sched_write),
      .regs_report_mbist_sched(regs_report_mbist_sched),
      .mbist_report_count     ('0),
      .report_seq_sched_mbist (report_seq_sched_mbist),
      .report_regs_memory     (report_regs_memory),
      .report_regs_irq_memory (report_regs_irq_memory),
      .report_regs_mbist_sched(report_regs_mbist_sched),
      .report_regs_count_mbist(report_regs_count_mbist),
      .report_regs_count_repair(report_regs_count_repair),
      .report_regs_count_transient(report_regs_count_transient)
  );

  // Sequencer stand-in
  // A start accepted in cycle t shows BUSY from t + 1 and a start event in t + 1.
  logic start_permit;
  logic lock_override;
  logic seed_phase;
  logic sessions_stay_idle;
  logic busy_q;
  logic start_event_q;
  logic start_accept;
  logic done_pulse;
  result_e done_result;
  error_t done_errors;
  cluster_mask_t done_failed;
  result_e last_result;
  pattern_t status_load_pattern;
  logic [VOTED_COUNT_WIDTH-1:0] status_intervals_voted;
  logic [HIST_COUNT_WIDTH-1:0] status_hist_count;
  logic status_hist_unrecorded;
  logic [HIST_DEPTH-1:0] status_hist_no_majority;
  logic [HIST_WIDTH-1:0] status_hist_data;
  logic [HIST_WIDTH-1:0] status_hist_data_tap;

  assign start_accept = (regs_seq_start || report_seq_sched_start) &&
      seq_regs_status.start_allowed && !regs_seq_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      start_event_q <= 1'b0;
    end else begin
      start_event_q <= start_accept && !sessions_stay_idle;
      if (start_accept && !sessions_stay_idle) begin
        busy_q <= 1'b1;
      end else if (done_pulse) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    seq_regs_status.phase = seed_phase ? PHASE_SEED : busy_q ? PHASE_SHIFT : PHASE_IDLE;
    seq_regs_status.busy = busy_q || lock_override;
    seq_regs_status.result = last_result;
    seq_regs_status.start_allowed = start_permit && !busy_q && !lock_override &&
        !sync_abort_pin && sync_pll_lock && regs_seq_config_ok;
    seq_regs_status.load_pattern = status_load_pattern;
    seq_regs_status.intervals_voted = status_intervals_voted;
    seq_regs_status.hist_count = status_hist_count;
    seq_regs_status.hist_unrecorded = status_hist_unrecorded;
    seq_regs_status.hist_no_majority = status_hist_no_majority;
    seq_regs_status.hist_data = status_hist_data;
    seq_regs_status.hist_data_tap = status_hist_data_tap;
  end

  always_comb begin
    seq_report_event.start = start_event_q;
    seq_report_event.done = done_pulse;
    seq_report_event.result = done_result;
    seq_report_event.errors = done_errors;
    seq_report_event.failed_clusters = done_failed;
  end

  // Comparator stand-in: a queue of fail entries
  fail_entry_t fifo_model[$];
  logic [DROP_COUNT_WIDTH-1:0] status_dropped;
  logic status_overflow;
  logic status_no_majority;
  first_fail_t [NUM_CLUSTERS-1:0] status_first_fail;
  vote_fail_t [NUM_CLUSTERS-1:0] status_vote_fail;
  int pops;

  always @(posedge clk) begin
    if (rst_n && regs_cmp_fifo_pop) begin
      pops <= pops + 1;
      if (fifo_model.size() != 0) void'(fifo_model.pop_front());
    end
    if (rst_n && seed_phase) fifo_model.delete();
  end

  always_comb begin
    cmp_regs_status.head = (fifo_model.size() != 0) ? fifo_model[0] : '0;
    cmp_regs_status.count = FAIL_COUNT_WIDTH'(fifo_model.size());
    cmp_regs_status.dropped = status_dropped;
    cmp_regs_status.overflow = status_overflow;
    cmp_regs_status.no_majority = status_no_majority;
    cmp_regs_status.first_fail = status_first_fail;
    cmp_regs_status.vote_fail = status_vote_fail;
  end

  // Pulse monitors
  int starts;
  int aborts;
  int sched_starts;
  int hist_reads;
  logic [HIST_INDEX_WIDTH-1:0] last_hist_index;
  master_e last_hist_master;
  int sched_cycles[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (regs_seq_start) starts <= starts + 1;
      if (regs_seq_abort) aborts <= aborts + 1;
      if (report_seq_sched_start) begin
        sched_starts <= sched_starts + 1;
        sched_cycles.push_back(cycle);
      end
      if (regs_seq_hist_read) begin
        hist_reads <= hist_reads + 1;
        last_hist_index <= regs_seq_hist_index;
        last_hist_master <= regs_seq_hist_master;
      end
    end
  end

  // Checks
  int errors;
  int checks;
  int unsigned random_state;

  function automatic int unsigned random_word();
    random_state = random_state * 32'd1664525 + 32'd1013904223;
    return random_state ^ (random_state >> 15);
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random_word() % limit;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_regs HYBRID=%0d: %s (cycle %0d)", HYBRID, message, cycle);
  endtask

  task automatic expect_equal(input string what, input logic [31:0] seen,
                              input logic [31:0] expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s: 0x%08h, expected 0x%08h", what, seen, expected));
  endtask

  // APB master
  // Each call starts right after a rising edge and ends right after the edge that
  // completes the transfer, so calls in a row run back to back. The register file serves
  // a transfer in the cycle before the one that completes it.
  int last_access_cycle;
  int last_serve_cycle;

  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output logic error);
    logic ready;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = write ? strobe : 4'h0;
    next_cycle();
    apb_penable = 1'b1;
    do begin
      @(negedge clk);
      ready = apb_pready;
      read_data = apb_prdata;
      error = apb_pslverr;
      last_access_cycle = cycle;
      next_cycle();
    end while (!ready);
    last_serve_cycle = last_access_cycle - 1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input logic expect_error = 1'b0);
    logic [31:0] read_data;
    logic error;
    apb_transfer(1'b1, addr, data, strobe, read_data, error);
    checks++;
    if (error !== expect_error) begin
      fail($sformatf(
           "write 0x%03h = 0x%08h strobe %b: pslverr %b, expected %b",
           addr,
           data,
           strobe,
           error,
           expect_error
           ));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    logic error;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, data, error);
    checks++;
    if (error !== expect_error) begin
      fail($sformatf("read 0x%03h: pslverr %b, expected %b", addr, error, expect_error));
    end
  endtask

  task automatic apb_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    expect_equal($sformatf("read 0x%03h", addr), data, expected);
  endtask

  // Stimulus changes one time unit after a rising edge, never on it
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) next_cycle();
  endtask

  // TAP requester, holding its request until taken
  task automatic tap_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              output logic [31:0] read_data, output logic error,
                              output int taken_cycle);
    logic taken;
    tap_regs_req = '{valid: 1'b1, write: write, addr: addr, wdata: data, wstrb: 4'hF};
    do begin
      @(negedge clk);
      taken = regs_tap_rsp.ready;
      read_data = regs_tap_rsp.rdata;
      error = regs_tap_rsp.error;
      taken_cycle = cycle;
      next_cycle();
    end while (!taken);
    tap_regs_req = '0;
  endtask

  // Session stand-in
  task automatic end_session(input result_e result, input error_t classes,
                             input cluster_mask_t failed);
    done_pulse  = 1'b1;
    done_result = result;
    done_errors = classes;
    done_failed = failed;
    last_result = result;
    next_cycle();
    done_pulse  = 1'b0;
    done_errors = '0;
    done_failed = '0;
  endtask

  // Configuration words: offset, reset value and implemented bits
  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset_value;
    logic [31:0] bits;
    logic        locked;
  } config_word_t;

  config_word_t config_words[$];
  logic [31:0] config_model[logic [11:0]];

  task automatic build_config_table();
    config_words = {};
    config_words.push_back('{12'h020, 32'h0000_0FFF, 32'h0000_FFFF, 1'b1});
    config_words.push_back('{12'h024, 32'h0000_00FF, 32'h0000_00FF, 1'b1});
    config_words.push_back('{12'h028, 32'h0000_0208, 32'h0000_331F, 1'b1});
    config_words.push_back('{12'h02C, 32'h0000_0000, 32'h0000_00FF, 1'b1});
    config_words.push_back('{12'h030, 32'h0000_FFFF, 32'h0000_FFFF, 1'b1});
    config_words.push_back('{12'h034, 32'h0001_FFFF, 32'h0001_FFFF, 1'b1});
    config_words.push_back('{12'h038, 32'h0001_FFFF, 32'h0001_FFFF, 1'b1});
    config_words.push_back('{12'h03C, 32'h0000_0001, 32'h0000_0001, 1'b1});
    config_words.push_back('{12'h040, 32'h0000_1000, 32'h000F_FFFF, 1'b1});
    config_words.push_back('{12'h044, 32'h0000_1000, 32'h000F_FFFF, 1'b1});
    for (int word = 0; word < 18; word++) begin
      config_words.push_back('{12'(12'h200 + 4 * word), 32'h0, 32'hFFFF_FFFF, 1'b1});
    end
    config_words.push_back('{12'h300, 32'h0, 32'hFFFF_FFFF, 1'b1});
    config_words.push_back('{12'h304, 32'h0, 32'h0FFF_FFFF, 1'b1});
    config_words.push_back('{12'h308, 32'h0, 32'hFFFF_FFFF, 1'b1});
    config_words.push_back('{12'h30C, 32'h0, 32'hFFFF_FFFF, 1'b1});
    for (int window = 0; window < 16; window++) begin
      config_words.push_back('{12'(12'h340 + 4 * window), 32'h0, 32'h00FF_FFFF, 1'b1});
    end
    config_words.push_back('{12'h018, 32'h0, 32'h0000_007F, 1'b0});
    config_words.push_back('{12'h074, 32'h0, 32'h0000_007F, 1'b0});
    // Image window and bus attributes at the default 40-bit address width
    config_words.push_back('{12'h4C0, 32'h0, 32'hFFFF_FFF8, 1'b1});
    config_words.push_back('{12'h4C4, 32'h0, 32'h0000_00FF, 1'b1});
    config_words.push_back('{12'h4C8, 32'h0, 32'hFFFF_FFF8, 1'b1});
    config_words.push_back('{12'h4CC, 32'h0, 32'h0000_007F, 1'b1});
    config_words.push_back('{12'h4E0, 32'h0, 32'h0000_00FF, 1'b0});
    if (HYBRID) begin
      config_words.push_back('{OffsetCompCfg, 32'h0000_0400, 32'h0000_0F1F, 1'b1});
      config_words.push_back('{OffsetChanClusterEnable, 32'h0000_FFFF, 32'h0000_FFFF, 1'b1});
    end
  endtask

  task automatic reset_config_model();
    foreach (config_words[index]) begin
      config_model[config_words[index].offset] = config_words[index].reset_value;
    end
  endtask

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic [31:0] model_write(input config_word_t word, input logic [31:0] old,
                                              input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] mask;
    logic [31:0] value;
    mask  = strobe_mask(strobe);
    value = ((old & ~mask) | (data & mask)) & word.bits;
    if (word.offset == OffsetClockCfg) begin
      if (value[4:0] < 5'd1) value[4:0] = 5'd1;
      if (value[4:0] > 5'd20) value[4:0] = 5'd20;
    end
    if (word.offset == OffsetCompCfg) begin
      if (value[4:2] > 3'd4) value[4:2] = 3'd4;
      if (value[11:8] < 4'd4) value[11:8] = 4'd4;
    end
    return value;
  endfunction

  // The configuration struct against the model
  task automatic check_cfg();
    logic [31:0] word;
    expect_equal("cfg patterns", 32'(regs_cfg.patterns_m1), config_model[12'h020] & 32'hFFFF);
    expect_equal("cfg shift length", 32'(regs_cfg.shift_length_m1), config_model[12'h024]);
    word = config_model[12'h028];
    expect_equal("cfg settle", 32'(regs_cfg.settle), 32'(word[4:0]));
    expect_equal("cfg single pulse", 32'(regs_cfg.single_pulse), 32'(word[8]));
    expect_equal("cfg pe force", 32'(regs_cfg.pe_force_capture), 32'(word[9]));
    expect_equal("cfg low toggle", 32'(regs_cfg.low_toggle), 32'(word[13:12]));
    expect_equal("cfg reseed", 32'(regs_cfg.reseed_interval), config_model[12'h02C]);
    expect_equal("cfg compare", 32'(regs_cfg.compare_enable), config_model[12'h030]);
    expect_equal("cfg capture", 32'(regs_cfg.capture_enable), config_model[12'h034]);
    expect_equal("cfg macro bound", 32'(regs_cfg.macro_bound), config_model[12'h038]);
    expect_equal("cfg golden enable", 32'(regs_cfg.golden_enable), config_model[12'h03C]);
    expect_equal("cfg quiesce timeout", 32'(regs_cfg.quiesce_timeout), config_model[12'h040]);
    expect_equal("cfg watchdog", 32'(regs_cfg.watchdog_limit), config_model[12'h044]);
    for (int seed = 0; seed < 8; seed++) begin
      expect_equal($sformatf("cfg seed %0d lo", seed), regs_cfg.seeds[seed][31:0],
                   config_model[12'(12'h200+8*seed)]);
      expect_equal($sformatf("cfg seed %0d hi", seed), regs_cfg.seeds[seed][63:32],
                   config_model[12'(12'h204+8*seed)]);
    end
    expect_equal("cfg golden cluster", regs_cfg.golden_cluster, config_model[12'h240]);
    expect_equal("cfg golden shared", regs_cfg.golden_shared, config_model[12'h244]);
    word = HYBRID ? config_model[OffsetCompCfg] : 32'h0000_0400;
    expect_equal("cfg compressed", 32'(regs_cfg.compressed), 32'(word[0]));
    expect_equal("cfg iso off", 32'(regs_cfg.iso_off), 32'(word[1]));
    expect_equal("cfg mask entries", 32'(regs_cfg.mask_entries), 32'(word[4:2]));
    expect_equal("cfg init cycles", 32'(regs_cfg.init_cycles), 32'(word[11:8]));
    expect_equal("cfg channel clusters", 32'(regs_cfg.chan_cluster_enable),
                 HYBRID ? config_model[OffsetChanClusterEnable] : 32'h0000_FFFF);
    expect_equal("cfg static cluster lo", regs_cfg.static_mask_cluster[31:0],
                 config_model[12'h300]);
    expect_equal("cfg static cluster hi", 32'(regs_cfg.static_mask_cluster[59:32]),
                 config_model[12'h304]);
    expect_equal("cfg static shared lo", regs_cfg.static_mask_shared[31:0], config_model[12'h308]);
    expect_equal("cfg static shared hi", regs_cfg.static_mask_shared[63:32], config_model[12'h30C]);
    for (int window = 0; window < 16; window++) begin
      word = config_model[12'(12'h340+4*window)];
      expect_equal($sformatf("cfg window %0d valid", window), 32'(regs_cfg.windows[window].valid),
                   32'(word[0]));
      expect_equal($sformatf("cfg window %0d class", window),
                   32'(regs_cfg.windows[window].shared_class), 32'(word[1]));
      expect_equal($sformatf("cfg window %0d chain", window), 32'(regs_cfg.windows[window].chain),
                   32'(word[7:2]));
      expect_equal($sformatf("cfg window %0d first", window), 32'(regs_cfg.windows[window].first),
                   32'(word[15:8]));
      expect_equal($sformatf("cfg window %0d last", window), 32'(regs_cfg.windows[window].last),
                   32'(word[23:16]));
    end
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    logic [11:0] unmapped[$];
    apb_check(12'h000, IdValue);
    apb_check(12'h004, {16'd1024, 8'd17, 7'd0, HYBRID});
    apb_check(OffsetStatus, 32'h0000_4000);
    foreach (config_words[index]) begin
      apb_check(config_words[index].offset, config_words[index].reset_value);
    end
    check_cfg();
    for (int offset = 'h010; offset <= 'h01C; offset += 4) apb_check(12'(offset), 32'h0);
    for (int offset = 'h048; offset <= 'h060; offset += 4) begin
      if (offset != 'h04C) apb_check(12'(offset), 32'h0);
    end
    apb_check(OffsetParityStatus, 32'h0);
    apb_check(OffsetCtrl, 32'h0);
    apb_check(OffsetErrInject, 32'h0);
    expect_equal("irq after reset", 32'(lbist_soc_irq), 32'h0);
    expect_equal("alarm after reset", 32'(lbist_soc_alarm), 32'h0);
    expect_equal("fence after reset", 32'(lbist_soc_fence), 32'h0);

    // Unmapped offsets
    unmapped = {
      12'h04C,
      12'h09C,
      12'h0FC,
      12'h1C4,
      12'h1FC,
      12'h248,
      12'h2FC,
      12'h310,
      12'h33C,
      12'h380,
      12'hFFC
    };
    if (!HYBRID) begin
      unmapped.push_back(OffsetCompCfg);
      unmapped.push_back(OffsetChanClusterEnable);
    end
    foreach (unmapped[index]) begin
      apb_read(unmapped[index], data, 1'b1);
      expect_equal($sformatf("unmapped read 0x%03h", unmapped[index]), data, 32'h0);
      apb_write(unmapped[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
  endtask

  task automatic test_read_only();
    // Writes to read-only registers fail and change nothing
    logic [11:0] read_only[$];
    read_only = {
      12'h000,
      12'h004,
      12'h00C,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h06C,
      12'h070,
      12'h078,
      12'h07C,
      12'h080,
      12'h084,
      12'h090,
      12'h098,
      12'h100,
      12'h13C,
      12'h140,
      12'h17C,
      12'h180,
      12'h1C0
    };
    foreach (read_only[index]) apb_write(read_only[index], 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_check(12'h000, IdValue);
    apb_check(OffsetCountRun, 32'h0);
    expect_equal("no start from read-only writes", 32'(starts), 32'h0);
  endtask

  task automatic test_random_config();
    logic [31:0] data;
    for (int operation = 0; operation < RandomOperations; operation++) begin
      int unsigned  pick;
      config_word_t word;
      pick = random_below(100);
      word = config_words[random_below(config_words.size())];
      if (pick < 5) begin
        lock_override = !lock_override;
      end else if (pick < 60) begin
        logic [31:0] value;
        logic [ 3:0] strobe;
        logic        refused;
        value = random_word();
        if (random_below(4) == 0) value = '1;
        if (word.offset == OffsetClockCfg && random_below(2) == 0)
          value[4:0] = 5'(random_below(32));
        if (word.offset == OffsetCompCfg && random_below(2) == 0)
          value[11:0] = {4'(random_below(16)), 3'd0, 3'(random_below(8)), 2'(random_below(4))};
        strobe  = (random_below(2) == 0) ? 4'hF : 4'(random_below(16));
        refused = word.locked && lock_override;
        apb_write(word.offset, value, strobe, refused);
        if (!refused) begin
          config_model[word.offset] = model_write(word, config_model[word.offset], value, strobe);
        end
      end else begin
        apb_read(word.offset, data);
        expect_equal($sformatf("config 0x%03h", word.offset), data, config_model[word.offset]);
      end
      if (operation % 50 == 0) check_cfg();
    end
    lock_override = 1'b0;
    next_cycle();
    check_cfg();
  endtask

  task automatic test_settle();
    int values[$] = {0, 1, 7, 20, 21, 25, 31};
    int stored[$] = {1, 1, 7, 20, 20, 20, 20};
    logic [31:0] data;
    foreach (values[index]) begin
      apb_write(OffsetClockCfg, 32'h0000_0200 | 32'(values[index]));
      apb_read(OffsetClockCfg, data);
      expect_equal($sformatf("SETTLE written %0d", values[index]), 32'(data[4:0]),
                   32'(stored[index]));
      expect_equal("SETTLE in cfg", 32'(regs_cfg.settle), 32'(stored[index]));
    end
    apb_write(OffsetClockCfg, 32'h0000_0208);
    config_model[12'h028] = 32'h0000_0208;
  endtask

  task automatic test_ctrl();
    int starts_before;
    int aborts_before;
    logic [31:0] data;

    // Accepted start, then refused while busy
    start_permit  = 1'b1;
    starts_before = starts;
    apb_write(OffsetCtrl, 32'h1);
    expect_equal("start pulse", 32'(starts - starts_before), 32'd1);
    next_cycle();
    expect_equal("busy after start", 32'(busy_q), 32'd1);
    apb_write(OffsetCtrl, 32'h1, 4'hF, 1'b1);
    expect_equal("no start while busy", 32'(starts - starts_before), 32'd1);

    // Locked registers while busy, unlocked ones still work
    apb_write(OffsetPatterns, 32'h1234, 4'hF, 1'b1);
    apb_check(OffsetPatterns, config_model[12'h020]);
    apb_write(OffsetHistIndex, 32'h5);
    apb_check(OffsetHistIndex, 32'h5);

    // START with ABORT while busy: the write fails but the abort goes out
    aborts_before = aborts;
    apb_write(OffsetCtrl, 32'h3, 4'hF, 1'b1);
    expect_equal("abort from START+ABORT", 32'(aborts - aborts_before), 32'd1);
    apb_write(OffsetCtrl, 32'h2);
    expect_equal("abort pulse", 32'(aborts - aborts_before), 32'd2);
    end_session(RESULT_ABORTED, 4'b1000, 16'h0);
    apb_read(OffsetStatus, data);
    expect_equal("STATUS after abort", data, 32'h0000_4000 | (32'(RESULT_ABORTED) << 5));

    // START with ABORT while idle fails and starts nothing
    starts_before = starts;
    apb_write(OffsetCtrl, 32'h3, 4'hF, 1'b1);
    expect_equal("no start with ABORT", 32'(starts - starts_before), 32'd0);
    expect_equal("still idle", 32'(busy_q), 32'd0);

    // Strobe clear on byte 0 writes nothing
    apb_write(OffsetCtrl, 32'h1, 4'hE);
    expect_equal("no start without strobe", 32'(starts - starts_before), 32'd0);

    // Refused while the start is not allowed
    start_permit = 1'b0;
    apb_write(OffsetCtrl, 32'h1, 4'hF, 1'b1);
    sync_pll_lock  = 1'b0;
    sync_abort_pin = 1'b1;
    next_cycle();
    apb_read(OffsetStatus, data);
    expect_equal("STATUS pins", data & 32'h0000_4300, 32'h0000_0300);
    sync_pll_lock  = 1'b1;
    sync_abort_pin = 1'b0;
    start_permit   = 1'b1;
    next_cycle();
    apb_write(OffsetCtrl, 32'h1);
    expect_equal("start accepted again", 32'(starts - starts_before), 32'd1);
    end_session(RESULT_PASS, 4'b0000, 16'h0);
    idle(2);
  endtask

  task automatic test_parity();
    logic [31:0] data;
    int words[$] = {0, 5, 15, 16, 17};

    for (int word = 0; word < 18; word++) begin
      apb_write(12'(OffsetSeed0 + 4 * word), random_word());
    end
    apb_check(OffsetParityStatus, 32'h0);
    foreach (words[index]) begin
      apb_write(OffsetErrInject, 32'h8000_0000 | 32'(words[index]));
      apb_check(OffsetParityStatus, 32'h1 << words[index]);
      apb_read(OffsetStatus, data);
      expect_equal("STATUS.PARITY_ERROR", data & 32'h0000_4400, 32'h0000_0400);
      expect_equal("parity error out", 32'(regs_seq_parity_error), 32'h1);
      apb_write(OffsetCtrl, 32'h1, 4'hF, 1'b1);

      // A second flip restores the parity, and a rewrite recomputes it
      apb_write(OffsetErrInject, 32'h8000_0000 | 32'(words[index]));
      apb_check(OffsetParityStatus, 32'h0);
      apb_write(OffsetErrInject, 32'h8000_0000 | 32'(words[index]));
      apb_read(12'(OffsetSeed0 + 4 * words[index]), data);
      apb_write(12'(OffsetSeed0 + 4 * words[index]), data ^ 32'h0001_0000, 4'h4);
      apb_check(OffsetParityStatus, 32'h0);
    end

    // Index past 17, FLIP clear or its strobe clear do nothing
    apb_write(OffsetErrInject, 32'h8000_0012);
    apb_write(OffsetErrInject, 32'h8000_001F);
    apb_write(OffsetErrInject, 32'h0000_0003);
    apb_write(OffsetErrInject, 32'h8000_0003, 4'h7);
    apb_check(OffsetParityStatus, 32'h0);

    // Accepted during a session too
    lock_override = 1'b1;
    apb_write(OffsetErrInject, 32'h8000_0002);
    apb_check(OffsetParityStatus, 32'h4);
    apb_write(12'h208, 32'h0, 4'hF, 1'b1);
    lock_override = 1'b0;
    apb_write(OffsetErrInject, 32'h8000_0002);
    apb_check(OffsetParityStatus, 32'h0);
    for (int word = 0; word < 18; word++) begin
      apb_read(12'(OffsetSeed0 + 4 * word), data);
      config_model[12'(OffsetSeed0+4*word)] = data;
    end
    check_cfg();
  endtask

  task automatic test_status_reads();
    int hist_reads_before;
    fail_entry_t entry;
    logic [31:0] data;
    int pops_before;

    status_load_pattern = 16'hBEEF;
    status_intervals_voted = 16'h0123;
    status_hist_count = 8'd77;
    status_hist_unrecorded = 1'b1;
    status_hist_no_majority = {32'hDEAD_0003, 32'hCAFE_0002, 32'h1234_0001, 32'h8000_0000};
    status_hist_data = 64'h0BAD_F00D_600D_CAFE;
    status_dropped = 16'hABCD;
    status_overflow = 1'b1;
    status_no_majority = 1'b1;
    for (int cluster = 0; cluster < 16; cluster++) begin
      status_first_fail[cluster] = '{
          valid: cluster[0],
          pattern: 16'(cluster * 1000 + 7),
          shift: 8'(cluster * 13)
      };
      status_vote_fail[cluster] = '{valid: cluster[1], interval: 10'(cluster * 60 + 3)};
    end
    for (int partition = 0; partition < 17; partition++) begin
      misr_signature[partition] = 32'h1000_0000 * 32'(partition % 16) + 32'(partition);
    end
    next_cycle();

    apb_read(OffsetStatus, data);
    expect_equal("STATUS bits 11 to 13", data & 32'h0000_3800, 32'h0000_3800);
    apb_check(OffsetProgress, 32'h0123_BEEF);
    apb_check(OffsetHistStatus, 32'h0000_014D);
    apb_check(OffsetHistDataLo, 32'h600D_CAFE);
    apb_check(OffsetHistDataHi, 32'h0BAD_F00D);
    apb_check(OffsetHistNoMajority0, 32'h8000_0000);
    apb_check(12'h088, 32'h1234_0001);
    apb_check(12'h08C, 32'hCAFE_0002);
    apb_check(12'h090, 32'hDEAD_0003);
    for (int cluster = 0; cluster < 16; cluster++) begin
      apb_check(12'(OffsetFirstFail0 + 4 * cluster), {
                cluster[0], 7'd0, 16'(cluster * 1000 + 7), 8'(cluster * 13)});
      apb_check(12'(OffsetVoteFail0 + 4 * cluster), {cluster[1], 21'd0, 10'(cluster * 60 + 3)});
    end
    for (int partition = 0; partition < 17; partition++) begin
      apb_check(12'(OffsetSignature0 + 4 * partition), misr_signature[partition]);
    end

    // Fail FIFO: empty reads give 0 and pop nothing
    pops_before = pops;
    apb_check(OffsetFailStatus, 32'hABCD_0000);
    apb_check(OffsetFailEntryLo, 32'h0);
    apb_check(OffsetFailEntryHi, 32'h0);
    expect_equal("no pop when empty", 32'(pops - pops_before), 32'd0);

    for (int index = 0; index < 3; index++) begin
      entry = '{
          no_majority: index[0],
          cluster: 4'(index * 5 + 1),
          mismatch: 16'(index * 4099 + 1),
          shift: 8'(index * 77 + 2),
          pattern: 16'(index * 9001 + 3)
      };
      fifo_model.push_back(entry);
    end
    for (int index = 0; index < 3; index++) begin
      apb_check(OffsetFailStatus, 32'hABCD_0000 | 32'(3 - index));
      apb_check(OffsetFailEntryLo, {
                1'b1, 2'd0, index[0], 4'(index * 5 + 1), 8'(index * 77 + 2), 16'(index * 4099 + 1)
                });
      expect_equal("LO read does not pop", 32'(pops - pops_before), 32'(index));
      apb_check(OffsetFailEntryHi, {1'b1, 15'd0, 16'(index * 9001 + 3)});
      expect_equal("HI read pops", 32'(pops - pops_before), 32'(index + 1));
    end
    apb_check(OffsetFailEntryHi, 32'h0);
    expect_equal("pops", 32'(pops - pops_before), 32'd3);

    // History index write pulses the read with the written index
    hist_reads_before = hist_reads;
    apb_write(OffsetHistIndex, 32'h0000_0055);
    expect_equal("hist read index", 32'(last_hist_index), 32'h55);
    apb_write(OffsetHistIndex, 32'h0000_FF22, 4'h2);
    expect_equal("hist index kept without strobe", 32'(last_hist_index), 32'h55);
    apb_check(OffsetHistIndex, 32'h55);
    apb_write(OffsetHistIndex, 32'h0000_00FF);
    apb_check(OffsetHistIndex, 32'h7F);
    expect_equal("hist reads", 32'(hist_reads - hist_reads_before), 32'd3);
    config_model[12'h074] = 32'h7F;

    status_overflow = 1'b0;
    status_no_majority = 1'b0;
    status_hist_unrecorded = 1'b0;
  endtask

  task automatic test_reporting();
    logic [31:0] data;

    apb_write(OffsetError, 32'hF);
    apb_write(OffsetIrqStatus, 32'h1);
    apb_write(OffsetFence, 32'hFFFF);
    apb_write(OffsetCounterClear, 32'hF);

    // Sticky errors, done flag and fence
    apb_write(OffsetIrqEnable, 32'h0000_0011);
    config_model[12'h018] = 32'h11;
    start_permit = 1'b1;
    apb_write(OffsetCtrl, 32'h1);
    idle(1);
    end_session(RESULT_FAIL, 4'b0001, 16'h0104);
    idle(1);
    apb_check(OffsetError, 32'h1);
    apb_check(OffsetIrqStatus, 32'h1);
    apb_check(OffsetFence, 32'h0104);
    expect_equal("alarm", 32'(lbist_soc_alarm), 32'h1);
    expect_equal("fence out", 32'(lbist_soc_fence), 32'h0104);
    expect_equal("irq", 32'(lbist_soc_irq), 32'h1);

    apb_write(OffsetCtrl, 32'h1);
    idle(1);
    end_session(RESULT_ABORTED, 4'b1110, 16'h8000);
    idle(1);
    apb_check(OffsetError, 32'hF);
    apb_check(OffsetFence, 32'h8104);
    apb_check(OffsetCountRun, 32'd2);
    apb_check(OffsetCountFail, 32'd1);
    apb_check(OffsetCountAbort, 32'd1);

    // W1C with strobes: the byte without a strobe counts as 0
    apb_write(OffsetFence, 32'h8100, 4'h1);
    apb_check(OffsetFence, 32'h8104);
    apb_write(OffsetFence, 32'h8004, 4'h2);
    apb_check(OffsetFence, 32'h0104);
    apb_write(OffsetError, 32'h0000_0003);
    apb_check(OffsetError, 32'hC);
    apb_write(OffsetIrqStatus, 32'h1);
    apb_check(OffsetIrqStatus, 32'h0);
    idle(1);
    expect_equal("irq after clears", 32'(lbist_soc_irq), 32'h0);
    apb_write(OffsetIrqEnable, 32'h0000_0008);
    config_model[12'h018] = 32'h08;
    idle(1);
    expect_equal("irq from ABORT class", 32'(lbist_soc_irq), 32'h1);
    apb_write(OffsetError, 32'hF);
    apb_write(OffsetFence, 32'hFFFF);
    idle(1);
    expect_equal("irq cleared", 32'(lbist_soc_irq), 32'h0);
    expect_equal("alarm cleared", 32'(lbist_soc_alarm), 32'h0);

    // A set and a clear in the same cycle: the set wins
    apb_write(OffsetCtrl, 32'h1);
    idle(1);
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = OffsetError;
    apb_pwdata = 32'h1;
    apb_pstrb = 4'hF;
    apb_penable = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    end_session(RESULT_FAIL, 4'b0001, 16'h0002);
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_check(OffsetError, 32'h1);

    // Counter clear wins over an increment in the same cycle
    apb_write(OffsetCtrl, 32'h1);
    idle(1);
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = OffsetCounterClear;
    apb_pwdata = 32'h2;
    apb_pstrb = 4'hF;
    apb_penable = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    end_session(RESULT_FAIL, 4'b0001, 16'h0000);
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_check(OffsetCountFail, 32'd0);
    apb_check(OffsetCountRun, 32'd4);
    apb_write(OffsetCounterClear, 32'hF);
    apb_check(OffsetCountRun, 32'd0);
    apb_check(OffsetCountAbort, 32'd0);
    apb_write(OffsetError, 32'hF);
    apb_write(OffsetIrqStatus, 32'h1);
    apb_read(OffsetFence, data);
    apb_write(OffsetFence, data);
  endtask

  task automatic test_scheduler();
    int skip_start_cycle;
    int skip_stop_cycle;
    int starts_before;
    int sched_starts_before;
    int periods[$] = {1, 2, 3, 7, 100};
    logic [31:0] data;

    // Attempt timing, with starts that never leave idle
    sessions_stay_idle = 1'b1;
    start_permit = 1'b1;
    foreach (periods[index]) begin
      int write_cycle;
      sched_cycles.delete();
      apb_write(OffsetSchedPeriod, 32'(periods[index]));
      write_cycle = last_serve_cycle;
      idle(4 * periods[index] + 3);
      apb_write(OffsetSchedPeriod, 32'h0);
      checks++;
      if (sched_cycles.size() < 4) begin
        fail($sformatf("period %0d: %0d attempts", periods[index], sched_cycles.size()));
      end else begin
        expect_equal($sformatf("period %0d first attempt", periods[index]),
                     32'(sched_cycles[0] - write_cycle), 32'(periods[index]));
        for (int attempt = 1; attempt < sched_cycles.size(); attempt++) begin
          expect_equal($sformatf("period %0d spacing", periods[index]),
                       32'(sched_cycles[attempt] - sched_cycles[attempt-1]), 32'(periods[index]));
        end
      end
    end
    sched_cycles.delete();
    idle(20);
    expect_equal("no attempt after period 0", 32'(sched_cycles.size()), 32'd0);

    // A rewrite restarts the count
    apb_write(OffsetSchedPeriod, 32'd10);
    idle(5);
    apb_write(OffsetSchedPeriod, 32'd10);
    begin
      int write_cycle;
      write_cycle = last_serve_cycle;
      idle(12);
      expect_equal("restart attempts", 32'(sched_cycles.size()), 32'd1);
      if (sched_cycles.size() != 0) begin
        expect_equal("restart first attempt", 32'(sched_cycles[0] - write_cycle), 32'd10);
      end
    end
    apb_write(OffsetSchedPeriod, 32'h0);
    apb_check(OffsetCountSkip, 32'd0);
    sessions_stay_idle = 1'b0;

    // Skips while a start is not allowed
    start_permit = 1'b0;
    apb_write(OffsetSchedPeriod, 32'd5);
    skip_start_cycle = last_serve_cycle;
    idle(51);
    apb_write(OffsetSchedPeriod, 32'd0, 4'h1);
    skip_stop_cycle = last_serve_cycle;
    apb_read(OffsetCountSkip, data);
    expect_equal("skips at period 5", data, 32'((skip_stop_cycle - skip_start_cycle) / 5));
    apb_write(OffsetCounterClear, 32'h8);

    // A scheduler start locks a write in the same cycle, then the session locks. The
    // PATTERNS write is served six cycles after the SCHED_PERIOD write.
    start_permit = 1'b1;
    apb_write(OffsetSchedPeriod, 32'd6);
    apb_read(OffsetPatterns, data);
    apb_write(OffsetPatterns, 32'h0000_0777, 4'hF, 1'b1);
    expect_equal("scheduler start", 32'(busy_q), 32'd1);
    apb_write(OffsetSchedPeriod, 32'd0);
    end_session(RESULT_PASS, 4'b0000, 16'h0);
    apb_check(OffsetPatterns, config_model[12'h020]);

    // An APB start and a scheduler attempt meet: one start and a skip, then one more
    // skip at the next attempt, which meets the write that stops the scheduler. Accesses
    // in a row are served three cycles apart, as are the attempts.
    starts_before = starts;
    sched_starts_before = sched_starts;
    apb_write(OffsetSchedPeriod, 32'd3);
    apb_write(OffsetCtrl, 32'h1);
    apb_write(OffsetSchedPeriod, 32'd0);
    apb_check(OffsetCountSkip, 32'd2);
    expect_equal("APB start beside the attempt", 32'(starts - starts_before), 32'd1);
    expect_equal("no scheduler start", 32'(sched_starts - sched_starts_before), 32'd0);
    end_session(RESULT_PASS, 4'b0000, 16'h0);
    apb_write(OffsetCounterClear, 32'hF);
    apb_write(OffsetIrqStatus, 32'h1);
  endtask

  task automatic test_tap();
    logic [31:0] data;
    logic error;
    int taken_cycle;
    int apb_cycle;

    // A TAP request that meets an APB access waits one cycle
    fork
      begin
        apb_read(12'h000, data);
        apb_cycle = last_serve_cycle;
      end
      begin
        logic [31:0] tap_data;
        next_cycle();
        tap_transfer(1'b0, OffsetPatterns, 32'h0, tap_data, error, taken_cycle);
        expect_equal("TAP read", tap_data, config_model[12'h020]);
      end
    join
    expect_equal("APB read beside TAP", data, IdValue);
    expect_equal("TAP served after APB", 32'(taken_cycle - apb_cycle), 32'd1);

    // TAP writes follow the same rules
    tap_transfer(1'b1, OffsetPatterns, 32'h0000_0042, data, error, taken_cycle);
    expect_equal("TAP write error", 32'(error), 32'd0);
    config_model[12'h020] = 32'h42;
    apb_check(OffsetPatterns, 32'h42);
    tap_transfer(1'b1, 12'h04C, 32'h1, data, error, taken_cycle);
    expect_equal("TAP unmapped error", 32'(error), 32'd1);
    lock_override = 1'b1;
    tap_transfer(1'b1, OffsetPatterns, 32'h0000_0043, data, error, taken_cycle);
    expect_equal("TAP locked error", 32'(error), 32'd1);
    lock_override = 1'b0;
    apb_check(OffsetPatterns, 32'h42);
  endtask

  // ERROR.PARITY is set when a bit of PARITY_STATUS rises, in any phase
  task automatic test_parity_class();
    logic [31:0] data;

    apb_write(OffsetError, 32'hF);
    apb_write(OffsetIrqEnable, 32'h0000_0002);
    apb_check(OffsetError, 32'h0);

    // While idle: the alarm rises one edge after the parity bit, and the interrupt with it.
    // The bit rises at the serve edge, one edge before the write completes.
    fork
      apb_write(OffsetErrInject, 32'h8000_0003);
      begin
        idle(2);
        expect_equal("alarm in the cycle the bit rises", 32'(lbist_soc_alarm), 32'h0);
      end
    join
    expect_equal("alarm one cycle later", 32'(lbist_soc_alarm), 32'h2);
    expect_equal("irq with the parity class", 32'(lbist_soc_irq), 32'h1);
    apb_check(OffsetError, 32'h2);

    // A standing error cleared by software stays cleared
    apb_write(OffsetError, 32'h2);
    idle(5);
    apb_check(OffsetError, 32'h0);
    expect_equal("irq after the clear", 32'(lbist_soc_irq), 32'h0);

    // Another word rises beside the standing one
    apb_write(OffsetErrInject, 32'h8000_0011);
    apb_check(OffsetError, 32'h2);
    apb_write(OffsetError, 32'h2);

    // A word whose error goes away and comes back
    apb_write(OffsetErrInject, 32'h8000_0003);
    apb_check(OffsetError, 32'h0);
    apb_check(OffsetParityStatus, 32'h0002_0000);
    apb_write(OffsetErrInject, 32'h8000_0003);
    apb_check(OffsetError, 32'h2);
    apb_write(OffsetError, 32'h2);

    // Rewriting a word clears its error without setting the class
    apb_read(12'h20C, data);
    apb_write(12'h20C, data);
    apb_read(12'h244, data);
    apb_write(12'h244, data);
    apb_check(OffsetParityStatus, 32'h0);
    apb_check(OffsetError, 32'h0);

    // During a session too, from either master
    lock_override = 1'b1;
    apb_write(OffsetErrInject, 32'h8000_0005);
    apb_check(OffsetError, 32'h2);
    apb_write(OffsetError, 32'h2);
    apb_write(OffsetErrInject, 32'h8000_0005);
    if (HYBRID) begin
      logic error;
      int   taken_cycle;
      tap_transfer(1'b1, OffsetErrInject, 32'h8000_0000, data, error, taken_cycle);
      expect_equal("TAP ERR_INJECT error", 32'(error), 32'd0);
      apb_check(OffsetError, 32'h2);
      apb_write(OffsetError, 32'h2);
      apb_write(OffsetErrInject, 32'h8000_0000);
    end
    lock_override = 1'b0;
    apb_check(OffsetParityStatus, 32'h0);
    apb_check(OffsetError, 32'h0);
    apb_write(OffsetIrqEnable, 32'h0);
    config_model[12'h018] = 32'h0;
  endtask

  // Fail entry reads through the holding register of one master
  task automatic push_entries(input int count, input int base);
    for (int index = 0; index < count; index++) begin
      fifo_model.push_back('{no_majority: 1'b0, cluster: 4'(base + index),
                           mismatch: 16'(32'h1111 * (base + index + 1)),
                           shift: 8'(base + 3 * index), pattern: 16'(32'h0100 + base + index)});
    end
  endtask

  function automatic logic [31:0] lo_word(input fail_entry_t entry);
    return {1'b1, 2'd0, entry.no_majority, entry.cluster, entry.shift, entry.mismatch};
  endfunction

  task automatic pulse_seed_phase();
    seed_phase = 1'b1;
    next_cycle();
    seed_phase = 1'b0;
  endtask

  task automatic test_fail_entry_copies();
    fail_entry_t entry;
    logic [31:0] data;
    int pops_before;

    fifo_model.delete();
    pops_before = pops;

    // LO then HI, as in the single-master case
    push_entries(2, 0);
    entry = fifo_model[0];
    apb_check(OffsetFailEntryLo, lo_word(entry));
    apb_check(OffsetFailEntryHi, {1'b1, 15'd0, entry.pattern});
    expect_equal("LO then HI pops once", 32'(pops - pops_before), 32'd1);

    // HI alone pops the head
    entry = fifo_model[0];
    apb_check(OffsetFailEntryHi, {1'b1, 15'd0, entry.pattern});
    expect_equal("HI alone pops", 32'(pops - pops_before), 32'd2);

    // A LO read on an empty FIFO leaves no copy, so a HI read after a push pops the push
    apb_check(OffsetFailEntryLo, 32'h0);
    push_entries(1, 5);
    entry = fifo_model[0];
    apb_check(OffsetFailEntryHi, {1'b1, 15'd0, entry.pattern});
    expect_equal("HI after an empty LO pops", 32'(pops - pops_before), 32'd3);

    // The clear in SEED between LO and HI counts as a pop
    push_entries(2, 8);
    entry = fifo_model[0];
    apb_check(OffsetFailEntryLo, lo_word(entry));
    pulse_seed_phase();
    push_entries(1, 12);
    apb_check(OffsetFailEntryHi, {1'b0, 15'd0, entry.pattern});
    expect_equal("no pop after a clear", 32'(pops - pops_before), 32'd3);
    expect_equal("entries after the clear", 32'(fifo_model.size()), 32'd1);

    // A LO read in the SEED cycle copies an entry that the clear removes
    apb_psel = 1'b1;
    apb_pwrite = 1'b0;
    apb_paddr = OffsetFailEntryLo;
    apb_penable = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    seed_phase  = 1'b1;
    next_cycle();
    seed_phase = 1'b0;
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    push_entries(1, 14);
    apb_read(OffsetFailEntryHi, data);
    expect_equal("HI after a LO in the SEED cycle", data, {1'b0, 15'd0, 16'(16'h0100 + 12)});
    expect_equal("no pop after a LO in the SEED cycle", 32'(pops - pops_before), 32'd3);
    apb_check(OffsetFailEntryHi, {1'b1, 15'd0, 16'(16'h0100 + 14)});
    fifo_model.delete();
  endtask

  // Both masters interleaved on the fail FIFO and the history
  task automatic tap_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic error;
    int taken_cycle;
    tap_transfer(1'b0, addr, 32'h0, data, error, taken_cycle);
    expect_equal($sformatf("TAP read 0x%03h error", addr), 32'(error), 32'd0);
    expect_equal($sformatf("TAP read 0x%03h", addr), data, expected);
  endtask

  task automatic tap_write(input logic [11:0] addr, input logic [31:0] value,
                           input logic expect_error = 1'b0);
    logic [31:0] data;
    logic error;
    int taken_cycle;
    tap_transfer(1'b1, addr, value, data, error, taken_cycle);
    expect_equal($sformatf("TAP write 0x%03h error", addr), 32'(error), 32'(expect_error));
  endtask

  task automatic test_two_masters();
    fail_entry_t first;
    fail_entry_t second;
    fail_entry_t third;
    int pops_before;
    int starts_before;
    int hist_reads_before;

    fifo_model.delete();
    pops_before = pops;
    push_entries(4, 0);
    first  = fifo_model[0];
    second = fifo_model[1];
    third  = fifo_model[2];

    // Both read LO of the first entry, APB pops it, and the TAP's HI returns its own copy
    // without a pop
    apb_check(OffsetFailEntryLo, lo_word(first));
    tap_check(OffsetFailEntryLo, lo_word(first));
    apb_check(OffsetFailEntryHi, {1'b1, 15'd0, first.pattern});
    tap_check(OffsetFailEntryHi, {1'b0, 15'd0, first.pattern});
    expect_equal("one pop for two HI reads", 32'(pops - pops_before), 32'd1);

    // The other way round on the second entry
    tap_check(OffsetFailEntryLo, lo_word(second));
    apb_check(OffsetFailEntryLo, lo_word(second));
    tap_check(OffsetFailEntryHi, {1'b1, 15'd0, second.pattern});
    apb_check(OffsetFailEntryHi, {1'b0, 15'd0, second.pattern});
    expect_equal("second entry popped once", 32'(pops - pops_before), 32'd2);

    // A TAP HI without a copy pops the head, and an APB copy of it is then out of date
    apb_check(OffsetFailEntryLo, lo_word(third));
    tap_check(OffsetFailEntryHi, {1'b1, 15'd0, third.pattern});
    apb_check(OffsetFailEntryHi, {1'b0, 15'd0, third.pattern});
    expect_equal("third entry popped once", 32'(pops - pops_before), 32'd3);
    expect_equal("one entry left", 32'(fifo_model.size()), 32'd1);
    fifo_model.delete();

    // History: each master has its own index and data
    hist_reads_before = hist_reads;
    apb_write(OffsetHistIndex, 32'h0000_0005);
    expect_equal("APB history read master", 32'(last_hist_master), 32'(MASTER_APB));
    tap_write(OffsetHistIndex, 32'h0000_0009);
    expect_equal("TAP history read index", 32'(last_hist_index), 32'h9);
    expect_equal("TAP history read master", 32'(last_hist_master), 32'(MASTER_TAP));
    expect_equal("history reads", 32'(hist_reads - hist_reads_before), 32'd2);
    apb_check(OffsetHistIndex, 32'h5);
    tap_check(OffsetHistIndex, 32'h9);
    status_hist_data = 64'h1111_2222_3333_4444;
    status_hist_data_tap = 64'h5555_6666_7777_8888;
    apb_check(OffsetHistDataLo, 32'h3333_4444);
    tap_check(OffsetHistDataLo, 32'h7777_8888);
    tap_check(OffsetHistDataHi, 32'h5555_6666);
    apb_check(OffsetHistDataHi, 32'h1111_2222);
    apb_write(OffsetHistIndex, config_model[12'h074]);
    apb_write(OffsetHistIndex, 32'h0000_00F3, 4'h1);
    tap_check(OffsetHistIndex, 32'h9);
    apb_check(OffsetHistIndex, 32'h73);
    config_model[12'h074] = 32'h73;

    // A TAP start under the rules of APB, and locking of the compressed configuration
    starts_before = starts;
    start_permit = 1'b1;
    tap_write(OffsetCtrl, 32'h1);
    expect_equal("TAP start", 32'(starts - starts_before), 32'd1);
    idle(1);
    tap_write(OffsetCtrl, 32'h1, 1'b1);
    apb_write(OffsetCtrl, 32'h1, 4'hF, 1'b1);
    tap_write(OffsetCompCfg, 32'h1, 1'b1);
    apb_write(OffsetChanClusterEnable, 32'h1, 4'hF, 1'b1);
    expect_equal("no start while busy", 32'(starts - starts_before), 32'd1);
    end_session(RESULT_FAIL, 4'b0001, 16'h0);
    idle(2);
    expect_equal("TAP status busy", 32'(regs_cdc_status.busy), 32'd0);
    expect_equal("TAP status phase", 32'(regs_cdc_status.phase), 32'(PHASE_IDLE));
    expect_equal("TAP status result", 32'(regs_cdc_status.result), 32'(RESULT_FAIL));
    expect_equal("TAP status errors", 32'(regs_cdc_status.errors), 32'h1);
    expect_equal("TAP status start allowed", 32'(regs_cdc_status.start_allowed), 32'd1);
    tap_write(OffsetCtrl, 32'h3, 1'b1);
    expect_equal("no start with ABORT", 32'(starts - starts_before), 32'd1);

    // The compressed configuration saturates as stored
    tap_write(OffsetCompCfg, 32'hFFFF_FFFF);
    tap_check(OffsetCompCfg, 32'h0000_0F13);
    apb_write(OffsetCompCfg, 32'h0000_0208);
    apb_check(OffsetCompCfg, 32'h0000_0408);
    apb_write(OffsetCompCfg, 32'h0000_0503);
    apb_check(OffsetCompCfg, 32'h0000_0503);
    config_model[OffsetCompCfg] = 32'h0000_0503;
    check_cfg();
    apb_write(OffsetError, 32'hF);
    apb_write(OffsetIrqStatus, 32'h1);
  endtask

  // Random reads of the fail FIFO by both masters against a model of the copy rules
  task automatic test_fail_entry_random();
    logic copy_valid[2];
    logic copy_stale[2];
    pattern_t copy_pattern[2];
    int pops_before;
    int entries;

    fifo_model.delete();
    copy_valid = '{1'b0, 1'b0};
    copy_stale = '{1'b0, 1'b0};
    copy_pattern = '{16'h0, 16'h0};
    entries = 0;
    for (int operation = 0; operation < 400; operation++) begin
      int unsigned pick;
      int master;
      logic [31:0] expected;
      logic [31:0] data;
      logic error;
      int taken_cycle;
      logic pop;
      pick   = random_below(100);
      master = HYBRID ? int'(random_below(2)) : 0;
      if (pick < 25) begin
        push_entries(int'(random_below(3)), entries);
        entries += 3;
        continue;
      end
      if (pick < 28) begin
        pulse_seed_phase();
        copy_stale = '{1'b1, 1'b1};
        continue;
      end
      pop = 1'b0;
      if (pick < 64) begin
        expected = (fifo_model.size() != 0) ? lo_word(fifo_model[0]) : 32'h0;
        copy_valid[master] = (fifo_model.size() != 0);
        copy_stale[master] = 1'b0;
        if (fifo_model.size() != 0) copy_pattern[master] = fifo_model[0].pattern;
        pops_before = pops;
        if (master == 0) apb_read(OffsetFailEntryLo, data);
        else tap_transfer(1'b0, OffsetFailEntryLo, 32'h0, data, error, taken_cycle);
      end else begin
        if (copy_valid[master]) begin
          pop = !copy_stale[master];
          expected = {pop, 15'd0, copy_pattern[master]};
        end else begin
          pop = (fifo_model.size() != 0);
          expected = pop ? {1'b1, 15'd0, fifo_model[0].pattern} : 32'h0;
        end
        copy_valid[master] = 1'b0;
        if (pop) copy_stale = '{1'b1, 1'b1};
        pops_before = pops;
        if (master == 0) apb_read(OffsetFailEntryHi, data);
        else tap_transfer(1'b0, OffsetFailEntryHi, 32'h0, data, error, taken_cycle);
      end
      expect_equal($sformatf("random fail read %0d by master %0d", operation, master), data,
                   expected);
      expect_equal("random fail read pops", 32'(pops - pops_before), 32'(pop));
    end
    fifo_model.delete();
  endtask

  task automatic test_reset();
    logic [31:0] data;
    logic error;
    int release_cycles;
    int setup_cycle;

    // Reset in the middle of a transfer: PREADY stays low through reset and release
    apb_write(OffsetPatterns, 32'h0000_0555);
    apb_write(OffsetIrqEnable, 32'h1F);
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = OffsetReseedCfg;
    apb_pwdata = 32'h0000_0033;
    apb_pstrb = 4'hF;
    apb_penable = 1'b0;
    #(HalfPeriod / 2);
    rst_core_n = 1'b0;
    next_cycle();
    apb_penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      expect_equal("pready in reset", 32'(apb_pready), 32'd0);
    end
    rst_core_n = 1'b1;
    reset_config_model();
    fifo_model.delete();

    // The waiting access is served in the first cycle after reset, with its own address,
    // and completes once PREADY rises at the fourth edge after the release.
    release_cycles = 0;
    do begin
      @(negedge clk);
      error = apb_pslverr;
      if (apb_pready) break;
      release_cycles++;
    end while (release_cycles < 10);
    expect_equal("release cycles with pready low", 32'(release_cycles), 32'd3);
    expect_equal("first write after reset error", 32'(error), 32'd0);
    next_cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    config_model[12'h02C] = 32'h33;
    apb_check(OffsetPatterns, 32'h0000_0FFF);
    apb_check(OffsetIrqEnable, 32'h0);
    apb_check(OffsetReseedCfg, 32'h33);
    check_cfg();

    // A setup phase in the first cycle after reset ends
    rst_core_n = 1'b0;
    idle(2);
    @(negedge clk);
    rst_core_n = 1'b1;
    next_cycle();
    next_cycle();
    setup_cycle = cycle;
    apb_transfer(1'b1, OffsetReseedCfg, 32'h0000_0021, 4'hF, data, error);
    expect_equal("write in the first cycle after reset", 32'(error), 32'h0);
    expect_equal("three-cycle access after reset", 32'(last_access_cycle - setup_cycle), 32'd2);
    config_model[12'h02C] = 32'h21;
    apb_check(OffsetReseedCfg, 32'h21);
    apb_check(12'h000, IdValue);
  endtask

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_regs HYBRID=%0d: watchdog after %0d cycles", HYBRID, WatchdogCycles);
    $fatal(1);
  end

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    random_state = SEED;
    pops = 0;
    starts = 0;
    aborts = 0;
    sched_starts = 0;
    hist_reads = 0;
    last_hist_index = '0;
    start_permit = 1'b1;
    lock_override = 1'b0;
    sessions_stay_idle = 1'b0;
    done_pulse = 1'b0;
    done_result = RESULT_NONE;
    done_errors = '0;
    done_failed = '0;
    last_result = RESULT_NONE;
    status_load_pattern = '0;
    status_intervals_voted = '0;
    status_hist_count = '0;
    status_hist_unrecorded = 1'b0;
    status_hist_no_majority = '0;
    status_hist_data = '0;
    status_hist_data_tap = '0;
    seed_phase = 1'b0;
    last_hist_master = MASTER_APB;
    status_dropped = '0;
    status_overflow = 1'b0;
    status_no_majority = 1'b0;
    status_first_fail = '0;
    status_vote_fail = '0;
    misr_signature = '0;
    sync_abort_pin = 1'b0;
    sync_pll_lock = 1'b1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    tap_regs_req = '0;
    build_config_table();
    reset_config_model();

    rst_core_n = 1'b1;
    #1 rst_core_n = 1'b0;
    idle(3);
    @(negedge clk);
    rst_core_n = 1'b1;
    idle(3);

    test_reset_values();
    test_read_only();
    test_settle();
    test_random_config();
    test_ctrl();
    test_parity();
    test_status_reads();
    test_reporting();
    test_scheduler();
    test_parity_class();
    test_fail_entry_copies();
    if (HYBRID) begin
      test_tap();
      test_two_masters();
    end
    test_fail_entry_random();
    test_reset();

    if (errors == 0) begin
      $display("PASS wkl_regs HYBRID=%0d: %0d checks", HYBRID, checks);
    end else begin
      $display("FAIL wkl_regs HYBRID=%0d: %0d of %0d checks failed", HYBRID, errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
