// Functional test of the reference cluster
//
// Each trial configures a column of PEs for one output row of a 2-D convolution: PE i
// gets filter row i and ifmap row i (or, in a multicast trial, every PE gets the same
// ifmap row through one shared ID), and the column sums the rows on the way up. The
// expected row is computed here from the same weights and pixels. Operands are zero
// often enough to exercise the zero skip with the clock gates working.
module wkl_ref_cluster_tb;
  import wkl_ref_pkg::*;

  localparam int Trials = 40;
  localparam int HalfPeriod = 5;
  localparam int TimeoutCycles = 20000;

  logic clk;
  logic rst_n;
  logic [CLUSTER_CHAINS-1:0] scan_out;
  packet_t packet;
  cluster_out_t out;
  logic [CLU_OUT_WIDTH-1:0] clu_shr_out;

  int errors;
  int checked;
  int cycles;
  int unsigned seed;
  pe_cfg_t overflow_cfg;

  wkl_ref_cluster dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_en     (1'b0),
      .scan_in     ('0),
      .scan_out    (scan_out),
      .iso         (1'b0),
      .pe_clk_force(1'b0),
      .macro_hold  (1'b0),
      .macro_wblock(1'b0),
      .shr_clu_in  (packet),
      .clu_shr_out (clu_shr_out)
  );

  assign out = clu_shr_out;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > TimeoutCycles * Trials) begin
      $display("FAIL wkl_ref_cluster: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("FAIL wkl_ref_cluster: %s at %0t", message, $time);
  endtask

  task automatic send(input packet_kind_e kind, input logic [ID_WIDTH-1:0] tag,
                      input logic [DATA_WIDTH-1:0] data);
    @(negedge clk);
    packet = '{valid: 1'b1, kind: kind, tag: tag, data: data};
    @(negedge clk);
    packet = '0;
  endtask

  function automatic logic [DATA_WIDTH-1:0] operand();
    if ($urandom_range(0, 3) == 0) return '0;
    return DATA_WIDTH'($urandom);
  endfunction

  task automatic trial(input int number);
    int pes, taps, width, outputs;
    bit multicast, relu;
    logic [DATA_WIDTH-1:0] weight[NUM_PES][FILTER_DEPTH];
    logic [DATA_WIDTH-1:0] pixel[NUM_PES][IFMAP_DEPTH];
    logic [PSUM_WIDTH-1:0] expected[IFMAP_DEPTH];
    pe_cfg_t cfg;
    int received;
    string shape;

    pes = $urandom_range(1, NUM_PES);
    taps = $urandom_range(1, FILTER_DEPTH);
    width = $urandom_range(taps, IFMAP_DEPTH);
    outputs = width - taps + 1;
    multicast = $urandom_range(0, 3) == 0;
    relu = 1'($urandom_range(0, 1));
    shape = $sformatf("%0d PEs, %0d taps%s", pes, taps, multicast ? ", multicast" : "");

    for (int pe = 0; pe < NUM_PES; pe++) begin
      for (int tap = 0; tap < FILTER_DEPTH; tap++) weight[pe][tap] = operand();
      for (int index = 0; index < IFMAP_DEPTH; index++) begin
        pixel[pe][index] = multicast ? pixel[0][index] : operand();
      end
    end

    // Reference row
    for (int e = 0; e < outputs; e++) begin
      expected[e] = '0;
      for (int pe = 0; pe < pes; pe++) begin
        for (int tap = 0; tap < taps; tap++) begin
          expected[e] += PSUM_WIDTH'($signed(weight[pe][tap]) * $signed(pixel[pe][e+tap]));
        end
      end
      if (relu && expected[e][PSUM_WIDTH-1]) expected[e] = '0;
    end

    // Configuration: every PE is written, the unused ones disabled
    for (int pe = 0; pe < NUM_PES; pe++) begin
      cfg = '{
          enable: pe < pes,
          accumulate: pe > 0,
          taps_minus_one: TAP_WIDTH'(taps - 1),
          ifmap_id: multicast ? ID_WIDTH'(20) : ID_WIDTH'(pe + 8),
          filter_id: ID_WIDTH'(pe)
      };
      send(KIND_CONFIG, {CONFIG_TARGET_PE, PE_INDEX_WIDTH'(pe)}, DATA_WIDTH'(cfg));
    end
    send(KIND_CONFIG, {CONFIG_TARGET_CLUSTER, PE_INDEX_WIDTH'(0)}, DATA_WIDTH'({
         relu, PE_INDEX_WIDTH'(pes - 1)}));

    // Filter rows, then the ifmap rows pixel by pixel
    for (int pe = 0; pe < pes; pe++) begin
      for (int tap = 0; tap < taps; tap++) send(KIND_FILTER, ID_WIDTH'(pe), weight[pe][tap]);
    end
    fork
      begin
        for (int index = 0; index < width; index++) begin
          if (multicast) begin
            send(KIND_IFMAP, ID_WIDTH'(20), pixel[0][index]);
          end else begin
            for (int pe = 0; pe < pes; pe++) send(KIND_IFMAP, ID_WIDTH'(pe + 8), pixel[pe][index]);
          end
        end
      end
      begin
        received = 0;
        while (received < outputs) begin
          @(posedge clk);
          #1;
          if (out.valid) begin
            checked++;
            if (out.index != OUTPUT_INDEX_WIDTH'(received)) begin
              fail($sformatf("trial %0d output %0d has index %0d", number, received, out.index));
            end
            if (out.value !== expected[received]) begin
              fail($sformatf(
                   "trial %0d output %0d is %h, expected %h (%s)",
                   number,
                   received,
                   out.value,
                   expected[received],
                   shape
                   ));
            end
            if (out.overflow) fail($sformatf("trial %0d overflow", number));
            received++;
          end
        end
      end
    join
    repeat (20) @(posedge clk);
    #1;
    if (out.valid) fail($sformatf("trial %0d gave more than %0d outputs", number, outputs));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    packet = '0;
    rst_n  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int number = 0; number < Trials; number++) trial(number);

    // Overflow: pixels for a PE that never starts, because its filter row is missing
    overflow_cfg = '{
        enable: 1'b1,
        accumulate: 1'b0,
        taps_minus_one: '1,
        ifmap_id: ID_WIDTH'(3),
        filter_id: ID_WIDTH'(4)
    };
    send(KIND_CONFIG, {CONFIG_TARGET_PE, PE_INDEX_WIDTH'(0)}, DATA_WIDTH'(overflow_cfg));
    for (int index = 0; index <= IFMAP_DEPTH; index++) send(KIND_IFMAP, ID_WIDTH'(3), 16'h1);
    repeat (3) @(posedge clk);
    #1;
    if (!out.overflow) fail("no overflow after 17 pixels into a 16-entry window");

    if (errors == 0 && checked > 0) begin
      $display("PASS wkl_ref_cluster: %0d outputs of %0d trials match", checked, Trials);
      $finish;
    end else begin
      $display("FAIL wkl_ref_cluster: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
