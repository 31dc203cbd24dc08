// Image checks of the pattern fetch
//
// We first check that the window ends inside the address space, and then the header one
// memory word at a time against the value that the locked
// registers give for it, range check its frame fields and work out the image size with a
// shift-and-add multiply, and give one verdict with the cause of the first failing check.
// Each record's pattern number and check word are tested as the unpacker passes them, and
// the CRC-32 of every word from header word 0 to trailer word 0 is compared with trailer
// word 1. Every 64-bit step is split over two register stages.

module wkl_fetch_check
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT,
    localparam int unsigned WordsWidth = IMAGE_SIZE_WIDTH - 3,
    localparam int unsigned WordAddrWidth = ADDR_WIDTH - 3,
    localparam int unsigned HeaderIndexWidth = $clog2(IMAGE_HEADER_WORDS)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    // Window, valid from the edge after the start
    input  logic         [      WordAddrWidth-1:0] base_words,
    output logic                                   window_ok,
    // Only the response settings are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                   regs_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [         WordsWidth-1:0] window_words,
    // Header words in order
    input  logic                                   header_valid,
    input  logic         [   HeaderIndexWidth-1:0] header_index,
    input  axi_data_t                              header_word,
    output logic                                   header_done,
    output logic                                   header_ok,
    output image_cause_e                           header_cause,
    output logic         [   HeaderIndexWidth-1:0] header_bad_index,
    output image_frame_t                           frame,
    output logic         [RECORD_STRIDE_WIDTH-1:0] stride,
    output logic         [         WordsWidth-1:0] image_words,
    // Record words
    input  logic                                   number_valid,
    input  logic                                   mask_valid,
    input  logic                                   check_valid,
    input  logic         [       NUM_CHANNELS-1:0] record_word,
    input  pattern_t                               record_number,
    output logic                                   record_checked,
    output logic                                   record_bad,
    output image_cause_e                           record_cause,
    // Image CRC
    input  logic                                   crc_valid,
    input  axi_data_t                              crc_word,
    input  logic                                   trailer_valid,
    input  axi_data_t                              trailer_word,
    output logic                                   trailer_done,
    output logic                                   trailer_ok
);

  typedef logic [IMAGE_HEADER_WORDS-1:0][AXI_DATA_WIDTH-1:0] header_words_t;
  typedef logic [HeaderIndexWidth-1:0] header_index_t;
  typedef logic [NUM_CHANNELS-1:0] channel_word_t;
  typedef logic [31:0] crc32_t;

  localparam int unsigned ProductWidth = PATTERN_WIDTH + 1 + RECORD_STRIDE_WIDTH;
  localparam int unsigned LastHeaderWord = IMAGE_HEADER_WORDS - 1;

  // CRC steps
  function automatic channel_word_t crc16_step(input channel_word_t crc, input channel_word_t data);
    channel_word_t state;
    state = crc;
    for (int bit_index = NUM_CHANNELS - 1; bit_index >= 0; bit_index--) begin
      state = {state[NUM_CHANNELS-2:0], 1'b0} ^
          ((state[NUM_CHANNELS-1] ^ data[bit_index]) ? RECORD_CHECK_POLY : '0);
    end
    return state;
  endfunction

  function automatic crc32_t crc32_step(input crc32_t crc, input axi_data_t data);
    crc32_t state;
    state = crc;
    for (int bit_index = 0; bit_index < AXI_DATA_WIDTH; bit_index++) begin
      state = {1'b0, state[31:1]} ^ ((state[0] ^ data[bit_index]) ? IMAGE_CRC_POLY_REFLECTED : '0);
    end
    return state;
  endfunction

  // Window
  // The window runs past the top of the address space when base + size carries out of the
  // address and the sum is not exactly the top. A carry out of the high base bits needs
  // them all ones, so only the low part is added.
  localparam int unsigned HighWidth = WordAddrWidth - WordsWidth;

  logic [1:0] window_step_q;
  logic [WordsWidth:0] window_sum_q;
  logic base_top_q;
  logic window_bad_q;
  logic window_ok_q;
  logic base_top;

  if (HighWidth > 0) begin : g_base_high
    assign base_top = &base_words[WordAddrWidth-1:WordsWidth];
  end else begin : g_base_low
    assign base_top = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_step_q <= '0;
    end else begin
      window_step_q <= start ? 2'b01 : {window_step_q[0], 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sum_q <= '0;
      base_top_q   <= 1'b0;
    end else if (window_step_q[0]) begin
      window_sum_q <= {1'b0, base_words[WordsWidth-1:0]} + {1'b0, window_words};
      base_top_q   <= base_top;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_bad_q <= 1'b0;
      window_ok_q  <= 1'b0;
    end else begin
      window_bad_q <= window_step_q[1] && window_sum_q[WordsWidth] && base_top_q &&
          (window_sum_q[WordsWidth-1:0] != '0);
      window_ok_q <= window_step_q[1] && !(window_sum_q[WordsWidth] && base_top_q &&
          (window_sum_q[WordsWidth-1:0] != '0));
    end
  end

  assign window_ok = window_ok_q;

  // Header as the registers give it
  // expected holds the compared settings, compared marks their bits and reserved the bits
  // that must be 0. The frame fields, the identifier and the version are in neither.
  image_header_t expected;
  image_header_t compared;
  image_header_t reserved;
  header_words_t expected_words;
  header_words_t compared_words;
  header_words_t reserved_words;

  always_comb begin
    expected = '0;
    expected.single_pulse = regs_cfg.single_pulse;
    expected.pe_force_capture = regs_cfg.pe_force_capture;
    expected.capture_enable = regs_cfg.capture_enable;
    expected.macro_bound = regs_cfg.macro_bound;
    expected.static_mask_cluster = regs_cfg.static_mask_cluster;
    expected.static_mask_shared = regs_cfg.static_mask_shared;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      expected.windows[window].entry = regs_cfg.windows[window];
    end

    compared = '0;
    compared.single_pulse = 1'b1;
    compared.pe_force_capture = 1'b1;
    compared.capture_enable = '1;
    compared.macro_bound = '1;
    compared.static_mask_cluster = '1;
    compared.static_mask_shared = '1;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      compared.windows[window].entry = '1;
    end

    reserved = '0;
    reserved.reserved_tail = '1;
    reserved.reserved_mask = '1;
    reserved.reserved_bound = '1;
    reserved.reserved_capture = '1;
    reserved.reserved_mode = '1;
    reserved.reserved_frame = '1;
    reserved.reserved_version = '1;
    for (int window = 0; window < NUM_WINDOWS; window++) begin
      reserved.windows[window].reserved = '1;
    end
  end

  assign expected_words = expected;
  assign compared_words = compared;
  assign reserved_words = reserved;

  // Header stage 1: the word beside its expected value
  logic h1_valid_q;
  header_index_t h1_index_q;
  axi_data_t h1_word_q;
  axi_data_t h1_expected_q;
  axi_data_t h1_compared_q;
  axi_data_t h1_reserved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= header_valid && !start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_index_q    <= '0;
      h1_word_q     <= '0;
      h1_expected_q <= '0;
      h1_compared_q <= '0;
      h1_reserved_q <= '0;
    end else if (header_valid) begin
      h1_index_q    <= header_index;
      h1_word_q     <= header_word;
      h1_expected_q <= expected_words[header_index];
      h1_compared_q <= compared_words[header_index];
      h1_reserved_q <= reserved_words[header_index];
    end
  end

  // Header stage 2: one flag per check
  // Only the word 0 and word 1 fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  image_header_t h1_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic h1_first;
  logic h1_frame;

  // Word 0's and word 1's fields are both read from the stage-1 word
  assign h1_fields = image_header_t'({
    {(IMAGE_HEADER_WORDS - 2) * AXI_DATA_WIDTH{1'b0}}, h1_word_q, h1_word_q
  });
  assign h1_first = h1_index_q == header_index_t'(0);
  assign h1_frame = h1_index_q == header_index_t'(1);

  logic h2_valid_q;
  logic h2_last_q;
  header_index_t h2_index_q;
  logic ident_bad_q;
  logic version_bad_q;
  logic format_bad_q;
  logic settings_bad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_valid_q <= 1'b0;
      h2_last_q  <= 1'b0;
    end else begin
      h2_valid_q <= h1_valid_q && !start;
      h2_last_q  <= h1_valid_q && !start && (h1_index_q == header_index_t'(LastHeaderWord));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_index_q     <= '0;
      ident_bad_q    <= 1'b0;
      version_bad_q  <= 1'b0;
      format_bad_q   <= 1'b0;
      settings_bad_q <= 1'b0;
    end else if (h1_valid_q) begin
      h2_index_q <= h1_index_q;
      ident_bad_q <= h1_first && (h1_fields.ident != IMAGE_IDENT);
      version_bad_q <= h1_first && (h1_fields.version != IMAGE_VERSION);
      format_bad_q   <= ((h1_word_q & h1_reserved_q) != '0) ||
          (h1_frame && ((h1_fields.init_cycles < INIT_CYCLES_WIDTH'(INIT_CYCLES_MIN)) ||
                        (h1_fields.mask_entries > 3'(MASK_ENTRIES_MAX))));
      settings_bad_q <= ((h1_word_q ^ h1_expected_q) & h1_compared_q) != '0;
    end
  end

  // Frame fields, from word 1 as it passes stage 1
  image_frame_t frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (h1_valid_q && h1_frame) begin
      frame_q.patterns_m1     <= h1_fields.patterns_m1;
      frame_q.shift_length_m1 <= h1_fields.shift_length_m1;
      frame_q.init_cycles     <= h1_fields.init_cycles;
      frame_q.mask_entries    <= h1_fields.mask_entries;
    end
  end

  // Image size
  // R = ceil((2 + 2E + I + L) / 4) and the image is 16 + (N + 1) R + 2 words, with
  // N + 1 = patterns_m1 + 2 records. The multiply takes one bit of R per cycle from the
  // edge after word 1 passes stage 1, and is done long before word 15 gets there. E and I out of range give a wrong size,
  // which does not matter because the format check refuses the header first.
  localparam int unsigned SumWidth = RECORD_STRIDE_WIDTH + 2;

  logic size_load_q;
  logic [RECORD_STRIDE_WIDTH-1:0] stride_q;
  logic [RECORD_STRIDE_WIDTH-1:0] multiplier_q;
  logic [ProductWidth-1:0] multiplicand_q;
  logic [ProductWidth-1:0] product_q;
  logic [RECORD_STRIDE_WIDTH:0] steps_q;
  logic [WordsWidth-1:0] image_words_q;
  logic size_done_q;
  logic size_bad_q;
  // The sum is divided by 4
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumWidth-1:0] stride_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stride_sum = SumWidth'(6) + SumWidth'({frame_q.mask_entries, 1'b0}) +
      SumWidth'(frame_q.init_cycles) + SumWidth'(frame_q.shift_length_m1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_load_q <= 1'b0;
    end else begin
      size_load_q <= h1_valid_q && h1_frame && !start;
    end
  end

  // steps_q is a one-hot shift register that marks the multiplier bits still to add,
  // and its top bit ends the multiply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stride_q       <= '0;
      multiplier_q   <= '0;
      multiplicand_q <= '0;
      product_q      <= '0;
      steps_q        <= '0;
    end else if (start) begin
      steps_q <= '0;
    end else if (size_load_q) begin
      stride_q       <= stride_sum[SumWidth-1:2];
      multiplier_q   <= stride_sum[SumWidth-1:2];
      multiplicand_q <= ProductWidth'(frame_q.patterns_m1) + ProductWidth'(2);
      product_q      <= '0;
      steps_q        <= (RECORD_STRIDE_WIDTH + 1)'(1);
    end else if (steps_q != '0 && !steps_q[RECORD_STRIDE_WIDTH]) begin
      multiplier_q   <= multiplier_q >> 1;
      multiplicand_q <= multiplicand_q << 1;
      product_q      <= product_q + (multiplier_q[0] ? multiplicand_q : '0);
      steps_q        <= steps_q << 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_words_q <= '0;
      size_done_q   <= 1'b0;
      size_bad_q    <= 1'b0;
    end else if (start) begin
      size_done_q <= 1'b0;
    end else begin
      image_words_q <= WordsWidth'(product_q) +
          WordsWidth'(IMAGE_HEADER_WORDS + IMAGE_TRAILER_WORDS);
      size_done_q <= steps_q[RECORD_STRIDE_WIDTH] && !size_load_q;
      size_bad_q <= image_words_q > window_words;
    end
  end

  // Verdict
  // Each word check keeps whether it failed and the first word that failed it, and the
  // cause is the first failed check in the order of image_cause_e. The size check names
  // word 1, whose fields give the size.
  typedef enum logic [1:0] {
    CHECK_IDENT,
    CHECK_VERSION,
    CHECK_FORMAT,
    CHECK_SETTINGS
  } header_check_e;
  localparam int unsigned HeaderChecks = 4;

  logic [HeaderChecks-1:0] h2_failed;
  logic [HeaderChecks-1:0] failed_q;
  header_index_t [HeaderChecks-1:0] first_index_q;
  logic words_seen_q;
  logic verdict_due_q;
  logic header_done_q;
  logic header_ok_q;
  image_cause_e header_cause_q;
  header_index_t header_bad_index_q;

  always_comb begin
    h2_failed = '0;
    h2_failed[CHECK_IDENT] = ident_bad_q;
    h2_failed[CHECK_VERSION] = version_bad_q;
    h2_failed[CHECK_FORMAT] = format_bad_q;
    h2_failed[CHECK_SETTINGS] = settings_bad_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q      <= '0;
      first_index_q <= '0;
    end else if (start) begin
      failed_q <= '0;
    end else if (h2_valid_q) begin
      for (int check = 0; check < HeaderChecks; check++) begin
        if (h2_failed[check] && !failed_q[check]) begin
          failed_q[check]      <= 1'b1;
          first_index_q[check] <= h2_index_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_seen_q  <= 1'b0;
      verdict_due_q <= 1'b0;
    end else if (start || header_done_q) begin
      words_seen_q  <= 1'b0;
      verdict_due_q <= 1'b0;
    end else begin
      words_seen_q  <= words_seen_q || h2_last_q;
      verdict_due_q <= words_seen_q && size_done_q && !verdict_due_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_done_q      <= 1'b0;
      header_ok_q        <= 1'b0;
      header_cause_q     <= IMAGE_CAUSE_NONE;
      header_bad_index_q <= '0;
    end else if (start) begin
      header_done_q      <= 1'b0;
      header_ok_q        <= 1'b0;
      header_cause_q     <= IMAGE_CAUSE_NONE;
      header_bad_index_q <= '0;
    end else if (window_bad_q) begin
      header_done_q      <= 1'b1;
      header_ok_q        <= 1'b0;
      header_cause_q     <= IMAGE_CAUSE_WINDOW;
      header_bad_index_q <= '0;
    end else if (verdict_due_q && !header_done_q) begin
      header_done_q <= 1'b1;
      header_ok_q   <= !size_bad_q && (failed_q == '0);
      if (failed_q[CHECK_IDENT]) begin
        header_cause_q     <= IMAGE_CAUSE_IDENT;
        header_bad_index_q <= first_index_q[CHECK_IDENT];
      end else if (failed_q[CHECK_VERSION]) begin
        header_cause_q     <= IMAGE_CAUSE_VERSION;
        header_bad_index_q <= first_index_q[CHECK_VERSION];
      end else if (failed_q[CHECK_FORMAT]) begin
        header_cause_q     <= IMAGE_CAUSE_FORMAT;
        header_bad_index_q <= first_index_q[CHECK_FORMAT];
      end else if (size_bad_q) begin
        header_cause_q     <= IMAGE_CAUSE_SIZE;
        header_bad_index_q <= header_index_t'(1);
      end else if (failed_q[CHECK_SETTINGS]) begin
        header_cause_q     <= IMAGE_CAUSE_SETTINGS;
        header_bad_index_q <= first_index_q[CHECK_SETTINGS];
      end
    end
  end

  assign header_done = header_done_q;
  assign header_ok = header_ok_q;
  assign header_cause = header_cause_q;
  assign header_bad_index = header_bad_index_q;
  assign frame = frame_q;
  assign stride = stride_q;
  assign image_words = image_words_q;

  // Record check
  channel_word_t check_crc_q;
  logic number_bad_q;
  logic record_checked_q;
  logic record_bad_q;
  logic check_bad;

  assign check_bad = number_bad_q || (record_word != check_crc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_crc_q <= '0;
    end else if (number_valid || mask_valid) begin
      check_crc_q <= crc16_step(number_valid ? RECORD_CHECK_INIT : check_crc_q, record_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_bad_q <= 1'b0;
    end else if (number_valid) begin
      number_bad_q <= record_word != record_number;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_checked_q <= 1'b0;
      record_bad_q     <= 1'b0;
    end else if (start || number_valid || check_valid) begin
      record_checked_q <= check_valid && !start;
      record_bad_q     <= check_valid && !start && check_bad;
    end
  end

  assign record_checked = record_checked_q;
  assign record_bad = record_bad_q;
  assign record_cause = number_bad_q ? IMAGE_CAUSE_NUMBER : IMAGE_CAUSE_CHECK;

  // Image CRC
  // The data term of a word is registered first, and the state takes it in the next
  // cycle with its own term. Both steps are linear, so together they are one CRC step.
  crc32_t data_term_q;
  logic   data_term_valid_q;
  crc32_t crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_term_valid_q <= 1'b0;
    end else begin
      data_term_valid_q <= crc_valid && !start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_term_q <= '0;
    end else if (crc_valid) begin
      data_term_q <= crc32_step('0, crc_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= IMAGE_CRC_INIT;
    end else if (start) begin
      crc_q <= IMAGE_CRC_INIT;
    end else if (data_term_valid_q) begin
      crc_q <= crc32_step(crc_q, '0) ^ data_term_q;
    end
  end

  // Trailer word 1 is compared once the last data term has reached the state
  logic [1:0] trailer_due_q;
  axi_data_t trailer_word_q;
  logic trailer_done_q;
  logic trailer_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_due_q <= '0;
    end else begin
      trailer_due_q <= start ? '0 : {trailer_due_q[0], trailer_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_word_q <= '0;
    end else if (trailer_valid) begin
      trailer_word_q <= trailer_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_done_q <= 1'b0;
      trailer_ok_q   <= 1'b0;
    end else if (start || trailer_due_q[1]) begin
      trailer_done_q <= !start;
      trailer_ok_q   <= !start && (trailer_word_q == {32'h0, crc_q ^ IMAGE_CRC_FINAL_XOR});
    end
  end

  assign trailer_done = trailer_done_q;
  assign trailer_ok   = trailer_ok_q;

endmodule
