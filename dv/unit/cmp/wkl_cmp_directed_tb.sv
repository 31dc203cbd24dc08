// Directed four-state test for wkl_cmp: reset from unknown values, a few known cases
module wkl_cmp_directed_tb;
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int WatchdogCycles = 2000;

  logic clk;
  logic rst_n;
  cfg_t regs_cfg;
  logic seq_session_clear;
  compact_t [NUM_CLUSTERS-1:0] compactor_word;
  tag_t compactor_tag;
  snapshot_t seq_cmp_snapshot;
  vote_t cmp_seq_vote;
  cluster_mask_t cmp_seq_failed;
  logic cmp_seq_busy;
  logic cmp_seq_vote_busy;
  logic regs_cmp_fifo_pop;
  cmp_status_t cmp_regs_status;

  wkl_cmp dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg         (regs_cfg),
      .seq_session_clear(seq_session_clear),
      .compactor_word   (compactor_word),
      .compactor_tag    (compactor_tag),
      .seq_cmp_snapshot (seq_cmp_snapshot),
      .cmp_seq_vote     (cmp_seq_vote),
      .cmp_seq_failed   (cmp_seq_failed),
      .cmp_seq_busy     (cmp_seq_busy),
      .cmp_seq_vote_busy(cmp_seq_vote_busy),
      .regs_cmp_fifo_pop(regs_cmp_fifo_pop),
      .cmp_regs_status  (cmp_regs_status)
  );

  int errors = 0;
  vote_t seen_vote;
  int vote_count = 0;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && cmp_seq_vote.valid === 1'b1) begin
      seen_vote = cmp_seq_vote;
      vote_count++;
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("FAIL wkl_cmp directed: %s at %0t", message, $time);
  endtask

  task automatic check_known(input string when);
    if ($isunknown({cmp_seq_vote.valid, cmp_seq_failed, cmp_seq_busy, cmp_regs_status})) begin
      fail({"unknown output ", when});
    end
  endtask

  task automatic expect_head(input logic no_majority, input int cluster, input compact_t mismatch,
                             input shift_t shift, input pattern_t pattern);
    fail_entry_t expected;
    expected.no_majority = no_majority;
    expected.cluster = cluster_t'(cluster);
    expected.mismatch = mismatch;
    expected.shift = shift;
    expected.pattern = pattern;
    if (cmp_regs_status.head !== expected) begin
      fail($sformatf("head %h, expected %h", cmp_regs_status.head, expected));
    end
  endtask

  task automatic send_word(input compact_t [NUM_CLUSTERS-1:0] words, input shift_t shift,
                           input pattern_t pattern);
    @(negedge clk);
    compactor_word = words;
    compactor_tag = '0;
    compactor_tag.valid = 1'b1;
    compactor_tag.compare = 1'b1;
    compactor_tag.shift = shift;
    compactor_tag.pattern = pattern;
    @(negedge clk);
    compactor_tag.valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  compact_t   [NUM_CLUSTERS-1:0] words;
  signature_t [NUM_CLUSTERS-1:0] signatures;

  initial begin
    // Inputs known, every flop unknown until reset
    rst_n = 1'b1;
    regs_cfg = '0;
    regs_cfg.compare_enable = '1;
    seq_session_clear = 1'b0;
    compactor_word = '0;
    compactor_tag = '0;
    seq_cmp_snapshot = '0;
    regs_cmp_fifo_pop = 1'b0;
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check_known("after reset");
    if (cmp_regs_status !== '0 || cmp_seq_busy !== 1'b0 || cmp_seq_failed !== '0) begin
      fail("reset values");
    end

    // Clusters 3 and 9 differ in one position each
    for (int c = 0; c < NUM_CLUSTERS; c++) words[c] = 16'hA5A5;
    words[3] = 16'hA5A4;
    words[9] = 16'h25A5;
    send_word(words, 8'd5, 16'h0102);

    // An 8/8 split of position 0 is a tie
    for (int c = 0; c < NUM_CLUSTERS; c++) words[c] = (c < 8) ? 16'h0000 : 16'h0001;
    send_word(words, 8'd6, 16'h0102);
    repeat (8) @(negedge clk);
    check_known("after the words");

    if (cmp_regs_status.count !== 3) fail($sformatf("count %0d", cmp_regs_status.count));
    if (cmp_regs_status.first_fail[3] !== {1'b1, 16'h0102, 8'd5}) fail("first fail of cluster 3");
    if (cmp_regs_status.first_fail[9] !== {1'b1, 16'h0102, 8'd5}) fail("first fail of cluster 9");
    if (cmp_regs_status.first_fail[0] !== '0) fail("first fail of cluster 0");
    if (cmp_regs_status.no_majority !== 1'b1) fail("no-majority flag");
    if (cmp_regs_status.overflow !== 1'b0 || cmp_regs_status.dropped !== '0) fail("drops");

    // Interval vote with one odd cluster
    @(negedge clk);
    seq_cmp_snapshot = '0;
    seq_cmp_snapshot.valid = 1'b1;
    seq_cmp_snapshot.interval = 10'd7;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      signatures[c] = (c == 12) ? 32'h12345678 : 32'hDEADBEEF;
    end
    seq_cmp_snapshot.cluster_signature = signatures;
    @(negedge clk);
    seq_cmp_snapshot.valid = 1'b0;
    if (cmp_seq_busy !== 1'b1 || cmp_seq_vote_busy !== 1'b1) fail("busy during the vote");
    repeat (40) @(negedge clk);
    check_known("after the vote");
    if (vote_count != 1) fail($sformatf("%0d vote results", vote_count));
    if (seen_vote !== {1'b1, 10'd7, 1'b0, 32'hDEADBEEF}) fail($sformatf("vote %h", seen_vote));
    if (cmp_regs_status.vote_fail[12] !== {1'b1, 10'd7}) fail("vote fail of cluster 12");
    if (cmp_seq_failed !== 16'h1208) fail($sformatf("failed clusters %h", cmp_seq_failed));
    if (cmp_seq_busy !== 1'b0 || cmp_seq_vote_busy !== 1'b0) fail("busy after the vote");

    // Pop the three entries in order
    expect_head(1'b0, 3, 16'h0001, 8'd5, 16'h0102);
    regs_cmp_fifo_pop = 1'b1;
    @(negedge clk);
    expect_head(1'b0, 9, 16'h8000, 8'd5, 16'h0102);
    @(negedge clk);
    expect_head(1'b1, 0, 16'h0001, 8'd6, 16'h0102);
    @(negedge clk);
    regs_cmp_fifo_pop = 1'b0;
    if (cmp_regs_status.count !== 0 || cmp_regs_status.head !== '0) fail("empty after pops");

    // The session clear empties everything
    @(negedge clk);
    seq_session_clear = 1'b1;
    @(negedge clk);
    seq_session_clear = 1'b0;
    if (cmp_regs_status !== '0 || cmp_seq_failed !== '0) fail("clear");

    if (errors == 0) begin
      $display("PASS wkl_cmp directed: reset, compare, tie, vote, pops and clear");
      $finish;
    end else begin
      $display("FAIL wkl_cmp directed: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_cmp directed: watchdog");
    $fatal(1);
  end

endmodule
