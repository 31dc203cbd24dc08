// Bound checker for wkl_decomp
module wkl_decomp_checker
  import wkl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   compressed,
    input logic          [MASK_ENTRIES_WIDTH-1:0] mask_entries,
    input logic          [ INIT_CYCLES_WIDTH-1:0] init_cycles,
    input phase_e                                 seq_phase,
    input logic                                   active,
    input logic          [      NUM_CHANNELS-1:0] chan_q,
    input logic          [      NUM_CHANNELS-1:0] word_q,
    input word_kind_e                             kind_q,
    input logic                                   lbist_tester_strobe,
    input logic                                   strobe,
    input logic                                   stored,
    input logic                                   decomp_synced,
    input logic                                   take,
    input logic          [   MASK_WORD_WIDTH-1:0] take_mask_word,
    input logic                                   step,
    input logic                                   decomp_prpg_clear,
    input compact_t                               decomp_prpg_inject,
    input stream_masks_t                          decomp_xctl_stream
);

  localparam int unsigned SlotWidth = $clog2(SHIFT_PERIOD);
  localparam logic [SlotWidth-1:0] SlotStrobe = SlotWidth'(1);
  localparam logic [SlotWidth-1:0] SlotStep = SlotWidth'(3);
  localparam int unsigned CountWidth = 8;

  logic quiet;
  logic quiet_controls;
  logic stream_valid;

  always_comb begin
    stream_valid = 1'b0;
    for (int entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin
      stream_valid |= decomp_xctl_stream[entry].valid;
    end
  end

  assign quiet_controls = !strobe && !decomp_synced && !step && !decomp_prpg_clear &&
      (decomp_prpg_inject == '0);
  assign quiet = quiet_controls && !stream_valid;

  // The pin marks tester words only
  tester_strobe_compressed_a :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_tester_strobe |-> strobe && !stored);

  // Start word
  synced_in_sync_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_synced |-> compressed && (seq_phase == PHASE_SYNC));

  synced_on_start_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_synced |-> $past(
      chan_q == CHANNEL_START_WORD
  ));

  synced_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_synced |=> !decomp_synced);

  // Grid from the start word
  logic grid_q;
  logic [SlotWidth-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_q <= 1'b0;
      slot_q <= '0;
    end else begin
      grid_q <= active && (grid_q || decomp_synced);
      slot_q <= decomp_synced ? SlotStep : slot_q + SlotWidth'(1);
    end
  end

  // A stored-pattern session has no grid
  strobe_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || stored)
      strobe |-> grid_q && (slot_q == SlotStrobe));

  step_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || stored)
      step |-> grid_q && (slot_q == SlotStep));

  clear_on_grid_a :
  assert property (@(posedge clk) disable iff (!rst_n || stored)
      decomp_prpg_clear |-> grid_q && (slot_q == SlotStrobe));

  // Every take in a session is strobed, and every init or shift word advances the ring
  // two edges after its strobe with the word on the injection sites
  take_strobed_a :
  assert property (@(posedge clk) disable iff (!rst_n) take && active |=> strobe);

  strobe_from_take_a :
  assert property (@(posedge clk) disable iff (!rst_n) strobe |-> $past(take));

  stimulus_stepped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      strobe && (kind_q != WORD_MASK) ##1 active ##1 active |-> step);

  step_from_stimulus_a :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> $past(
      strobe, 2
  ) && $past(
      kind_q != WORD_MASK, 2
  ));

  inject_with_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject == (step ? word_q : '0));

  // Only the final frame of a stored-pattern session with no mask entries is cleared on
  // the ring advance of the last shift word before it, which reaches no chain
  clear_apart_from_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_prpg_clear && step |-> stored && (mask_entries == '0) && (kind_q == WORD_SHIFT));

  // Frame order seen by the ring
  // After a clear the ring takes exactly I init words and then the shift words, so the
  // first init word always meets a cleared ring.
  logic fresh_q;
  logic [CountWidth-1:0] init_count_q;
  logic step_init;
  logic step_shift;

  assign step_init  = step && (kind_q == WORD_INIT);
  assign step_shift = step && (kind_q == WORD_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= 1'b0;
      init_count_q <= '0;
    end else if (decomp_prpg_clear) begin
      fresh_q      <= 1'b1;
      init_count_q <= '0;
    end else if (step_init) begin
      init_count_q <= init_count_q + CountWidth'(1);
    end else if (step_shift) begin
      fresh_q <= 1'b0;
    end
  end

  init_after_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) step_init |-> fresh_q);

  shift_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_shift && fresh_q |-> init_count_q == CountWidth'(init_cycles));

  // Mask words come in order within a frame
  logic mask_strobe;
  logic [MASK_WORD_WIDTH-1:0] mask_word_q;
  logic [MASK_WORD_WIDTH-1:0] last_mask_word_q;

  assign mask_strobe = strobe && (kind_q == WORD_MASK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_word_q      <= '0;
      last_mask_word_q <= '0;
    end else begin
      if (take) begin
        mask_word_q <= take_mask_word;
      end
      if (mask_strobe) begin
        last_mask_word_q <= mask_word_q;
      end
    end
  end

  mask_word_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_strobe |-> {1'b0, mask_word_q} < {mask_entries, 1'b0});

  mask_word_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_strobe && (mask_word_q != '0) |-> mask_word_q == last_mask_word_q + MASK_WORD_WIDTH'(1));

  // Entries change only with a mask word in a session, and they stay for one cycle after
  // it, in which the tag of the last shift pulse after an abort is masked
  logic active_before_q;
  logic active_two_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_before_q     <= 1'b0;
      active_two_before_q <= 1'b0;
    end else begin
      active_before_q     <= active;
      active_two_before_q <= active_before_q;
    end
  end

  stream_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (active && !mask_strobe) || (!active && active_before_q) |=> $stable(
      decomp_xctl_stream
  ));

  for (genvar entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin : g_entry
    stream_entry_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        decomp_xctl_stream[entry].valid |-> mask_entries > MASK_ENTRIES_WIDTH'(entry));
  end

  // Nothing outside a compressed or stored-pattern session, but the entries of its last
  // frame in the second cycle after it
  idle_outside_session_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !active && !active_before_q |-> quiet_controls && (!stream_valid || active_two_before_q));

  idle_lbist_a :
  assert property (@(posedge clk) disable iff (!rst_n) !compressed && !stored |-> quiet);

endmodule

bind wkl_decomp wkl_decomp_checker decomp_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .compressed         (regs_cfg.compressed),
    .mask_entries       (regs_cfg.mask_entries),
    .init_cycles        (regs_cfg.init_cycles),
    .seq_phase          (seq_phase),
    .active             (active),
    .chan_q             (chan_q),
    .word_q             (word_q),
    .kind_q             (kind_q),
    .lbist_tester_strobe(lbist_tester_strobe),
    .strobe             (strobe_q),
    .stored             (stored),
    .decomp_synced      (decomp_synced),
    .take               (occ_decomp.take),
    .take_mask_word     (occ_decomp.mask_word),
    .step               (decomp_occ.step),
    .decomp_prpg_clear  (decomp_prpg_clear),
    .decomp_prpg_inject (decomp_prpg_inject),
    .decomp_xctl_stream (decomp_xctl_stream)
);
