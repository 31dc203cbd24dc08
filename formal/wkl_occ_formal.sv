// Formal harness for wkl_occ
//
// The sequencer controls are free inputs, so test mode may fall in any cycle of a pass
// or capture window. The clocking configuration is free but held constant, with the
// settle time limited to SETTLE_LIMIT and short passes to keep the state space small.
// Compressed sessions are covered too, with the start word and the decompressor's ring
// advance free, up to two patterns, one mask entry and the shortest init, and so are
// stored-pattern sessions, with the fill level, the word's arrival and the record check
// free, so that any period may be skipped.
// The properties look at the gate enables and scan enables as they leave the last
// output stage, which is what the partitions see.
module wkl_occ_formal
  import wkl_pkg::*;
#(
    parameter int unsigned SETTLE_LIMIT = 3,
    parameter int unsigned SHIFT_LIMIT  = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     test_mode,
    input logic                                     run,
    input logic                                     last_pass,
    input logic            [      SETTLE_WIDTH-1:0] settle,
    input logic                                     single_pulse,
    input logic                                     pe_force_capture,
    input shift_t                                   shift_length_m1,
    input partition_mask_t                          capture_enable,
    input partition_mask_t                          macro_bound,
    input logic                                     compressed,
    input logic                                     synced,
    input logic                                     step,
    input logic            [MASK_ENTRIES_WIDTH-1:0] mask_entries,
    input logic            [ INIT_CYCLES_WIDTH-1:0] init_cycles,
    input pattern_t                                 patterns_m1,
    input logic                                     stored,
    input logic                                     filled,
    input logic                                     available,
    input logic                                     record_ok
);

  localparam int unsigned AgeWidth = SETTLE_WIDTH + 1;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  cfg_t regs_cfg;
  seq_occ_t seq_occ;
  occ_seq_t occ_seq;
  logic prpg_advance;
  logic shifter_hold;
  occ_decomp_t occ_decomp;
  sample_t sample;
  partition_mask_t part_clk;
  partition_mask_t part_se;
  partition_mask_t part_macro_hold;
  cluster_mask_t pe_clk_force;

  always_comb begin
    regs_cfg                  = '0;
    regs_cfg.settle           = settle;
    regs_cfg.single_pulse     = single_pulse;
    regs_cfg.pe_force_capture = pe_force_capture;
    regs_cfg.shift_length_m1  = shift_length_m1;
    regs_cfg.capture_enable   = capture_enable;
    regs_cfg.macro_bound      = macro_bound;
    regs_cfg.compressed       = compressed;
    regs_cfg.mask_entries     = mask_entries;
    regs_cfg.init_cycles      = init_cycles;
    regs_cfg.patterns_m1      = patterns_m1;
    seq_occ                   = '0;
    seq_occ.test_mode         = test_mode;
    seq_occ.run               = run;
    seq_occ.last_pass         = last_pass;
  end

  wkl_occ u_occ (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (regs_cfg),
      .seq_occ               (seq_occ),
      .occ_seq               (occ_seq),
      .occ_prpg_advance      (prpg_advance),
      .occ_shifter_hold      (shifter_hold),
      .occ_sample            (sample),
      .decomp_synced         (synced),
      .decomp_occ            ('{step: step}),
      .occ_decomp            (occ_decomp),
      .seq_occ_stored        (stored),
      .fetch_occ_filled      (filled),
      .fetch_occ_record_ok   (record_ok),
      .decomp_occ_available  (available),
      .occ_decomp_request    (),
      .occ_fetch_skip        (),
      .occ_seq_frame_begin   (),
      .occ_seq_period_taken  (),
      .lbist_part_clk        (part_clk),
      .lbist_part_se         (part_se),
      .lbist_part_macro_hold (part_macro_hold),
      .lbist_clu_pe_clk_force(pe_clk_force),
      .quiesce_occ_pe_force  (1'b0)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Configuration held constant, as the register file locks it during a session
  logic [SETTLE_WIDTH-1:0] settle_q;
  logic single_pulse_q;
  logic pe_force_capture_q;
  shift_t shift_length_m1_q;
  partition_mask_t capture_enable_q;
  partition_mask_t macro_bound_q;
  logic compressed_q;
  logic stored_q;
  logic [MASK_ENTRIES_WIDTH-1:0] mask_entries_q;
  logic [INIT_CYCLES_WIDTH-1:0] init_cycles_q;
  pattern_t patterns_m1_q;

  always_ff @(posedge clk) begin
    compressed_q       <= compressed;
    stored_q           <= stored;
    mask_entries_q     <= mask_entries;
    init_cycles_q      <= init_cycles;
    patterns_m1_q      <= patterns_m1;
    settle_q           <= settle;
    single_pulse_q     <= single_pulse;
    pe_force_capture_q <= pe_force_capture;
    shift_length_m1_q  <= shift_length_m1;
    capture_enable_q   <= capture_enable;
    macro_bound_q      <= macro_bound;
  end

  always_comb begin
    assume (settle >= SETTLE_MIN && settle <= SETTLE_LIMIT);
    assume (shift_length_m1 < SHIFT_LIMIT);
    assume (mask_entries <= 1 && init_cycles == INIT_CYCLES_MIN && patterns_m1 <= 1);
    assume (!(compressed && stored));
    if (started_q) begin
      assume (settle == settle_q && single_pulse == single_pulse_q);
      assume (pe_force_capture == pe_force_capture_q && shift_length_m1 == shift_length_m1_q);
      assume (capture_enable == capture_enable_q && macro_bound == macro_bound_q);
      assume (compressed == compressed_q && mask_entries == mask_entries_q);
      assume (stored == stored_q);
      assume (init_cycles == init_cycles_q && patterns_m1 == patterns_m1_q);
    end
  end

  // Sequencer
  // Test mode comes back only after the functional clocks have been shown, because
  // the sequencer waits for them in RESTORE.
  logic test_mode_q;
  logic [AgeWidth+1:0] exit_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_mode_q <= 1'b0;
      exit_wait_q <= '0;
    end else begin
      test_mode_q <= test_mode;
      if (occ_seq.functional) begin
        exit_wait_q <= '0;
      end else if (test_mode_q && !test_mode) begin
        exit_wait_q <= 1'b1;
      end else if (exit_wait_q != '0 && exit_wait_q != '1) begin
        exit_wait_q <= exit_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (exit_wait_q != '0) begin
      assume (!test_mode);
    end
  end

  // Scan-enable age at the ports, counting the cycle of a change as 1
  partition_mask_t se_last_q;
  partition_mask_t gate_last_q;
  logic [NUM_PARTITIONS-1:0][AgeWidth-1:0] se_age_q;
  logic [NUM_PARTITIONS-1:0][AgeWidth-1:0] se_age;
  partition_mask_t gate_enable;

  assign gate_enable = u_occ.gate_enable_q2;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      if (part_se[partition] != se_last_q[partition]) begin
        se_age[partition] = AgeWidth'(1);
      end else if (se_age_q[partition] == AgeMax) begin
        se_age[partition] = AgeMax;
      end else begin
        se_age[partition] = se_age_q[partition] + AgeWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_last_q   <= '0;
      gate_last_q <= '1;
      se_age_q    <= {NUM_PARTITIONS{AgeMax}};
    end else begin
      se_last_q   <= part_se;
      gate_last_q <= gate_enable;
      se_age_q    <= se_age;
    end
  end

  // No pulse while scan enable settles, and no split launch and capture pair
  partition_mask_t pair_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= '0;
    end else begin
      pair_open_q <= ~gate_last_q & gate_enable & ~part_se & {NUM_PARTITIONS{!single_pulse}};
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (gate_enable[partition]) begin
          assert (se_age[partition] >= AgeWidth'(settle));
        end
        if (pair_open_q[partition]) begin
          assert (gate_enable[partition]);
        end
      end
    end
  end

  logic launch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= u_occ.launch_slot && !single_pulse;
    end
  end

  always_comb begin
    if (rst_n && launch_q) begin
      assert (u_occ.capture_slot);
    end
  end

  // Functional clocks within 2S + 8 cycles of test mode falling
  always_comb begin
    if (rst_n) begin
      assert (exit_wait_q <= 2 * settle + 8);
    end
  end

endmodule
