// On-chip clock controller
//
// A small state machine times the shift passes, and a window event counter times
// the scan-enable drop, the launch and capture pulses and the scan-enable rise of each
// capture window, running on into the next pass when the settle time is short. All
// partition controls leave through two register stages. A gate enable decided in
// cycle u gives a partition pulse on the edge that ends cycle u + 2, and that pulse
// sees the scan enable decided in the same cycle u, so we do every settle count in
// this local time base. In a compressed session the period phase runs freely from the
// decompressor's start word, and a segment register walks each frame through its
// capture, mask, init and shift periods. A stored-pattern session walks the same frames
// with the LBIST capture window between them, and a period whose word has not arrived
// is skipped whole.
module wkl_occ
  import wkl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the clocking fields of the session configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  seq_occ_t                         seq_occ,
    output occ_seq_t                         occ_seq,
    output logic                             occ_prpg_advance,
    output logic                             occ_shifter_hold,
    output sample_t                          occ_sample,
    input  logic                             decomp_synced,
    input  decomp_occ_t                      decomp_occ,
    output occ_decomp_t                      occ_decomp,
    // Stored-pattern sessions
    input  logic                             seq_occ_stored,
    input  logic                             fetch_occ_filled,
    input  logic                             fetch_occ_record_ok,
    input  logic                             decomp_occ_available,
    output logic                             occ_decomp_request,
    output logic                             occ_fetch_skip,
    output logic                             occ_seq_frame_begin,
    output logic                             occ_seq_period_taken,
    output logic        [NUM_PARTITIONS-1:0] lbist_part_clk,
    output logic        [NUM_PARTITIONS-1:0] lbist_part_se,
    output logic        [NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    output logic        [  NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    input  logic                             quiesce_occ_pe_force
);

  localparam int unsigned CountWidth = SETTLE_WIDTH + 1;
  localparam int unsigned PhaseWidth = $clog2(SHIFT_PERIOD);
  localparam logic [PhaseWidth-1:0] AdvancePhase = PhaseWidth'(0);
  localparam logic [PhaseWidth-1:0] PulsePhase = PhaseWidth'(2);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(SHIFT_PERIOD - 1);

  typedef logic [CountWidth-1:0] count_t;

  typedef enum logic [1:0] {
    SEGMENT_CAPTURE,
    SEGMENT_MASK,
    SEGMENT_INIT,
    SEGMENT_SHIFT
  } segment_e;

  typedef enum logic [2:0] {
    STATE_FUNCTIONAL,
    STATE_ENTER,
    STATE_READY,
    STATE_SHIFT,
    STATE_WINDOW,
    STATE_FINISH,
    STATE_DONE,
    STATE_EXIT
  } state_e;

  // Clocking configuration
  // The register file keeps these fields locked during a session, so one register
  // stage here only delays changes made while idle.
  count_t settle;
  count_t settle_q;
  count_t launch_at_q;
  count_t capture_at_q;
  count_t window_last_q;
  count_t window_cycles_q;
  logic single_pulse_q;
  logic pe_force_capture_q;
  shift_t shift_last_q;
  partition_mask_t capture_enable_q;
  partition_mask_t macro_bound_q;
  logic compressed_q;
  logic stored_q;
  logic has_mask_q;
  shift_t mask_last_q;
  shift_t init_last_q;
  shift_t capture_last_q;
  pattern_t pass_last_q;
  logic [MASK_ENTRIES_WIDTH-1:0] mask_entries;

  count_t capture_periods;

  assign settle = (regs_cfg.settle == '0) ? count_t'(1) : count_t'(regs_cfg.settle);

  // C = ceil((2S - 1) / 4), which is (S + 1) / 2 rounded down
  assign capture_periods = (settle + count_t'(1)) >> 1;
  assign mask_entries = (regs_cfg.mask_entries > MASK_ENTRIES_WIDTH'(MASK_ENTRIES_MAX)) ?
      MASK_ENTRIES_WIDTH'(MASK_ENTRIES_MAX) : regs_cfg.mask_entries;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q           <= count_t'(SETTLE_DEFAULT);
      launch_at_q        <= count_t'(SETTLE_DEFAULT - 1);
      capture_at_q       <= count_t'(SETTLE_DEFAULT);
      window_last_q      <= count_t'(SETTLE_DEFAULT + 1);
      window_cycles_q    <= count_t'(2 * SETTLE_DEFAULT - 1);
      single_pulse_q     <= 1'b0;
      pe_force_capture_q <= 1'b0;
      shift_last_q       <= '0;
      capture_enable_q   <= '0;
      macro_bound_q      <= '0;
      compressed_q       <= 1'b0;
      stored_q           <= 1'b0;
      has_mask_q         <= 1'b0;
      mask_last_q        <= '0;
      init_last_q        <= '0;
      capture_last_q     <= '0;
      pass_last_q        <= '0;
    end else begin
      settle_q <= settle;
      launch_at_q <= settle - count_t'(1);
      capture_at_q <= settle;
      window_last_q <= regs_cfg.single_pulse ? settle : settle + count_t'(1);
      window_cycles_q    <= regs_cfg.single_pulse ? (settle << 1) - count_t'(2) :
                                                    (settle << 1) - count_t'(1);
      single_pulse_q <= regs_cfg.single_pulse;
      pe_force_capture_q <= regs_cfg.pe_force_capture;
      shift_last_q <= regs_cfg.shift_length_m1;
      capture_enable_q <= regs_cfg.capture_enable;
      macro_bound_q <= regs_cfg.macro_bound;
      compressed_q <= regs_cfg.compressed;
      stored_q <= seq_occ_stored;
      has_mask_q <= (mask_entries != '0);
      mask_last_q <= shift_t'({mask_entries, 1'b0}) - shift_t'(1);
      init_last_q <= shift_t'(regs_cfg.init_cycles) - shift_t'(1);
      capture_last_q <= shift_t'(capture_periods) - shift_t'(1);
      pass_last_q <= regs_cfg.patterns_m1;
    end
  end

  // Control state
  state_e state_q;
  state_e state_next;
  count_t count_q;
  logic [PhaseWidth-1:0] phase_q;
  shift_t shift_q;
  count_t event_q;
  logic event_active_q;
  count_t quiet_q;
  segment_e segment_q;
  logic frame_last_q;

  logic frame_mode;
  logic skip_now;
  logic skip_q;
  logic shift_segment;
  logic shift_slot;
  logic advance_slot;
  logic pass_last_cycle;
  logic final_pass;
  logic window_start;
  logic launch_slot;
  logic capture_slot;
  logic pair_slot;
  logic exit_ready;
  logic exit_entry;

  // In an LBIST session every pass is all shift periods, so the segment is ignored. A
  // skipped period has no advance, pulse, sample or pass end.
  assign frame_mode = compressed_q || stored_q;
  assign shift_segment = !frame_mode || (segment_q == SEGMENT_SHIFT);
  assign shift_slot = (state_q == STATE_SHIFT) && (phase_q == PulsePhase) && shift_segment &&
      !skip_q;
  assign advance_slot = (state_q == STATE_SHIFT) && (phase_q == AdvancePhase) && shift_segment &&
      !skip_now;
  assign pass_last_cycle = (state_q == STATE_SHIFT) && (phase_q == LastPhase) &&
      (shift_q == shift_last_q) && shift_segment && !skip_q;
  assign final_pass = frame_mode ? frame_last_q : seq_occ.last_pass;
  assign window_start = pass_last_cycle && seq_occ.test_mode && !final_pass;
  assign launch_slot = event_active_q && (event_q == launch_at_q);
  assign capture_slot = event_active_q && (event_q == capture_at_q) && !single_pulse_q;
  assign pair_slot = launch_slot || capture_slot;
  // At least one quiet cycle even at settle 1, so that the partition resets, which are
  // asserted two edges before the first functional pulse, never meet a falling scan enable
  assign exit_ready = (state_q == STATE_EXIT) && !event_active_q &&
      (quiet_q >= settle_q - count_t'(1)) && (quiet_q != '0);
  assign exit_entry = (state_next == STATE_EXIT) && (state_q != STATE_EXIT);

  // Next state
  // A compressed session starts its grid on the start word and stays in STATE_SHIFT
  // through the capture, mask and init periods of every frame. A stored-pattern session
  // starts once the fetch unit has filled its buffer.
  logic pass_go;

  assign pass_go = compressed_q ? decomp_synced :
      stored_q ? (seq_occ.run && fetch_occ_filled) : seq_occ.run;

  always_comb begin
    unique case (state_q)
      STATE_FUNCTIONAL: state_next = seq_occ.test_mode ? STATE_ENTER : STATE_FUNCTIONAL;
      STATE_ENTER:
      state_next = !seq_occ.test_mode ? STATE_EXIT :
          (count_q == settle_q) ? STATE_READY : STATE_ENTER;
      STATE_READY:
      state_next = !seq_occ.test_mode ? STATE_EXIT : pass_go ? STATE_SHIFT : STATE_READY;
      STATE_SHIFT:
      state_next = !seq_occ.test_mode ? STATE_EXIT : !pass_last_cycle ? STATE_SHIFT :
          final_pass ? STATE_FINISH : compressed_q ? STATE_SHIFT :
          (window_cycles_q != '0) ? STATE_WINDOW : STATE_SHIFT;
      STATE_WINDOW:
      state_next = !seq_occ.test_mode ? STATE_EXIT :
          (count_q == window_cycles_q - count_t'(1)) ? STATE_SHIFT : STATE_WINDOW;
      STATE_FINISH:
      state_next = !seq_occ.test_mode ? STATE_EXIT :
          (count_q == settle_q - count_t'(1)) ? STATE_DONE : STATE_FINISH;
      STATE_DONE: state_next = !seq_occ.test_mode ? STATE_EXIT : STATE_DONE;
      // STATE_EXIT
      default: state_next = exit_ready ? STATE_FUNCTIONAL : STATE_EXIT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_FUNCTIONAL;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // Settle and window length counter
  logic count_enable;

  assign count_enable = (state_next != state_q) ||
      (state_q inside {STATE_ENTER, STATE_WINDOW, STATE_FINISH});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= (state_next != state_q) ? '0 : count_q + count_t'(1);
    end
  end

  // Skipped periods
  // At phase 0 of a mask, init or shift period of a stored-pattern session we ask the
  // fetch unit for the period's word, and the period is skipped when none is there. The
  // first shift period of a pass also waits for its record's check. A held period asks
  // for nothing, so that it never takes the word of the period that follows the check,
  // and tells the fetch unit to count it as skipped instead.
  logic period_slot;
  logic word_needed;
  logic record_hold;

  assign period_slot = stored_q && seq_occ.test_mode && (state_q == STATE_SHIFT) &&
      (phase_q == AdvancePhase);
  assign word_needed = (segment_q == SEGMENT_MASK) || (segment_q == SEGMENT_INIT) ||
      ((segment_q == SEGMENT_SHIFT) && !frame_last_q);
  assign record_hold = (segment_q == SEGMENT_SHIFT) && (shift_q == '0) && !fetch_occ_record_ok;
  assign skip_now = period_slot && ((word_needed && !decomp_occ_available) || record_hold);
  assign occ_decomp_request = period_slot && word_needed && !record_hold;
  assign occ_fetch_skip = period_slot && record_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= 1'b0;
    end else if (phase_q == AdvancePhase) begin
      skip_q <= skip_now;
    end
  end

  // Compressed frame segments
  // shift_q counts the periods of the current segment. The pass count only has to
  // tell the frame of pass N, which has no init periods and takes no shift words.
  logic frame_mode_start;
  logic period_end;
  logic segment_end;
  logic shift_segment_end;
  shift_t segment_last;
  segment_e segment_next;
  segment_e segment_first;
  pattern_t frame_pass_q;
  logic frame_first_q;
  logic frame_enable;

  assign frame_mode_start = frame_mode && (state_q == STATE_READY) && (state_next == STATE_SHIFT);
  assign period_end = frame_mode && (state_q == STATE_SHIFT) && (phase_q == LastPhase);
  assign segment_end = period_end && (shift_q == segment_last) && !skip_q;
  assign shift_segment_end = segment_end && (segment_q == SEGMENT_SHIFT);
  assign segment_first = has_mask_q ? SEGMENT_MASK : SEGMENT_INIT;
  assign frame_enable = frame_mode_start || period_end;

  always_comb begin
    unique case (segment_q)
      SEGMENT_CAPTURE: segment_last = capture_last_q;
      SEGMENT_MASK:    segment_last = mask_last_q;
      SEGMENT_INIT:    segment_last = init_last_q;
      default:         segment_last = shift_last_q;
    endcase
  end

  // A stored-pattern frame has no capture segment, since its window runs in STATE_WINDOW,
  // and the frame that follows the last shift period is pass N when this one is N - 1.
  logic next_frame_last;

  assign next_frame_last = (frame_pass_q == pass_last_q);

  always_comb begin
    unique case (segment_q)
      SEGMENT_SHIFT:
      segment_next = !stored_q ? SEGMENT_CAPTURE : has_mask_q ? SEGMENT_MASK :
          next_frame_last ? SEGMENT_SHIFT : SEGMENT_INIT;
      SEGMENT_CAPTURE:
      segment_next = has_mask_q ? SEGMENT_MASK : frame_last_q ? SEGMENT_SHIFT : SEGMENT_INIT;
      SEGMENT_MASK: segment_next = frame_last_q ? SEGMENT_SHIFT : SEGMENT_INIT;
      default: segment_next = SEGMENT_SHIFT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q     <= SEGMENT_SHIFT;
      frame_pass_q  <= '0;
      frame_last_q  <= 1'b0;
      frame_first_q <= 1'b0;
    end else if (frame_enable) begin
      if (frame_mode_start) begin
        segment_q     <= segment_first;
        frame_pass_q  <= '0;
        frame_last_q  <= 1'b0;
        frame_first_q <= 1'b1;
      end else begin
        if (segment_end) begin
          segment_q <= segment_next;
        end
        if (shift_segment_end) begin
          frame_pass_q <= frame_pass_q + pattern_t'(1);
          frame_last_q <= (frame_pass_q == pass_last_q);
        end
        frame_first_q <= shift_segment_end;
      end
    end
  end

  // Shift period phase and shift cycle
  // The phase of a compressed session never restarts, so every period stays on the
  // tester's grid.
  logic shift_enable;
  logic shift_restart;
  logic phase_restart;
  logic [PhaseWidth-1:0] phase_next;
  shift_t shift_next;

  assign shift_enable = (state_q == STATE_SHIFT);
  assign phase_restart = (state_next != STATE_SHIFT) || (pass_last_cycle && !compressed_q);
  assign shift_restart = (state_next != STATE_SHIFT) ||
      (frame_mode ? segment_end : pass_last_cycle);
  assign phase_next = phase_restart ? '0 : phase_q + PhaseWidth'(1);
  assign shift_next = shift_restart ? '0 :
      ((phase_q == LastPhase) && !skip_q) ? shift_q + SHIFT_WIDTH'(1) : shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      shift_q <= '0;
    end else if (shift_enable) begin
      phase_q <= phase_next;
      shift_q <= shift_next;
    end
  end

  // Window events
  // The counter starts on the edge after the last shift pulse of a pass is decided
  // and keeps counting into the next pass. An exit before the launch slot cancels the
  // window, and an exit at or after it lets the capture pulse follow.
  logic   event_enable;
  logic   event_cancel;
  logic   event_stop;
  logic   event_active_next;
  count_t event_next;

  assign event_cancel = exit_entry && (event_q < launch_at_q);
  assign event_stop = event_cancel || (event_q == window_last_q);
  assign event_enable = window_start || event_active_q;
  assign event_active_next = window_start || !event_stop;
  assign event_next = (window_start || event_stop) ? '0 : event_q + count_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_active_q <= 1'b0;
      event_q        <= '0;
    end else if (event_enable) begin
      event_active_q <= event_active_next;
      event_q        <= event_next;
    end
  end

  // Partition controls before the output stages
  logic scan_enable;
  logic functional_clocks;
  partition_mask_t gate_enable;
  partition_mask_t macro_hold;
  logic pe_force;

  always_comb begin
    unique case (state_q)
      STATE_ENTER: scan_enable = (count_q != '0);
      STATE_READY: scan_enable = 1'b1;
      STATE_SHIFT, STATE_WINDOW: scan_enable = !event_active_q;
      default: scan_enable = 1'b0;
    endcase
  end

  assign functional_clocks = (state_q == STATE_FUNCTIONAL);
  assign gate_enable = functional_clocks ? '1 :
      ({NUM_PARTITIONS{shift_slot}} | ({NUM_PARTITIONS{pair_slot}} & capture_enable_q));
  assign macro_hold = {NUM_PARTITIONS{event_active_q}} & macro_bound_q;
  assign pe_force = scan_enable || (pe_force_capture_q && event_active_q);

  // Quiet cycles since the last pulse of any kind or scan enable high
  logic quiet;
  logic quiet_enable;

  assign quiet = !(|gate_enable) && !scan_enable;
  assign quiet_enable = !quiet || (quiet_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '1;
    end else if (quiet_enable) begin
      quiet_q <= quiet ? quiet_q + count_t'(1) : '0;
    end
  end

  // Output stages
  // Both stages are per partition so that the last one can sit next to its clock gate.
  partition_mask_t gate_enable_q1;
  partition_mask_t gate_enable_q2;
  partition_mask_t macro_hold_q1;
  partition_mask_t macro_hold_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_enable_q1 <= '1;
      gate_enable_q2 <= '1;
      macro_hold_q1  <= '0;
      macro_hold_q2  <= '0;
    end else begin
      gate_enable_q1 <= gate_enable;
      gate_enable_q2 <= gate_enable_q1;
      macro_hold_q1  <= macro_hold;
      macro_hold_q2  <= macro_hold_q1;
    end
  end

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_clock_gate
    wkl_clock_gate u_clock_gate (
        .clk      (clk),
        .enable   (gate_enable_q2[partition]),
        .gated_clk(lbist_part_clk[partition])
    );
  end

  assign lbist_part_macro_hold = macro_hold_q2;

  // Scan enable and PE clock force copies
  // The copies hold the same value and synthesis would merge them, so every copy
  // carries keep. One merged flop would drive every partition across the die.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_scan_enable_copy
    logic scan_enable_q1;
    logic scan_enable_q2;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_enable_q1 <= 1'b0;
        scan_enable_q2 <= 1'b0;
      end else begin
        scan_enable_q1 <= scan_enable;
        scan_enable_q2 <= scan_enable_q1;
      end
    end

    assign lbist_part_se[partition] = scan_enable_q2;
  end

  // The MBIST force comes from the quiesce unit's flop, which is low in every LBIST
  // session, so the OR behind the output stage never glitches.
  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_pe_force_copy
    logic pe_force_q1;
    logic pe_force_q2;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pe_force_q1 <= 1'b0;
        pe_force_q2 <= 1'b0;
      end else begin
        pe_force_q1 <= pe_force;
        pe_force_q2 <= pe_force_q1;
      end
    end

    assign lbist_clu_pe_clk_force[cluster] = pe_force_q2 || quiesce_occ_pe_force;
  end

  // Stimulus advance and scan-out sample
  logic advance_q;
  logic pass_start_q;
  logic pass_end_q;
  sample_t sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q    <= 1'b0;
      pass_start_q <= 1'b0;
      pass_end_q   <= 1'b0;
    end else begin
      advance_q    <= advance_slot;
      pass_start_q <= advance_slot && (shift_q == '0);
      pass_end_q   <= advance_slot && (shift_q == shift_last_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q.valid <= 1'b0;
    end else begin
      sample_q.valid <= shift_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q.shift <= '0;
      sample_q.last  <= 1'b0;
    end else if (shift_slot) begin
      sample_q.shift <= shift_q;
      sample_q.last  <= (shift_q == shift_last_q);
    end
  end

  // An LBIST pass advances the ring and the hold bits together. In compressed and
  // stored-pattern sessions the ring advances when the decompressor injects a word, a
  // cycle before the hold bits sample it for the next shift cycle.
  assign occ_shifter_hold = advance_q;
  assign occ_prpg_advance = frame_mode ? decomp_occ.step : advance_q;
  assign occ_sample = sample_q;

  // Decompressor commands
  // A take decided at phase 0 reaches the decompressor at phase 1, and its strobe is high
  // at phase 2, the cycle after the channel input register took the word from the pins.
  logic take_slot;
  logic frame_start_slot;
  logic shift_frame_clear;
  logic word_segment;
  word_kind_e word_kind;
  occ_decomp_t decomp_q;

  assign word_segment = (segment_q == SEGMENT_MASK) || (segment_q == SEGMENT_INIT) ||
      ((segment_q == SEGMENT_SHIFT) && !frame_last_q);
  assign take_slot = frame_mode && seq_occ.test_mode && (state_q == STATE_SHIFT) &&
      (phase_q == AdvancePhase) && word_segment && !skip_now;
  assign frame_start_slot = frame_mode && seq_occ.test_mode && (state_q == STATE_SHIFT) &&
      (((phase_q == AdvancePhase) && frame_first_q) || shift_frame_clear);

  // A stored-pattern frame that opens with a shift period (pass N with no mask entries)
  // gets its ring clear from the pulse phase of the last shift period before it. A clear
  // from the frame's own first period would land after the hold bits have sampled the
  // ring for shift cycle 0. The early clear meets the ring advance of the last shift word
  // and wins over it.
  assign shift_frame_clear = stored_q && shift_slot && (shift_q == shift_last_q) &&
      (segment_next == SEGMENT_SHIFT);

  always_comb begin
    unique case (segment_q)
      SEGMENT_MASK: word_kind = WORD_MASK;
      SEGMENT_INIT: word_kind = WORD_INIT;
      default:      word_kind = WORD_SHIFT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_q.take        <= 1'b0;
      decomp_q.frame_start <= 1'b0;
    end else begin
      decomp_q.take        <= take_slot;
      decomp_q.frame_start <= frame_start_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_q.kind      <= WORD_MASK;
      decomp_q.mask_word <= '0;
    end else if (take_slot) begin
      decomp_q.kind      <= word_kind;
      decomp_q.mask_word <= shift_q[MASK_WORD_WIDTH-1:0];
    end
  end

  assign occ_decomp = decomp_q;

  // Sequencer status
  logic ready_q;
  logic capture_q;
  logic done_q;
  logic functional_q;
  logic capture_enable;

  // A stored-pattern frame shows SHIFT from its first period, whatever the period takes
  logic stored_frame_first;

  assign stored_frame_first = period_slot && frame_first_q;
  assign capture_enable = window_start || exit_entry || (advance_slot && shift_q == '0) ||
      stored_frame_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      done_q       <= 1'b0;
      functional_q <= 1'b1;
    end else begin
      ready_q      <= (state_next == STATE_READY);
      done_q       <= (state_next == STATE_DONE);
      functional_q <= (state_next == STATE_FUNCTIONAL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
    end else if (capture_enable) begin
      capture_q <= window_start;
    end
  end

  // Pass 0 of a stored-pattern session begins with its first period, which the sequencer
  // shows as the end of FILL, and every taken period restarts the watchdog.
  logic begin_pending_q;
  logic frame_begin_q;
  logic period_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begin_pending_q <= 1'b0;
      frame_begin_q   <= 1'b0;
      period_taken_q  <= 1'b0;
    end else begin
      begin_pending_q <= (stored_q && (state_q == STATE_READY) && (state_next == STATE_SHIFT)) ||
          (begin_pending_q && (state_q != STATE_SHIFT));
      frame_begin_q <= begin_pending_q && (state_q == STATE_SHIFT);
      period_taken_q <= period_slot && !skip_now;
    end
  end

  assign occ_seq_frame_begin  = frame_begin_q;
  assign occ_seq_period_taken = period_taken_q;

  always_comb begin
    occ_seq            = '0;
    occ_seq.ready      = ready_q;
    occ_seq.pass_start = pass_start_q;
    occ_seq.pass_end   = pass_end_q;
    occ_seq.capture    = capture_q;
    occ_seq.done       = done_q;
    occ_seq.functional = functional_q;
  end

endmodule
