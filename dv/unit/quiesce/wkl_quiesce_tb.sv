// Unit test for wkl_quiesce with a behavioural sequencer and accelerator
//
// Sessions run through the phases with random acknowledge delays, quiesce timeouts,
// aborts in every phase and random compressed and ISO_OFF settings. The wrapper cells,
// isolation, write block, request and the reset release edges are checked against the
// rules of the specification.
module wkl_quiesce_tb
  import wkl_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned SESSIONS = 600
);

  localparam int HalfPeriod = 5;
  localparam int OutWidth = 12;
  localparam int InWidth = 10;
  localparam logic [OutWidth-1:0] ControlMask = 12'hA0F;
  localparam logic [OutWidth-1:0] SafeValue = 12'h805;
  localparam logic [InWidth-1:0] IdleValue = 10'h2C3;
  localparam int OccClockLead = 2;
  localparam int WatchdogCycles = 400 * SESSIONS + 1000;

  logic clk;
  logic rst_n;
  phase_e seq_phase;
  logic occ_functional;
  logic regs_quiesce_compressed;
  logic regs_quiesce_iso_off;
  quiesce_seq_t quiesce_seq;
  logic lbist_acc_quiesce_req;
  logic acc_lbist_quiesce_ack;
  logic [OutWidth-1:0] acc_wrap_out;
  logic [OutWidth-1:0] wrap_soc_out;
  logic [InWidth-1:0] soc_wrap_in;
  logic [InWidth-1:0] wrap_acc_in;
  logic [NUM_PARTITIONS-1:0] lbist_part_rst_n;
  logic [NUM_PARTITIONS-1:0] lbist_part_iso;
  logic [NUM_PARTITIONS-1:0] lbist_part_macro_wblock;

  wkl_quiesce #(
      .ACC_OUT_WIDTH       (OutWidth),
      .ACC_IN_WIDTH        (InWidth),
      .ACC_OUT_CONTROL_MASK(ControlMask),
      .ACC_OUT_SAFE_VALUE  (SafeValue),
      .ACC_IN_IDLE_VALUE   (IdleValue)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_phase              (seq_phase),
      .occ_functional         (occ_functional),
      .regs_quiesce_compressed(regs_quiesce_compressed),
      .regs_quiesce_iso_off   (regs_quiesce_iso_off),
      .seq_quiesce_mbist      (1'b0),
      .seq_quiesce_release    (1'b0),
      .quiesce_occ_pe_force   (),
      .quiesce_seq            (quiesce_seq),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_wblock(lbist_part_macro_wblock)
  );

  int errors;
  int edge_now;
  int stale_acks;
  int iso_off_sessions;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_quiesce: %s (edge %0d)", message, edge_now);
  endtask

  // Clock and edge count
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    edge_now = 0;
    forever begin
      @(posedge clk);
      edge_now++;
    end
  end

  // Accelerator
  // The acknowledge rises only while the request is high and falls within 16 cycles
  // after the request falls. Its outputs change every cycle.
  int ack_delay;
  int stale_ack_cycles;

  initial begin
    acc_lbist_quiesce_ack = 1'b0;
    ack_delay = 0;
    forever begin
      @(posedge clk);
      #1;
      acc_wrap_out = OutWidth'($urandom());
      soc_wrap_in  = InWidth'($urandom());
      if (!rst_n) begin
        acc_lbist_quiesce_ack = 1'b0;
        ack_delay = 0;
      end else if (stale_ack_cycles > 0) begin
        // An acknowledge left high from an earlier request, outside the integration rules
        stale_ack_cycles--;
        acc_lbist_quiesce_ack = (stale_ack_cycles > 0) || lbist_acc_quiesce_req;
      end else if (lbist_acc_quiesce_req != acc_lbist_quiesce_ack) begin
        if (ack_delay == 0) begin
          ack_delay = lbist_acc_quiesce_req ? $urandom_range(1, 12) : $urandom_range(1, 16);
        end
        ack_delay--;
        if (ack_delay == 0) acc_lbist_quiesce_ack = lbist_acc_quiesce_req;
      end else begin
        ack_delay = 0;
      end
    end
  end

  // Per-cycle checks, at the falling edge
  logic [OutWidth-1:0] captured_out;
  logic held_expected;
  logic wblock_expected;
  logic wblock_free;
  logic [NUM_PARTITIONS-1:0] rst_n_expected;
  logic checks_on;
  logic ack_stale_expected;

  // The stale flag shows the acknowledge high beside a low request, one cycle late
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_stale_expected <= 1'b0;
    else ack_stale_expected <= !lbist_acc_quiesce_req && acc_lbist_quiesce_ack;
  end

  always @(negedge clk) begin
    if (checks_on && rst_n) begin
      if (quiesce_seq.ack_stale !== ack_stale_expected)
        fail($sformatf("ack_stale %b, expected %b", quiesce_seq.ack_stale, ack_stale_expected));
      if (held_expected) begin
        if (wrap_soc_out !== ((captured_out & ~ControlMask) | (SafeValue & ControlMask)))
          fail($sformatf("held output %03h", wrap_soc_out));
        if (wrap_acc_in !== IdleValue) fail("accelerator inputs not at their idle value");
        if (regs_quiesce_compressed && regs_quiesce_iso_off) begin
          if (lbist_part_iso !== '0) fail("isolation on in a compressed session with ISO_OFF");
        end else begin
          if (lbist_part_iso !== '1) fail("isolation off while held");
        end
      end else begin
        if (wrap_soc_out !== acc_wrap_out) fail("outputs not transparent");
        if (wrap_acc_in !== soc_wrap_in) fail("inputs not transparent");
        if (lbist_part_iso !== '0) fail("isolation on while transparent");
      end
      if (!wblock_free && lbist_part_macro_wblock !== {NUM_PARTITIONS{wblock_expected}})
        fail($sformatf("macro write block %05h", lbist_part_macro_wblock));
      if (lbist_part_rst_n !== rst_n_expected)
        fail($sformatf("resets %05h, expected %05h", lbist_part_rst_n, rst_n_expected));
      if (quiesce_seq.released && (lbist_acc_quiesce_req || acc_lbist_quiesce_ack))
        fail("released with request or acknowledge high");
    end
  end

  // Behavioural sequencer
  // It acts just after each falling edge, after that edge's checks, and sets the
  // expected values for the checks after the next rising edge. The reset release
  // edges are counted from the first functional pulse at the partitions.
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  // Phases between SWITCH and RESTORE, in which the wrappers hold
  phase_e test_phases[$] = {
    PHASE_SWITCH, PHASE_SEED, PHASE_SYNC, PHASE_SHIFT, PHASE_CAPTURE, PHASE_CHECK
  };

  task automatic run_session(input int abort_phase, input int abort_delay, input bit timeout);
    int cycles;
    int functional_delay;
    int first_pulse_edge;
    int shared_edge;
    bit aborted;

    aborted = 1'b0;

    // The configuration is locked for the session
    regs_quiesce_compressed = ($urandom_range(0, 2) == 0);
    regs_quiesce_iso_off = ($urandom_range(0, 1) == 0);
    if (regs_quiesce_compressed && regs_quiesce_iso_off) iso_off_sessions++;

    // QUIESCE
    if ($urandom_range(0, 9) == 0) begin
      stale_ack_cycles = $urandom_range(3, 12);
      stale_acks++;
      next_cycle();
      if (!acc_lbist_quiesce_ack) fail("stale acknowledge not driven");
    end
    seq_phase = PHASE_QUIESCE;
    cycles = 0;
    while (1) begin
      next_cycle();
      cycles++;
      if ((abort_phase == 1 && cycles > abort_delay) || (timeout && cycles > 20)) begin
        aborted = 1'b1;
        break;
      end
      if (quiesce_seq.acked) break;
      if (cycles > 200) begin
        fail("no acknowledge");
        aborted = 1'b1;
        break;
      end
    end

    // HOLD
    if (!aborted) begin
      seq_phase = PHASE_HOLD;
      captured_out = acc_wrap_out;
      held_expected = 1'b1;
      wblock_expected = 1'b1;
      next_cycle();
      cycles = 0;
      while (!quiesce_seq.held) begin
        if (abort_phase == 2 && cycles >= abort_delay) begin
          aborted = 1'b1;
          break;
        end
        next_cycle();
        cycles++;
      end
      if (!lbist_acc_quiesce_req) fail("request low while held");
    end

    // SWITCH to CHECK, then RESTORE
    if (!aborted) begin
      seq_phase = PHASE_SWITCH;
      next_cycle();
      occ_functional = 1'b0;
      cycles = (abort_phase == 3) ? abort_delay : $urandom_range(2, 40);
      repeat (cycles) begin
        seq_phase = test_phases[$urandom_range(0, test_phases.size()-1)];
        next_cycle();
        if (!lbist_acc_quiesce_req) fail("request low during the session");
        if (quiesce_seq.restored) fail("restored outside RESTORE");
      end
      seq_phase = PHASE_RESTORE;
      next_cycle();
      functional_delay = $urandom_range(1, 30);
      repeat (functional_delay) next_cycle();

      // The resets go down and the write block may end once the clocks run
      // functionally, and the write block must have ended before the first release
      occ_functional = 1'b1;
      rst_n_expected = '0;
      wblock_free = 1'b1;
      first_pulse_edge = edge_now + 1 + OccClockLead;
      shared_edge = first_pulse_edge + RESET_HOLD_CYCLES;
      cycles = 0;
      while (!quiesce_seq.restored) begin
        next_cycle();
        cycles++;
        if (edge_now + 1 >= shared_edge) begin
          wblock_expected = 1'b0;
          wblock_free = 1'b0;
          rst_n_expected[SHARED_PARTITION] = 1'b1;
        end
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++)
        if (edge_now + 1 >= shared_edge + RESET_STAGGER_CYCLES * (cluster + 1))
          rst_n_expected[cluster] = 1'b1;
        if (cycles > 200) begin
          fail("never restored");
          break;
        end
      end
      if (rst_n_expected != '1) fail("restored before every reset was released");
    end

    // RELEASE
    seq_phase = PHASE_RELEASE;
    held_expected = 1'b0;
    wblock_expected = 1'b0;
    next_cycle();
    cycles = 0;
    while (!quiesce_seq.released) begin
      next_cycle();
      cycles++;
      if (cycles > 40) begin
        fail("never released");
        break;
      end
    end
    seq_phase = PHASE_IDLE;

    // Idle cycles with a configuration that software may change
    repeat ($urandom_range(
        0, 6
    )) begin
      regs_quiesce_compressed = 1'($urandom_range(0, 1));
      regs_quiesce_iso_off = 1'($urandom_range(0, 1));
      next_cycle();
    end
  endtask

  // Stimulus
  initial begin
    void'($urandom(SEED));
    errors = 0;
    stale_acks = 0;
    iso_off_sessions = 0;
    stale_ack_cycles = 0;
    regs_quiesce_compressed = 1'b0;
    regs_quiesce_iso_off = 1'b0;
    checks_on = 1'b0;
    seq_phase = PHASE_IDLE;
    occ_functional = 1'b1;
    held_expected = 1'b0;
    wblock_expected = 1'b0;
    wblock_free = 1'b0;
    rst_n_expected = '1;
    acc_wrap_out = '0;
    soc_wrap_in = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1;
    if (lbist_acc_quiesce_req !== 1'b0 || lbist_part_rst_n !== '1 || lbist_part_iso !== '0 ||
        lbist_part_macro_wblock !== '0 || quiesce_seq !== '0)
      fail("outputs not at their reset values");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checks_on = 1'b1;
    #1;

    for (int index = 0; index < SESSIONS; index++) begin
      int abort_phase;
      abort_phase = $urandom_range(0, 5);
      run_session(abort_phase, $urandom_range(0, 6), abort_phase == 4);
    end

    // Core reset in mid-session
    fork
      run_session(0, 0, 1'b0);
      begin
        repeat (30) @(negedge clk);
        #2 rst_n = 1'b0;
        #1;
        if (lbist_acc_quiesce_req !== 1'b0 || lbist_part_rst_n !== '1 || lbist_part_iso !== '0 ||
            lbist_part_macro_wblock !== '0 || wrap_soc_out !== acc_wrap_out ||
            wrap_acc_in !== soc_wrap_in)
          fail("outputs not at their reset values after a reset in mid-session");
      end
    join_any
    disable fork;

    if (errors == 0) begin
      $display("PASS wkl_quiesce: %0d sessions, %0d with a stale acknowledge, %0d with ISO_OFF",
               SESSIONS, stale_acks, iso_off_sessions);
      $finish;
    end else begin
      $display("FAIL wkl_quiesce: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_quiesce: watchdog");
    $fatal(1);
  end

endmodule
