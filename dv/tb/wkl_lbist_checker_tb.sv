// Drives the port-level checker directly with legal and illegal partition timing

module wkl_lbist_checker_tb;
  import wkl_pkg::*;

  localparam logic [SETTLE_WIDTH-1:0] SETTLE = 5'd8;

  logic                      clk_core;
  logic                      rst_core_n;
  logic [NUM_PARTITIONS-1:0] clock_enable;
  logic [NUM_PARTITIONS-1:0] enable_latch;
  logic [NUM_PARTITIONS-1:0] lbist_part_clk;
  logic [NUM_PARTITIONS-1:0] lbist_part_se;
  logic [NUM_PARTITIONS-1:0] lbist_part_macro_wblock;
  logic [NUM_PARTITIONS-1:0] lbist_part_iso;
  logic [    NUM_CHAINS-1:0] lbist_chain_scan_in;
  logic                      soc_lbist_abort;
  logic [              31:0] acc_wrap_out;
  phase_e                    seq_phase;
  logic                      mbist_session;
  logic [  NUM_CLUSTERS-1:0] pe_clk_force;
  int                        scenario;

  initial clk_core = 1'b0;
  always #5 clk_core = !clk_core;

  // Latch-based gates, as in the clock-gate wrapper
  always_latch begin
    if (!clk_core) begin
      enable_latch = clock_enable;
    end
  end
  assign lbist_part_clk = {NUM_PARTITIONS{clk_core}} & enable_latch;

  wkl_lbist_checker u_checker (
      .clk_core               (clk_core),
      .rst_core_n             (rst_core_n),
      .pll_lock               (1'b1),
      .soc_lbist_abort        (soc_lbist_abort),
      .apb_psel               (1'b0),
      .apb_penable            (1'b0),
      .apb_pwrite             (1'b0),
      .apb_paddr              ('0),
      .apb_pwdata             ('0),
      .apb_pstrb              ('0),
      .apb_pready             (1'b1),
      .apb_pslverr            (1'b0),
      .lbist_chain_scan_in    (lbist_chain_scan_in),
      .lbist_part_clk         (lbist_part_clk),
      .lbist_part_se          (lbist_part_se),
      .lbist_part_rst_n       ('1),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_hold  ('0),
      .lbist_part_macro_wblock(lbist_part_macro_wblock),
      .lbist_clu_pe_clk_force (pe_clk_force),
      .lbist_acc_quiesce_req  (1'b0),
      .acc_lbist_quiesce_ack  (1'b0),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (acc_wrap_out),
      .soc_wrap_in            (acc_wrap_out),
      .wrap_acc_in            (acc_wrap_out),
      .settle                 (SETTLE),
      .seq_phase              (seq_phase),
      .mbist_session          (mbist_session)
  );

  task automatic edges(input int count);
    repeat (count) @(posedge clk_core);
    #1;
  endtask

  // One pulse on every partition at the next edge
  task automatic pulse();
    clock_enable = '1;
    edges(1);
    clock_enable = '0;
  endtask

  initial begin
    if (!$value$plusargs("scenario=%d", scenario)) scenario = 0;
    rst_core_n = 1'b0;
    clock_enable = '1;
    lbist_part_se = '0;
    lbist_part_macro_wblock = '0;
    lbist_part_iso = '0;
    lbist_chain_scan_in = '0;
    soc_lbist_abort = 1'b0;
    acc_wrap_out = '0;
    seq_phase = PHASE_IDLE;
    mbist_session = 1'b0;
    pe_clk_force = '0;
    edges(3);
    rst_core_n = 1'b1;
    edges(3);

    // MBIST session in MARCH: functional clocks, scan enable low, PE clock force on
    if (scenario >= 7) begin
      mbist_session = 1'b1;
      seq_phase = PHASE_HOLD;
      lbist_part_macro_wblock = '1;
      pe_clk_force = '1;
      edges(2);
      seq_phase = PHASE_MARCH;
      edges(20);
      if (scenario == 7) lbist_part_se[5] = 1'b1;
      if (scenario == 8) pe_clk_force[9] = 1'b0;
      edges(5);
      $display("END scenario %0d", scenario);
      $finish;
    end

    // Test mode, scan enable up and settled
    seq_phase = PHASE_SHIFT;
    lbist_part_macro_wblock = '1;
    lbist_part_iso = '1;
    clock_enable = '0;
    edges(1);
    lbist_part_se = '1;
    edges(12);

    // Legal shift period: stimulus at P - 2, pulse at P
    lbist_chain_scan_in = '1;
    edges(1);
    pulse();
    edges(4);

    // Stimulus at P - 1, P + 1 or P + 2
    if (scenario == 1) begin
      lbist_chain_scan_in = '0;
      pulse();
    end
    if (scenario == 2) begin
      pulse();
      edges(1);
      lbist_chain_scan_in = '0;
    end
    if (scenario == 3) begin
      pulse();
      edges(2);
      lbist_chain_scan_in = '0;
    end
    edges(4);

    // Capture after S - 1 or S cycles of scan enable low
    lbist_part_se = '0;
    if (scenario == 4) begin
      edges(SETTLE - 2);
    end else begin
      edges(SETTLE - 1);
    end
    pulse();
    edges(10);

    // Capture pulse with one write block off
    if (scenario == 5) begin
      lbist_part_macro_wblock[3] = 1'b0;
      pulse();
    end

    // Abort that never reaches the functional-safe state
    if (scenario == 6) begin
      soc_lbist_abort = 1'b1;
      edges(ABORT_BOUND_CYCLES + 8);
    end
    edges(5);
    $display("END scenario %0d", scenario);
    $finish;
  end

endmodule
