// Bound checker for wkl_occ
module wkl_occ_checker
  import wkl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      test_mode,
    input logic                      ready,
    input logic                      pass_start,
    input logic                      pass_end,
    input logic                      done,
    input logic                      functional,
    input logic                      occ_prpg_advance,
    input logic                      occ_shifter_hold,
    input logic                      sample_valid,
    input logic                      sample_last,
    input logic [    SETTLE_WIDTH:0] settle_q,
    input logic                      single_pulse_q,
    input logic                      launch_slot,
    input logic                      capture_slot,
    input logic                      shift_slot,
    input logic [NUM_PARTITIONS-1:0] gate_enable_q2,
    input logic [NUM_PARTITIONS-1:0] lbist_part_se,
    input logic [NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    input logic [  NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    input logic                      pair_slot,
    input logic                      last_pass,
    input logic                      compressed_q,
    input logic                      decomp_synced,
    input logic                      decomp_step,
    input logic                      take,
    input logic                      frame_start,
    input logic                      in_shift_state,
    input logic                      word_segment,
    input logic                      shift_segment,
    input logic                      pass_last_cycle,
    input logic                      frame_last_q,
    input logic                      scan_enable,
    input logic [NUM_PARTITIONS-1:0] gate_enable,
    input logic                      stored_q,
    input logic                      skip_q,
    input logic                      word_request
);

  logic frame_mode;

  assign frame_mode = compressed_q || stored_q;

  localparam int unsigned AgeWidth = SETTLE_WIDTH + 1;
  localparam logic [AgeWidth-1:0] AgeMax = '1;
  localparam int unsigned ExitBound = 2 * SETTLE_MAX + 8;

  // Scan-enable age at the ports
  // A gate enable seen at an edge gives a pulse on that edge, and the pulse sees the
  // scan enable of the cycle that the edge ends. Out of reset the age is saturated,
  // which covers the functional clocks that run from reset. The settle time is the
  // one in force when scan enable last changed, because the register file only lets
  // it change while idle.
  logic [NUM_PARTITIONS-1:0] se_last_q;
  logic [NUM_PARTITIONS-1:0] gate_last_q;
  logic [NUM_PARTITIONS-1:0][AgeWidth-1:0] se_age_q;
  logic [NUM_PARTITIONS-1:0][AgeWidth-1:0] se_age;
  logic [NUM_PARTITIONS-1:0][SETTLE_WIDTH:0] se_settle_q;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      if (lbist_part_se[partition] != se_last_q[partition]) begin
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
      se_settle_q <= '0;
    end else begin
      se_last_q   <= lbist_part_se;
      gate_last_q <= gate_enable_q2;
      se_age_q    <= se_age;
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (lbist_part_se[partition] != se_last_q[partition]) begin
          se_settle_q[partition] <= settle_q;
        end
      end
    end
  end

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition

    // No pulse while scan enable settles
    settle_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gate_enable_q2[partition] |-> se_age[partition] >= ((lbist_part_se[partition] != se_last_q[partition]) ?
        settle_q : se_settle_q[partition]));

    // Shift pulses at least one shift period apart
    shift_spacing_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        gate_enable_q2[partition] && lbist_part_se[partition] |=>
        !(gate_enable_q2[partition] && lbist_part_se[partition]) [* SHIFT_PERIOD - 1]);

    // A first pulse with scan enable low is followed by a second one
    port_pair_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !gate_last_q[partition] && gate_enable_q2[partition] && !lbist_part_se[partition] &&
        !single_pulse_q |=> gate_enable_q2[partition]);

    // Macro hold only with scan enable low
    hold_scan_enable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lbist_part_macro_hold[partition] |-> !lbist_part_se[partition]);
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster
    // PE clock force whenever scan enable is high
    force_scan_enable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lbist_part_se[cluster] |-> lbist_clu_pe_clk_force[cluster]);
  end

  // Launch and capture pair
  pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_slot && !single_pulse_q |=> capture_slot);

  no_capture_without_launch_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_slot |-> $past(launch_slot));

  // Shift period
  // A stored-pattern session may skip periods between two samples
  sample_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n || !test_mode || stored_q)
      sample_valid && !sample_last |-> ##SHIFT_PERIOD sample_valid);

  hold_before_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n || !test_mode)
      occ_shifter_hold |=> shift_slot);

  lbist_advance_with_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_mode |-> occ_prpg_advance == occ_shifter_hold);

  // Capture pulses only with scan enable low at the ports, in both modes. The settle
  // time before them is settle_a.
  capture_scan_enable_low_a :
  assert property (@(posedge clk) disable iff (!rst_n) pair_slot |-> ##2 (lbist_part_se == '0));

  sample_before_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) sample_valid |=> &gate_enable_q2);

  no_slot_overlap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(shift_slot && (launch_slot || capture_slot)));

  // Sequencer status
  status_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ready, done, functional}));

  pass_markers_on_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start || pass_end |-> occ_shifter_hold);

  functional_clocks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      functional |-> ##2 (&gate_enable_q2) && !(|lbist_part_se));

  exit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      test_mode
  ) |-> ##[1:ExitBound] functional);

  // Compressed grid
  // Slot s marks the cycle that ends on an edge Z + 4m + s, counted from the start word's
  // pulse, which is high in the cycle that ends on Z + 2.
  localparam int unsigned SlotWidth = $clog2(SHIFT_PERIOD);
  localparam logic [SlotWidth-1:0] SlotSample = SlotWidth'(2);
  localparam logic [SlotWidth-1:0] SlotPulse = SlotWidth'(3);
  localparam logic [SlotWidth-1:0] SlotHold = SlotWidth'(0);

  logic grid_q;
  logic [SlotWidth-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_q <= 1'b0;
      slot_q <= '0;
    end else begin
      grid_q <= compressed_q && test_mode && (grid_q || decomp_synced);
      slot_q <= decomp_synced ? SlotPulse : slot_q + SlotWidth'(1);
    end
  end

  compressed_shift_pulse_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || !compressed_q || !test_mode)
      gate_enable_q2[SHARED_PARTITION] && lbist_part_se[SHARED_PARTITION]
      |-> grid_q && (slot_q == SlotPulse));

  compressed_hold_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || !compressed_q || !test_mode)
      occ_shifter_hold |-> grid_q && (slot_q == SlotHold));

  compressed_sample_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || !compressed_q || !test_mode)
      sample_valid |-> grid_q && (slot_q == SlotSample));

  compressed_take_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || !compressed_q)
      take || frame_start |-> grid_q && (slot_q == SlotHold));

  compressed_advance_is_step_a :
  assert property (@(posedge clk) disable iff (!rst_n || !compressed_q)
      occ_prpg_advance == decomp_step);

  // Mask and init periods have no pulse and keep scan enable high
  word_period_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_mode && in_shift_state && !shift_segment |-> !(|gate_enable) || pair_slot);

  word_period_scan_enable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      compressed_q && in_shift_state && word_segment && !shift_segment |-> scan_enable);

  // The pass count agrees with the sequencer's last pass
  final_pass_agrees_a :
  assert property (@(posedge clk) disable iff (!rst_n || !test_mode)
      frame_mode && pass_last_cycle |-> frame_last_q == last_pass);

  no_take_outside_compressed_a :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_mode |-> !take && !frame_start);

  // Stored-pattern sessions
  // The ring advances only with a word, and a skipped period has no pulse, sample or hold
  stored_advance_is_step_a :
  assert property (@(posedge clk) disable iff (!rst_n || !stored_q)
      occ_prpg_advance == decomp_step);

  skipped_period_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q && skip_q && in_shift_state |-> !shift_slot && !occ_shifter_hold);

  request_only_stored_a :
  assert property (@(posedge clk) disable iff (!rst_n) word_request |-> stored_q && test_mode);

endmodule

bind wkl_occ wkl_occ_checker occ_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .test_mode             (seq_occ.test_mode),
    .ready                 (occ_seq.ready),
    .pass_start            (occ_seq.pass_start),
    .pass_end              (occ_seq.pass_end),
    .done                  (occ_seq.done),
    .functional            (occ_seq.functional),
    .occ_prpg_advance      (occ_prpg_advance),
    .sample_valid          (occ_sample.valid),
    .sample_last           (occ_sample.last),
    .settle_q              (settle_q),
    .single_pulse_q        (single_pulse_q),
    .launch_slot           (launch_slot),
    .capture_slot          (capture_slot),
    .shift_slot            (shift_slot),
    .gate_enable_q2        (gate_enable_q2),
    .lbist_part_se         (lbist_part_se),
    .lbist_part_macro_hold (lbist_part_macro_hold),
    .lbist_clu_pe_clk_force(lbist_clu_pe_clk_force),
    .occ_shifter_hold      (occ_shifter_hold),
    .pair_slot             (pair_slot),
    .last_pass             (seq_occ.last_pass),
    .compressed_q          (compressed_q),
    .decomp_synced         (decomp_synced),
    .decomp_step           (decomp_occ.step),
    .take                  (occ_decomp.take),
    .frame_start           (occ_decomp.frame_start),
    .in_shift_state        (state_q == STATE_SHIFT),
    .word_segment          (word_segment),
    .shift_segment         (shift_segment),
    .pass_last_cycle       (pass_last_cycle),
    .frame_last_q          (frame_last_q),
    .scan_enable           (scan_enable),
    .gate_enable           (gate_enable),
    .stored_q              (stored_q),
    .skip_q                (skip_q),
    .word_request          (occ_decomp_request)
);
