// Decompressor control
//
// We register the tester channels on every core edge and, in SYNC, look for the start
// word that fixes the session's period grid. The clock controller runs the frames on that
// grid and tells us when a word is taken and what it is. An init or shift word asks for a
// ring advance two edges after it is taken, with the word on the injection sites, and the
// mask words of a frame are assembled into its mask-stream entries. A stored-pattern
// session takes its words from the fetch unit instead, in both builds: the word is
// taken at the period's decision and waits in a register until the tester's word would
// be taken, so the rest of the pipeline is the same for both sources.

module wkl_decomp
  import wkl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the compressed-session fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  phase_e                           seq_phase,
    input  logic          [NUM_CHANNELS-1:0] tester_lbist_chan,
    output logic                             lbist_tester_strobe,
    output logic                             decomp_synced,
    input  occ_decomp_t                      occ_decomp,
    output decomp_occ_t                      decomp_occ,
    output logic                             decomp_prpg_clear,
    output compact_t                         decomp_prpg_inject,
    output stream_masks_t                    decomp_xctl_stream,
    // Stored-pattern sessions
    input  logic                             seq_decomp_stored,
    input  logic                             occ_decomp_request,
    output logic                             decomp_occ_available,
    output logic                             decomp_fetch_request,
    input  logic                             fetch_decomp_available,
    input  logic          [NUM_CHANNELS-1:0] fetch_decomp_word
);

  localparam int unsigned EntryHighWidth = $bits(window_t) - NUM_CHANNELS;

  typedef logic [NUM_CHANNELS-1:0] channel_word_t;

  // Compressed or stored-pattern session in progress
  // The clock controller begins pass 0 of a stored-pattern session a cycle before the
  // sequencer leaves FILL, so FILL counts as active.
  logic active;
  logic sync_phase;
  logic stored;

  assign stored = seq_decomp_stored;
  assign sync_phase = regs_cfg.compressed && (seq_phase == PHASE_SYNC);
  assign active = (regs_cfg.compressed &&
      ((seq_phase == PHASE_SYNC) || (seq_phase == PHASE_SHIFT) || (seq_phase == PHASE_CAPTURE))) ||
      (stored &&
      ((seq_phase == PHASE_FILL) || (seq_phase == PHASE_SHIFT) || (seq_phase == PHASE_CAPTURE)));

  // Channel input register
  channel_word_t chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q <= '0;
    end else begin
      chan_q <= tester_lbist_chan;
    end
  end

  // Start word
  // The sequencer leaves SYNC on the edge that ends our pulse, and the tester still
  // drives the start word in that cycle, so a second match is blocked until the session
  // ends.
  logic start_match;
  logic synced_q;
  logic sync_seen_q;
  logic sync_seen_enable;

  assign start_match = sync_phase && !sync_seen_q && (chan_q == CHANNEL_START_WORD);
  assign sync_seen_enable = start_match || (sync_seen_q && !active);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q <= 1'b0;
    end else begin
      synced_q <= start_match;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_seen_q <= 1'b0;
    end else if (sync_seen_enable) begin
      sync_seen_q <= start_match;
    end
  end

  // Word strobe
  logic strobe_q;
  word_kind_e kind_q;
  logic [MASK_WORD_WIDTH-1:0] mask_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= 1'b0;
    end else begin
      strobe_q <= occ_decomp.take && active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q      <= WORD_MASK;
      mask_word_q <= '0;
    end else if (occ_decomp.take) begin
      kind_q      <= occ_decomp.kind;
      mask_word_q <= occ_decomp.mask_word;
    end
  end

  // Word from the fetch unit
  // The clock controller asks only while the session is active, and a word is taken when
  // one is there.
  channel_word_t fetched_q;
  channel_word_t source_word;

  assign decomp_fetch_request = occ_decomp_request;
  assign decomp_occ_available = stored && fetch_decomp_available;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q <= '0;
    end else if (occ_decomp_request && fetch_decomp_available) begin
      fetched_q <= fetch_decomp_word;
    end
  end

  assign source_word = stored ? fetched_q : chan_q;

  // Word register and ring advance
  channel_word_t word_q;
  logic stimulus_q;
  logic step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (strobe_q) begin
      word_q <= source_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stimulus_q <= 1'b0;
      step_q     <= 1'b0;
    end else begin
      stimulus_q <= strobe_q && (kind_q != WORD_MASK);
      step_q     <= stimulus_q && active;
    end
  end

  // Ring clear
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= occ_decomp.frame_start && active;
    end
  end

  // Mask stream
  // Word 2e is the low half of entry e and word 2e + 1 completes it. The first mask word
  // of a frame drops the previous frame's entries.
  logic mask_take;
  logic mask_first;
  logic active_q;
  logic stream_clear;
  channel_word_t low_half_q;
  stream_masks_t entry_q;

  // A mask word strobed after the session phase has ended reaches no entry
  assign mask_take = strobe_q && active && (kind_q == WORD_MASK);
  assign mask_first = mask_take && (mask_word_q == '0);

  // Keep the entries for one cycle after the session phase ends. After an abort the clock
  // controller still gives the shift pulse decided in the first cycle of RESTORE, and
  // X-control matches that pulse's tag against the entries in the cycle after.
  assign stream_clear = !active && !active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_half_q <= '0;
    end else if (mask_take && !mask_word_q[0]) begin
      low_half_q <= source_word;
    end
  end

  for (genvar entry = 0; entry < MASK_ENTRIES_MAX; entry++) begin : g_entry
    localparam logic [MASK_WORD_WIDTH-1:0] HighWord = MASK_WORD_WIDTH'(2 * entry + 1);

    logic entry_clear;
    logic entry_write;

    assign entry_clear = stream_clear || mask_first;
    assign entry_write = mask_take && (mask_word_q == HighWord);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[entry] <= '0;
      end else if (entry_clear || entry_write) begin
        entry_q[entry] <= entry_clear ? '0 : {source_word[EntryHighWidth-1:0], low_half_q};
      end
    end

    always_comb begin
      decomp_xctl_stream[entry] = entry_q[entry];
      decomp_xctl_stream[entry].valid = entry_q[entry].valid &&
          (regs_cfg.mask_entries > MASK_ENTRIES_WIDTH'(entry));
    end
  end

  // Outputs
  // The strobe marks tester words only
  assign lbist_tester_strobe = strobe_q && !stored;
  // An abort in the cycle of the match leaves SYNC before the pulse, which then stays low
  assign decomp_synced = synced_q && sync_phase;
  assign decomp_prpg_clear = clear_q;
  assign decomp_prpg_inject = step_q ? word_q : '0;

  always_comb begin
    decomp_occ      = '0;
    decomp_occ.step = step_q;
  end

endmodule
