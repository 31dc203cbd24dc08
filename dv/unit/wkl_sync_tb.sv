// Unit test for wkl_sync and wkl_reset_sync
module wkl_sync_tb;

  localparam int Stages = 3;
  localparam int Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'b1010;
  localparam int Cycles = 2000;
  localparam int HalfPeriod = 5;

  logic clk;
  logic rst_n;
  logic [Width-1:0] async_in;
  logic [Width-1:0] sync_out;
  logic rst_sync_n;

  wkl_sync #(
      .WIDTH(Width),
      .STAGES(Stages),
      .RESET_VALUE(ResetValue)
  ) data_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(async_in),
      .sync_out(sync_out)
  );

  wkl_reset_sync #(
      .STAGES(Stages)
  ) reset_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // Reference: the input as sampled on the last Stages rising edges
  logic [Width-1:0] history[Stages];
  int edges_since_reset;
  int errors;
  int unsigned seed;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL wkl_sync: %s at %0t", message, $time);
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Stages; stage++) history[stage] = ResetValue;
      edges_since_reset = 0;
    end else begin
      for (int stage = Stages - 1; stage > 0; stage--) history[stage] = history[stage-1];
      history[0] = async_in;
      edges_since_reset++;
    end
  end

  int cycle;
  initial begin
    errors = 0;
    seed = 3;
    async_in = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #(4 * HalfPeriod) rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (sync_out !== history[Stages-1])
        fail($sformatf("sync_out %b, model %b", sync_out, history[Stages-1]));
      if (rst_sync_n !== (edges_since_reset >= Stages)) fail("reset release timing");

      // Reset asserted between edges must act at once
      if (cycle % 397 == 200) begin
        #(HalfPeriod / 2) rst_n = 1'b0;
        #1;
        if (rst_sync_n !== 1'b0) fail("reset assertion is not asynchronous");
        if (sync_out !== ResetValue) fail("sync_out reset value");
        @(negedge clk);
        #1 rst_n = 1'b1;
      end
      seed = seed * 32'd1103515245 + 32'd12345;
      async_in = Width'(seed >> 12);
    end
    if (errors == 0) begin
      $display("PASS wkl_sync: %0d cycles", Cycles);
      $finish;
    end else begin
      $display("FAIL wkl_sync: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Cycles + 100) @(posedge clk);
    $display("FAIL wkl_sync: watchdog");
    $fatal(1);
  end

endmodule
