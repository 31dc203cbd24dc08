// Unit test for wkl_regfile_1r1w against an array model
module wkl_regfile_tb #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned SEED  = 1
);

  localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int Cycles = 20000;
  localparam int WatchdogCycles = Cycles + DEPTH + 1000;
  localparam int HalfPeriod = 5;

  logic clk;
  logic write_enable;
  logic [AddressWidth-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [AddressWidth-1:0] read_addr;
  logic [WIDTH-1:0] read_data;

  wkl_regfile_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk         (clk),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  // Reference model
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected_data;
  bit expected_known;
  int errors;
  int reads_checked;
  int holds_checked;
  int collisions;
  int unsigned seed;

  function automatic int unsigned random_below(input int unsigned limit);
    seed = seed * 32'd1103515245 + 32'd12345;
    return (seed >> 8) % limit;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 16) begin
      word = (word << 16) | WIDTH'(random_below(1 << 16));
    end
    return word;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL wkl_regfile %0dx%0d: %s at %0t", DEPTH, WIDTH, message, $time);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Stimulus and checks on the falling edge
  int   cycle;
  logic read_issued;

  initial begin
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    seed = SEED;
    expected_known = 1'b0;
    read_issued = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;

    for (cycle = 0; cycle < Cycles + DEPTH; cycle++) begin
      @(negedge clk);

      // Check the read launched on the last edge, or the held value
      if (expected_known) begin
        if (read_data !== expected_data) begin
          fail($sformatf("read data %h, model %h", read_data, expected_data));
        end else if (read_issued) begin
          reads_checked++;
        end else begin
          holds_checked++;
        end
      end

      // Fill every word first, then random traffic with same-address collisions
      if (cycle < DEPTH) begin
        write_enable = 1'b1;
        write_addr   = AddressWidth'(cycle);
      end else begin
        write_enable = random_below(100) < 60;
        write_addr   = AddressWidth'(random_below(DEPTH));
      end
      write_data  = random_word();
      read_enable = random_below(100) < 60;
      read_addr   = (random_below(4) == 0) ? write_addr : AddressWidth'(random_below(DEPTH));

      // A read meeting a write on one address returns the old word
      if (read_enable) begin
        expected_known = written[read_addr];
        expected_data  = model[read_addr];
        if (write_enable && write_addr == read_addr && written[read_addr]) collisions++;
      end
      read_issued = read_enable;
      if (write_enable) begin
        model[write_addr]   = write_data;
        written[write_addr] = 1'b1;
      end
    end

    if (collisions == 0 || reads_checked < Cycles / 4 || holds_checked < Cycles / 8) begin
      fail("traffic missed a corner case");
    end
    if (errors == 0) begin
      $display("PASS wkl_regfile %0dx%0d: %0d reads, %0d holds, %0d read-write collisions", DEPTH,
               WIDTH, reads_checked, holds_checked, collisions);
      $finish;
    end else begin
      $display("FAIL wkl_regfile %0dx%0d: %0d errors", DEPTH, WIDTH, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_regfile %0dx%0d: watchdog", DEPTH, WIDTH);
    $fatal(1);
  end

endmodule
