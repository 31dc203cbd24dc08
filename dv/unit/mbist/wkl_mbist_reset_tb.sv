// Four-state check of wkl_mbist, for Icarus: every output known from reset through a session
module wkl_mbist_reset_tb;
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Stages = MBIST_STAGES_DEFAULT;
  localparam int SessionBound = 400;

  logic clk;
  logic rst_n;
  mbist_cfg_t regs_mbist_cfg;
  seq_mbist_t seq_mbist;
  mbist_seq_t mbist_seq;
  mbist_count_t mbist_report_count;
  regs_mbist_t regs_mbist;
  mbist_status_t mbist_regs;
  position_mask_t [NUM_PARTITIONS-1:0] lbist_mem_active;
  mem_cmd_t [NUM_PARTITIONS-1:0] lbist_mem_cmd;
  position_mask_t [NUM_PARTITIONS-1:0] mem_lbist_fail;
  mem_chain_t [NUM_PARTITIONS-1:0] lbist_mem_chain;
  logic [NUM_PARTITIONS-1:0] mem_lbist_chain;
  int errors;
  int checked_cycles;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  wkl_mbist #(
      .MBIST_STAGES(Stages)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_mbist_cfg    (regs_mbist_cfg),
      .seq_mbist         (seq_mbist),
      .mbist_seq         (mbist_seq),
      .mbist_report_count(mbist_report_count),
      .regs_mbist        (regs_mbist),
      .mbist_regs        (mbist_regs),
      .lbist_mem_active  (lbist_mem_active),
      .lbist_mem_cmd     (lbist_mem_cmd),
      .mem_lbist_fail    (mem_lbist_fail),
      .lbist_mem_chain   (lbist_mem_chain),
      .mem_lbist_chain   (mem_lbist_chain)
  );

  // Every output is checked on every falling edge once reset has been asserted
  logic checking;

  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ($isunknown(
              mbist_seq
          ) || $isunknown(
              mbist_report_count
          ) || $isunknown(
              mbist_regs
          ) || $isunknown(
              lbist_mem_active
          ) || $isunknown(
              lbist_mem_cmd
          ) || $isunknown(
              lbist_mem_chain
          )) begin
        errors++;
        if (errors <= 10) $display("FAIL wkl_mbist_reset: unknown output at %0t", $time);
      end
    end
  end

  initial begin
    errors = 0;
    checked_cycles = 0;
    checking = 1'b0;
    regs_mbist_cfg = '0;
    regs_mbist_cfg.repair_enable = 1'b1;
    regs_mbist_cfg.backgrounds = 4'b0011;
    regs_mbist_cfg.depth_cluster_m1 = 12'd2;
    regs_mbist_cfg.depth_shared_m1 = 12'd1;
    regs_mbist_cfg.positions_cluster = '1;
    regs_mbist_cfg.positions_shared = 32'h0000_00FF;
    regs_mbist_cfg.march_length = 4'(MARCH_C_MINUS_LENGTH);
    regs_mbist_cfg.march = MARCH_C_MINUS;
    seq_mbist = '0;
    regs_mbist = '0;
    mem_lbist_fail = '0;
    mem_lbist_chain = '0;

    // Reset from unknown flops
    rst_n = 1'bx;
    #(HalfPeriod * 3);
    rst_n = 1'b0;
    #1 checking = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // A session in which one collar fails every read and answers every query
    seq_mbist.start = 1'b1;
    @(negedge clk);
    seq_mbist.start = 1'b0;
    mem_lbist_fail[0][0] = 1'b1;
    begin : wait_done
      for (int cycle = 0; cycle < SessionBound; cycle++) begin
        @(negedge clk);
        if (mbist_seq.done) disable wait_done;
      end
      errors++;
      $display("FAIL wkl_mbist_reset: session did not end");
    end
    if (mbist_seq.result !== MBIST_RESULT_FAIL || mbist_seq.fence !== 16'h0001) begin
      errors++;
      $display("FAIL wkl_mbist_reset: result %0d fence %h", mbist_seq.result, mbist_seq.fence);
    end
    mem_lbist_fail = '0;

    // A chain capture and shift, then a pop of every entry
    regs_mbist.chain_capture = 1'b1;
    @(negedge clk);
    regs_mbist = '0;
    repeat (Stages + 4) @(negedge clk);
    regs_mbist.chain_shift = 1'b1;
    regs_mbist.chain_data  = 32'hA5A5_0F0F;
    @(negedge clk);
    regs_mbist = '0;
    repeat (2 * Stages + 36) @(negedge clk);
    while (mbist_regs.fifo_count != 0) begin
      regs_mbist.fifo_pop = 1'b1;
      @(negedge clk);
    end
    regs_mbist.fifo_pop = 1'b0;
    repeat (4) @(negedge clk);

    if (errors == 0) begin
      $display("PASS wkl_mbist_reset: every output known in %0d cycles", checked_cycles);
      $finish;
    end else begin
      $display("FAIL wkl_mbist_reset: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
