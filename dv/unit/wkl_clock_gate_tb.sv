// Unit test for wkl_clock_gate
module wkl_clock_gate_tb;

  localparam int Cycles = 4000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int HalfPeriod = 50;

  logic clk;
  logic enable;
  logic gated_clk;

  wkl_clock_gate dut (
      .clk      (clk),
      .enable   (enable),
      .gated_clk(gated_clk)
  );

  // Flops on both clocks
  // The gated flop samples a value that changes on the same clk edge. It must
  // see the old value, as it would in silicon with a balanced clock tree.
  logic rst_n;
  logic [15:0] source_q;
  logic [15:0] sampled_q;
  int unsigned gated_edges_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) source_q <= '0;
    else source_q <= source_q + 16'd1;
  end

  always_ff @(posedge gated_clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_q <= '0;
      gated_edges_q <= 0;
    end else begin
      sampled_q <= source_q;
      gated_edges_q <= gated_edges_q + 1;
    end
  end

  int errors;
  int cycle;
  logic expected_pulse;
  logic [15:0] expected_sample;
  int unsigned expected_edges;
  longint rise_time;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL wkl_clock_gate: %s at %0t", message, $time);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Enable changes at random points in both clock phases
  initial begin
    int unsigned seed;
    seed   = 32'd7;
    enable = 1'b0;
    forever begin
      /* verilator lint_off ZERODLY */
      #(10 + $urandom(seed) % 130);
      /* verilator lint_on ZERODLY */
      seed   = $urandom(seed);
      enable = (seed % 3) != 0;
    end
  end

  // Gated output shape
  always @(gated_clk) begin
    if ($time != 0) begin
      if ($isunknown(gated_clk)) fail("gated_clk unknown");
      if (gated_clk !== clk) fail("gated_clk edge without a clk edge");
      if (gated_clk === 1'b1) rise_time = $time;
      if (gated_clk === 1'b0 && $time - rise_time != longint'(HalfPeriod))
        fail("short gated pulse");
    end
  end

  // Reference for each clk rising edge
  // The enable that counts is the one present while clk was last low.
  logic enable_before_edge;
  always @(negedge clk) enable_before_edge = enable;
  always @(enable) if (clk === 1'b0) enable_before_edge = enable;

  initial begin
    errors = 0;
    expected_edges = 0;
    rise_time = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      expected_pulse  = enable_before_edge;
      expected_sample = source_q;
      #(HalfPeriod / 2);
      if (gated_clk !== expected_pulse) fail("pulse does not follow the latched enable");
      if (expected_pulse) begin
        expected_edges++;
        if (sampled_q !== expected_sample) fail("gated flop sampled the new value");
      end
      if (gated_edges_q != expected_edges) fail("gated edge count");
    end
    if (errors == 0 && expected_edges > Cycles / 4 && expected_edges < Cycles) begin
      $display("PASS wkl_clock_gate: %0d cycles, %0d gated pulses", Cycles, expected_edges);
      $finish;
    end else begin
      $display("FAIL wkl_clock_gate: %0d errors, %0d gated pulses", errors, expected_edges);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_clock_gate: watchdog");
    $fatal(1);
  end

endmodule
