// Capture test of the reference cluster RTL against its gate netlist
//
// The vectors hold, for each pattern, the value loaded into every cell and the value
// every cell holds after a launch and a capture pulse, as the fault grader computes
// them on the Yosys netlist. We shift each pattern in through the RTL chains, pulse
// twice with scan enable low and the LBIST controls of a session, and compare what
// shifts out. The shared-partition inputs change randomly all the time, so a
// capture that depends on them fails.
module wkl_ref_capture_tb;
  import wkl_ref_pkg::*;

  localparam int Patterns = 64;
  localparam int HalfPeriod = 5;
  localparam int VectorWords = CLUSTER_CHAINS + 2 * Patterns * CLUSTER_CHAINS;

  logic clk;
  logic rst_n;
  logic scan_en;
  logic [CLUSTER_CHAINS-1:0] scan_in;
  logic [CLUSTER_CHAINS-1:0] scan_out;
  logic iso;
  logic pe_clk_force;
  logic macro_hold;
  logic macro_wblock;
  logic [SHR_IN_WIDTH-1:0] shr_clu_in;
  logic [CLU_OUT_WIDTH-1:0] clu_shr_out;

  logic [63:0] vectors[VectorWords];
  int length[CLUSTER_CHAINS];
  int shift_length;
  int errors;
  int compared;
  string vector_file;

  wkl_ref_cluster dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_en     (scan_en),
      .scan_in     (scan_in),
      .scan_out    (scan_out),
      .iso         (iso),
      .pe_clk_force(pe_clk_force),
      .macro_hold  (macro_hold),
      .macro_wblock(macro_wblock),
      .shr_clu_in  (shr_clu_in),
      .clu_shr_out (clu_shr_out)
  );

  function automatic logic loaded_bit(int pattern, int chain, int cell_index);
    return vectors[CLUSTER_CHAINS+2*(pattern*CLUSTER_CHAINS+chain)][cell_index];
  endfunction

  function automatic logic expected_bit(int pattern, int chain, int cell_index);
    return vectors[CLUSTER_CHAINS+2*(pattern*CLUSTER_CHAINS+chain)+1][cell_index];
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Outside values the isolation cells must ignore
  always @(negedge clk) shr_clu_in <= SHR_IN_WIDTH'({$urandom, $urandom});

  initial begin
    if (!$value$plusargs("vectors=%s", vector_file)) begin
      $display("FAIL wkl_ref_capture: no +vectors=FILE");
      $fatal(1);
    end
    $readmemh(vector_file, vectors);
    shift_length = 0;
    for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
      length[chain] = int'(vectors[chain]);
      if (length[chain] < 1 || length[chain] > 64) begin
        $display("FAIL wkl_ref_capture: chain %0d has length %0d in %s", chain, length[chain],
                 vector_file);
        $fatal(1);
      end
      if (length[chain] > shift_length) shift_length = length[chain];
    end

    // Session controls: isolation, write block and clock force for the whole run,
    // macro hold in capture windows only
    rst_n = 1'b0;
    scan_en = 1'b1;
    scan_in = '0;
    iso = 1'b1;
    pe_clk_force = 1'b1;
    macro_hold = 1'b0;
    macro_wblock = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Pass p loads pattern p and unloads the capture of pattern p - 1. Every step
    // starts on a falling edge, and each rising edge is a pulse.
    for (int pass = 0; pass <= Patterns; pass++) begin
      for (int cycle = 0; cycle < shift_length; cycle++) begin
        for (int chain = 0; chain < CLUSTER_CHAINS; chain++) begin
          int cell_index;
          cell_index = cycle - (shift_length - length[chain]);
          scan_in[chain] = (pass < Patterns && cell_index >= 0) ?
              loaded_bit(pass, chain, cell_index) : 1'b0;
          if (pass > 0 && cycle < length[chain]) begin
            compared++;
            if (scan_out[chain] !== expected_bit(pass - 1, chain, cycle)) begin
              errors++;
              if (errors <= 10) begin
                $display("FAIL wkl_ref_capture: pattern %0d chain %0d cell %0d is %b, expected %b",
                         pass - 1, chain, cycle, scan_out[chain], expected_bit(pass - 1, chain,
                                                                               cycle));
              end
            end
          end
        end
        @(negedge clk);
      end
      if (pass < Patterns) begin
        scan_en = 1'b0;
        macro_hold = 1'b1;
        // Launch and capture pulses
        @(negedge clk);
        @(negedge clk);
        scan_en = 1'b1;
        macro_hold = 1'b0;
      end
    end

    if (errors == 0 && compared > 0) begin
      $display("PASS wkl_ref_capture: %0d cells of %0d patterns match the netlist", compared,
               Patterns);
      $finish;
    end else begin
      $display("FAIL wkl_ref_capture: %0d of %0d cells differ", errors, compared);
      $fatal(1);
    end
  end

endmodule
