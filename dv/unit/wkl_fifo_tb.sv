// Unit test for wkl_fifo against a queue model
module wkl_fifo_tb #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int Cycles = 20000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int HalfPeriod = 5;

  logic clk;
  logic rst_n;
  logic clear;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic full;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic [CountWidth-1:0] count;

  wkl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // Reference model
  logic [WIDTH-1:0] model[$];
  int errors;
  int pushes;
  int pops;
  int dropped_pushes;
  int full_push_pop;
  int empty_push_pop;
  int clears;
  int clear_with_push;
  int resets;
  int first_cycle_pushes;
  int unsigned seed;

  function automatic int unsigned random_below(input int unsigned limit);
    seed = seed * 32'd1103515245 + 32'd12345;
    return (seed >> 8) % limit;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL wkl_fifo %0dx%0d: %s at %0t", DEPTH, WIDTH, message, $time);
  endtask

  task automatic compare_outputs();
    if (int'(count) != model.size()) fail($sformatf("count %0d, model %0d", count, model.size()));
    if (full !== (model.size() == DEPTH)) fail("full flag");
    if (empty !== (model.size() == 0)) fail("empty flag");
    if (model.size() != 0 && pop_data !== model[0]) begin
      fail($sformatf("head %h, model %h", pop_data, model[0]));
    end
  endtask

  // Apply one cycle of traffic to the model, following the FIFO rules
  task automatic model_step(input logic clear_now, input logic push_now,
                            input logic [WIDTH-1:0] data_now, input logic pop_now);
    logic was_empty;
    logic was_full;
    if (clear_now) begin
      model.delete();
      clears++;
      if (push_now) clear_with_push++;
      return;
    end
    was_empty = (model.size() == 0);
    was_full  = (model.size() == DEPTH);
    if (push_now && pop_now && was_full) full_push_pop++;
    if (push_now && pop_now && was_empty) empty_push_pop++;
    if (pop_now && !was_empty) begin
      void'(model.pop_front());
      pops++;
    end
    if (push_now) begin
      if (!was_full || (pop_now && !was_empty)) begin
        model.push_back(data_now);
        pushes++;
      end else begin
        dropped_pushes++;
      end
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Stimulus and checks on the falling edge
  int   cycle;
  int   push_percent;
  int   pop_percent;
  int   reset_cycle;
  logic after_reset;

  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    dropped_pushes = 0;
    full_push_pop = 0;
    empty_push_pop = 0;
    clears = 0;
    clear_with_push = 0;
    resets = 0;
    first_cycle_pushes = 0;
    seed = SEED;
    after_reset = 1'b0;
    clear = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = 1000 + int'(random_below(4000));

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      compare_outputs();

      // Traffic mix changes every 500 cycles so the FIFO fills and drains
      if (cycle % 500 == 0) begin
        case (random_below(
            4
        ))
          0: begin
            push_percent = 80;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 80;
          end
          2: begin
            push_percent = 95;
            pop_percent  = 90;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      // Reset in mid-traffic, asserted away from the clock edge
      if (cycle == reset_cycle || cycle == Cycles / 2 + reset_cycle) begin
        #2 rst_n = 1'b0;
        model.delete();
        resets++;
        @(negedge clk);
        @(negedge clk);
        compare_outputs();
        rst_n = 1'b1;
        after_reset = 1'b1;
      end

      push = random_below(100) < push_percent;
      pop = random_below(100) < pop_percent;
      push_data = WIDTH'(random_below(1 << 30));
      clear = random_below(1000) < 3;
      if (after_reset) begin
        push  = 1'b1;
        clear = 1'b0;
        first_cycle_pushes++;
        after_reset = 1'b0;
      end
      model_step(clear, push, push_data, pop);
    end

    @(negedge clk);
    compare_outputs();
    if (full_push_pop == 0 || empty_push_pop == 0 || dropped_pushes == 0 || resets != 2 ||
        clears == 0 || clear_with_push == 0) begin
      fail("traffic missed a corner case");
    end
    if (errors == 0) begin
      $display(
          "PASS wkl_fifo %0dx%0d: %0d pushes, %0d pops, %0d dropped, %0d full push-pop, %0d empty push-pop, %0d clears",
          DEPTH, WIDTH, pushes, pops, dropped_pushes, full_push_pop, empty_push_pop, clears);
      $finish;
    end else begin
      $display("FAIL wkl_fifo %0dx%0d: %0d errors", DEPTH, WIDTH, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_fifo %0dx%0d: watchdog", DEPTH, WIDTH);
    $fatal(1);
  end

endmodule
