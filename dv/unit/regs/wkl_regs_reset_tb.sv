// Four-state reset check of register access and reporting, for Icarus
module wkl_regs_reset_tb;
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam logic [31:0] IdValue = 32'h574B_4C01;

  logic clk;
  logic rst_core_n;
  logic rst_n;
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
  reg_rsp_t regs_tap_rsp;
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
  report_status_t report_regs_status;
  logic report_seq_sched_start;
  logic report_regs_sched_allowed;
  logic lbist_soc_irq;
  logic [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm;
  logic [NUM_CLUSTERS-1:0] lbist_soc_fence;
  seq_status_t seq_regs_status;
  int errors;

  // Idle sequencer and comparator status, start allowed
  initial begin
    seq_regs_status = '0;
    seq_regs_status.start_allowed = 1'b1;
  end

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  wkl_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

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

  wkl_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_regs_req           (apb_regs_req),
      .regs_apb_rsp           (regs_apb_rsp),
      .tap_regs_req           ('0),
      .regs_tap_rsp           (regs_tap_rsp),
      .sync_abort_pin         (1'b0),
      .sync_pll_lock          (1'b1),
      .report_regs_sched_allowed(report_regs_sched_allowed),
      .seq_regs_status        (seq_regs_status),
      .cmp_regs_status        ('0),
      .report_regs_status     (report_regs_status),
      .misr_regs_signature    ('0),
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
      .seq_report_event       ('0),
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

  task automatic check_known(input string what, input logic [1023:0] value);
    if ($isunknown(value)) begin
      errors++;
      $display("FAIL wkl_regs reset: %s is unknown at %0t", what, $time);
    end
  endtask

  task automatic check_outputs();
    check_known("apb_pready", 1024'(apb_pready));
    check_known("apb_prdata", 1024'(apb_prdata));
    check_known("apb_pslverr", 1024'(apb_pslverr));
    check_known("regs_cfg", 1024'(regs_cfg[1023:0]));
    check_known("regs_cfg seeds", 1024'(regs_cfg[$bits(cfg_t)-1:1024]));
    check_known(
        "session controls", 1024'({
        regs_seq_start, regs_seq_abort, regs_seq_parity_error, regs_seq_config_ok, regs_seq_hist_read, regs_cmp_fifo_pop
        }));
    check_known("parity rise and history master", 1024'({
                regs_report_parity_rise, regs_seq_hist_master}));
    check_known("TAP status", 1024'(regs_cdc_status));
    // The forwarded IRQ_ENABLE and SCHED_PERIOD values come from the captured write data,
    // which stays unknown until the first setup phase, and count only with their enables.
    check_known("report write enables", 1024'({
                regs_report_write.error_clear,
                regs_report_write.done_clear,
                regs_report_write.irq_enable_write,
                regs_report_write.fence_clear,
                regs_report_write.sched_period_write,
                regs_report_write.counter_clear
                }));
    check_known("report status", 1024'(report_regs_status));
    check_known("scheduler start", 1024'({report_seq_sched_start, report_regs_sched_allowed}));
    check_known("irq, alarm and fence", 1024'({lbist_soc_irq, lbist_soc_alarm, lbist_soc_fence}));
  endtask

  // Reads every word of the window, back to back
  task automatic read_window();
    for (int offset = 0; offset < 4096; offset += 4) begin
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = 12'(offset);
      @(posedge clk);
      #1 apb_penable = 1'b1;
      @(negedge clk);
      if (apb_pready !== 1'b0) begin
        errors++;
        $display("FAIL wkl_regs reset: pready %b in the wait cycle at offset 0x%03h", apb_pready, offset);
      end
      @(posedge clk);
      @(negedge clk);
      if (apb_pready !== 1'b1) begin
        errors++;
        $display("FAIL wkl_regs reset: pready %b at offset 0x%03h", apb_pready, offset);
      end
      check_known($sformatf("read data at 0x%03h", offset), 1024'(apb_prdata));
      check_known($sformatf("pslverr at 0x%03h", offset), 1024'(apb_pslverr));
      if (offset == 0 && apb_prdata !== IdValue) begin
        errors++;
        $display("FAIL wkl_regs reset: ID reads 0x%08h", apb_prdata);
      end
      @(posedge clk);
      #1;
    end
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  initial begin
    errors = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;

    // Every flop starts unknown, and the asynchronous reset must make the outputs known
    rst_core_n = 1'bx;
    #2 rst_core_n = 1'b0;
    #1 check_outputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    check_outputs();
    if (apb_pready !== 1'b0) begin
      errors++;
      $display("FAIL wkl_regs reset: pready %b in reset", apb_pready);
    end
    rst_core_n = 1'b1;
    repeat (3) @(posedge clk);
    #1 check_outputs();
    read_window();
    repeat (2) @(posedge clk);
    #1 check_outputs();

    if (errors == 0) $display("PASS wkl_regs reset: outputs known from reset on");
    else begin
      $display("FAIL wkl_regs reset: %0d unknown outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
