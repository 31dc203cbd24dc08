// Pattern fetch for stored-pattern sessions
//
// We read the image from system memory as an AXI4 read master, keep it in a 128-word
// prefetch buffer and hand the decompressor control one 16-bit channel word at a time.
// The words leaving the buffer are checked on the way: the header against the locked
// registers, each record's pattern number and check word, and the image CRC against the
// trailer. The address handshake and the owed beats live in wkl_fetch_drain on the bus
// reset, so a core reset or an abort never breaks a burst that is already on the bus.

module wkl_fetch
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH   = AXI_ADDR_WIDTH_DEFAULT,
    parameter int unsigned BUFFER_DEPTH = PREFETCH_DEPTH,
    parameter int unsigned BURST_BEATS  = AXI_BURST_BEATS_MAX,
    parameter int unsigned BURSTS_OWED  = AXI_BURSTS_OWED_MAX
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  rst_axi_n,
    // AXI4 read master
    output axi_ar_t                               lbist_axi_ar,
    input  logic                                  axi_lbist_arready,
    input  axi_r_t                                axi_lbist_r,
    output logic                                  lbist_axi_rready,
    // Locked configuration
    input  cfg_t                                  regs_cfg,
    // Only the address bits of the base inside ADDR_WIDTH are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  image_cfg_t                            regs_image_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // Sequencer
    input  logic                                  seq_fetch_start,
    input  logic                                  seq_fetch_abort,
    input  logic                                  seq_fetch_clear,
    output logic                                  fetch_seq_header_done,
    output logic                                  fetch_seq_header_ok,
    output image_frame_t                          fetch_seq_frame,
    output logic                                  fetch_seq_filled,
    output logic                                  fetch_seq_record_checked,
    output logic                                  fetch_seq_record_bad,
    output logic                                  fetch_seq_trailer_done,
    output logic                                  fetch_seq_trailer_ok,
    output image_goldens_t                        fetch_seq_goldens,
    output logic                                  fetch_seq_abort,
    output logic                                  fetch_seq_cause_set,
    output logic                                  fetch_drain_busy,
    output logic                                  fetch_bus_reset,
    // Decompressor control
    input  logic                                  decomp_fetch_request,
    input  logic                                  occ_fetch_skip,
    output logic                                  fetch_decomp_available,
    output logic           [    NUM_CHANNELS-1:0] fetch_decomp_word,
    // Register file
    output logic                                  fetch_regs_error,
    output image_cause_e                          fetch_regs_cause,
    output axi_addr_t                             fetch_regs_bad_addr,
    output logic                                  fetch_regs_header_ok,
    output logic           [SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods
);

  localparam int unsigned WordsWidth = IMAGE_SIZE_WIDTH - 3;
  localparam int unsigned LenWidth = $clog2(BURST_BEATS);
  localparam int unsigned BeatsOwedWidth = $clog2(BURSTS_OWED * BURST_BEATS + 1);
  localparam int unsigned BurstsOwedWidth = $clog2(BURSTS_OWED + 1);
  localparam int unsigned IndexWidth = $clog2(BUFFER_DEPTH);
  localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned WordAddrWidth = ADDR_WIDTH - 3;
  localparam int unsigned PageWordsWidth = 9;
  localparam int unsigned HeaderIndexWidth = $clog2(IMAGE_HEADER_WORDS);
  localparam int unsigned LaneWidth = $clog2(CHANNEL_WORDS_PER_BEAT);
  localparam int unsigned SegmentWidth = SHIFT_WIDTH;
  localparam int unsigned RecordWidth = PATTERN_WIDTH + 1;

  if ((1 << IndexWidth) != BUFFER_DEPTH) begin : g_depth_check
    $fatal(1, "wkl_fetch: BUFFER_DEPTH must be a power of two");
  end

  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [NUM_CHANNELS-1:0] channel_word_t;

  // Bus reset
  // The drain stage leaves the bus reset on the second edge after rst_axi_n rises.
  logic axi_rst_n;

  wkl_reset_sync u_axi_reset (
      .clk        (clk),
      .rst_async_n(rst_axi_n),
      .rst_sync_n (axi_rst_n)
  );

  // The bus reset asserts between edges, so the core side sees it only through a
  // synchronizer. It samples the drain stage's reset rather than the pin, because the
  // reset synchronizer holds that low until two edges after the pin rises, so a pulse
  // shorter than a cycle still reaches the first stage. The synchronizer has no reset,
  // so neither reset can change its output between edges, and the two edges of the core
  // reset's release flush it.
  logic bus_reset_sync;

  wkl_sync u_bus_reset_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(!axi_rst_n),
      .sync_out(bus_reset_sync)
  );

  // Session
  // running_q is high from the start until an abort, the session end or an image error
  // that stops the unit. Only then are words delivered.
  logic running_q;
  logic stop;
  logic fatal;
  logic header_refused;

  assign stop = seq_fetch_abort || seq_fetch_clear || fatal || header_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (seq_fetch_start || stop) begin
      running_q <= seq_fetch_start && !stop;
    end
  end

  // Running state of the last edge
  // A beat accepted on an edge, and a record or trailer verdict registered on it, are
  // judged in the next cycle against this flop, so that an error found on the edge of an
  // abort still counts. An edge that ends the session without an abort counts as stopped.
  logic completing;
  logic found_running_q;

  assign completing = seq_fetch_clear && !seq_fetch_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_running_q <= 1'b0;
    end else begin
      found_running_q <= running_q && !completing;
    end
  end

  // Image configuration, taken with the start
  word_addr_t base_q;
  logic [WordAddrWidth-PageWordsWidth-1:0] base_page_next_q;
  logic [WordsWidth-1:0] window_words_q;
  logic [AXI_CACHE_WIDTH-1:0] cache_q;
  logic [AXI_PROT_WIDTH-1:0] prot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q         <= '0;
      window_words_q <= '0;
      cache_q        <= '0;
      prot_q         <= '0;
    end else if (seq_fetch_start) begin
      base_q         <= regs_image_cfg.base[ADDR_WIDTH-1:3];
      window_words_q <= regs_image_cfg.size[IMAGE_SIZE_WIDTH-1:3];
      cache_q        <= regs_image_cfg.cache;
      prot_q         <= regs_image_cfg.prot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_page_next_q <= '0;
    end else begin
      base_page_next_q <= base_q[WordAddrWidth-1:PageWordsWidth] + 1'b1;
    end
  end

  // Nothing is read before the window check has passed
  logic window_ok;
  logic window_checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_checked_q <= 1'b0;
    end else if (seq_fetch_start || window_ok) begin
      window_checked_q <= window_ok && !seq_fetch_start;
    end
  end

  // Drain stage and burst planning
  logic issue_valid;
  logic [ADDR_WIDTH-1:0] issue_addr;
  logic [LenWidth-1:0] issue_len;
  logic [AXI_CACHE_WIDTH-1:0] issue_cache;
  logic [AXI_PROT_WIDTH-1:0] issue_prot;
  logic issue_taken;
  logic beat_valid;
  axi_data_t beat_data;
  axi_resp_e beat_resp;
  logic drain_busy;
  logic header_accept;
  logic [WordsWidth-1:0] image_words;
  logic beat_write;
  logic filled;
  logic queue_pop;

  // The counts are read by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BeatsOwedWidth-1:0] beats_owed;
  logic [BurstsOwedWidth-1:0] bursts_owed;
  logic [CountWidth-1:0] reserved;
  logic [CountWidth-1:0] outstanding;
  logic [CountWidth-1:0] held;
  /* verilator lint_on UNUSEDSIGNAL */

  wkl_fetch_drain #(
      .ADDR_WIDTH (ADDR_WIDTH),
      .BURST_BEATS(BURST_BEATS),
      .BURSTS_OWED(BURSTS_OWED)
  ) u_drain (
      .clk              (clk),
      .rst_axi_n        (axi_rst_n),
      .issue_valid      (issue_valid),
      .issue_addr       (issue_addr),
      .issue_len        (issue_len),
      .issue_cache      (issue_cache),
      .issue_prot       (issue_prot),
      .issue_taken      (issue_taken),
      .lbist_axi_ar     (lbist_axi_ar),
      .axi_lbist_arready(axi_lbist_arready),
      .axi_lbist_r      (axi_lbist_r),
      .lbist_axi_rready (lbist_axi_rready),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data),
      .beat_resp        (beat_resp),
      .beats_owed       (beats_owed),
      .bursts_owed      (bursts_owed),
      .busy             (drain_busy)
  );

  wkl_fetch_issue #(
      .ADDR_WIDTH  (ADDR_WIDTH),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .BURST_BEATS (BURST_BEATS)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (seq_fetch_start),
      .stop        (stop),
      .hold        (!window_checked_q),
      .base        (regs_image_cfg.base[ADDR_WIDTH-1:0]),
      .cache       (cache_q),
      .prot        (prot_q),
      .first_words (WordsWidth'(IMAGE_HEADER_WORDS)),
      .limit_valid (header_accept),
      .limit_words (image_words),
      .beat_write  (beat_write),
      .word_release(queue_pop),
      .issue_valid (issue_valid),
      .issue_addr  (issue_addr),
      .issue_len   (issue_len),
      .issue_cache (issue_cache),
      .issue_prot  (issue_prot),
      .issue_taken (issue_taken),
      .reserved    (reserved),
      .outstanding (outstanding),
      .held        (held),
      .filled      (filled)
  );

  // Drain flag
  // The synchronized level is two edges late, so a burst taken on either of the last two
  // edges counts too. A stored-pattern start then never meets an address or a beat that
  // the flag does not show.
  logic drain_busy_sync;
  logic issue_taken_last_q;

  wkl_sync u_drain_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(drain_busy),
      .sync_out(drain_busy_sync)
  );

  // No reset, so a burst taken on the core reset's first edge still shows after it
  always_ff @(posedge clk) begin
    issue_taken_last_q <= issue_taken;
  end

  // Beats into the buffer
  // A beat with an error response is not written, and it stops the unit.
  logic beat_taken;
  logic beat_error;

  assign beat_taken = beat_valid && found_running_q;
  assign beat_error = beat_taken && beat_resp[1] && !completing;
  assign beat_write = beat_taken && !beat_resp[1];

  // Address of the beat now arriving, as a word address
  // Each address counter steps its low 9 bits and takes a precomputed increment of the
  // rest on a wrap, so no stage holds a full-width add.
  word_addr_t beat_addr_q;
  logic [WordAddrWidth-PageWordsWidth-1:0] beat_page_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_addr_q <= '0;
    end else if (seq_fetch_start) begin
      beat_addr_q <= regs_image_cfg.base[ADDR_WIDTH-1:3];
    end else if (beat_taken) begin
      beat_addr_q[PageWordsWidth-1:0] <= beat_addr_q[PageWordsWidth-1:0] + 1'b1;
      if (&beat_addr_q[PageWordsWidth-1:0]) begin
        beat_addr_q[WordAddrWidth-1:PageWordsWidth] <= beat_page_next_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_page_next_q <= '0;
    end else begin
      beat_page_next_q <= beat_addr_q[WordAddrWidth-1:PageWordsWidth] + 1'b1;
    end
  end

  // Prefetch buffer
  logic [IndexWidth-1:0] write_pointer_q;
  logic [IndexWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic read_enable;
  axi_data_t read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (seq_fetch_start) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (beat_write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read_enable) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(beat_write) - CountWidth'(read_enable);
    end
  end

  wkl_regfile_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_DATA_WIDTH)
  ) u_buffer (
      .clk         (clk),
      .write_enable(beat_write),
      .write_addr  (write_pointer_q),
      .write_data  (beat_data),
      .read_enable (read_enable),
      .read_addr   (read_pointer_q),
      .read_data   (read_data)
  );

  // Word queue
  // Two words wait behind the buffer's read register, so the unpacker can cross a memory
  // word without a gap. A read is issued only when both slots are free of it.
  axi_data_t queue_q[2];
  logic [1:0] queue_count_q;
  logic read_pending_q;
  logic queue_push;
  logic queue_valid;
  axi_data_t head;

  assign read_enable = running_q && (count_q != '0) &&
      ((queue_count_q + 2'(read_pending_q)) < 2'd2);
  assign queue_push = read_pending_q && running_q;
  assign queue_valid = queue_count_q != '0;
  assign head = queue_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read_enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (seq_fetch_start) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_q[0] <= (queue_count_q == 2'd2) ? queue_q[1] : read_data;
    end else if (queue_push && (queue_count_q == 2'd0)) begin
      queue_q[0] <= read_data;
    end
    if (queue_push && ((queue_count_q == 2'd2) || (queue_count_q == 2'd1 && !queue_pop))) begin
      queue_q[1] <= read_data;
    end
  end

  // Unpacker
  // The header goes to the checks a word a cycle. Each record is walked one channel word
  // per step through its segments, and the memory word is popped with its last lane or
  // when the rest of it is padding. A step that puts a word on the port, and the pattern
  // number that opens the next record, wait until the port is empty.
  //
  // The port counts as free only from the edge after a take. The request comes from the
  // clock controller's phase decode in the same cycle, and letting it reach the step
  // would put the whole unpacker and queue behind it. A period is four cycles long, so
  // the word is back on the port two cycles before the next request.
  typedef enum logic [2:0] {
    REGION_IDLE,
    REGION_HEADER,
    REGION_VERDICT,
    REGION_RECORD,
    REGION_TRAILER,
    REGION_CRC,
    REGION_DONE
  } region_e;

  typedef enum logic [2:0] {
    SEGMENT_NUMBER,
    SEGMENT_MASK,
    SEGMENT_CHECK,
    SEGMENT_INIT,
    SEGMENT_SHIFT,
    SEGMENT_SKIP
  } segment_e;

  region_e region_q;
  segment_e segment_q;
  logic [HeaderIndexWidth-1:0] header_index_q;
  logic [LaneWidth-1:0] lane_q;
  logic [SegmentWidth-1:0] segment_left_q;
  logic [RECORD_STRIDE_WIDTH-1:0] words_left_q;
  logic [RecordWidth-1:0] record_q;
  logic [RecordWidth-1:0] last_record_q;
  logic [RecordWidth-1:0] record_next_q;
  logic out_valid_q;
  channel_word_t out_word_q;

  image_frame_t frame;
  logic [RECORD_STRIDE_WIDTH-1:0] stride;
  logic header_done;
  logic header_ok;
  image_cause_e header_cause;
  logic [HeaderIndexWidth-1:0] header_bad_index;
  logic record_checked;
  logic record_bad;
  image_cause_e record_cause;
  logic trailer_done;
  logic trailer_ok;

  channel_word_t lane_word;
  logic take;
  logic port_free;
  logic last_record;
  logic delivers;
  logic step;
  logic segment_last;
  logic lane_last;
  logic record_end;

  assign lane_word = head[NUM_CHANNELS*lane_q+:NUM_CHANNELS];
  assign take = decomp_fetch_request && out_valid_q && running_q;
  assign port_free = !out_valid_q;
  assign last_record = record_q == last_record_q;
  assign delivers = (segment_q == SEGMENT_MASK) || (segment_q == SEGMENT_INIT) ||
      (segment_q == SEGMENT_SHIFT);
  assign segment_last = segment_left_q == '0;
  assign lane_last = &lane_q;

  always_comb begin
    step = 1'b0;
    if (running_q && region_q == REGION_RECORD && queue_valid) begin
      unique case (segment_q)
        SEGMENT_NUMBER, SEGMENT_MASK, SEGMENT_INIT, SEGMENT_SHIFT: step = port_free;
        SEGMENT_CHECK: step = 1'b1;
        default: step = 1'b0;
      endcase
    end
  end

  // Pops and the end of a record
  logic header_pop;
  logic skip_pop;
  logic trailer_pop;
  logic crc_pop;

  assign header_pop = running_q && (region_q == REGION_HEADER) && queue_valid;
  assign skip_pop = running_q && (region_q == REGION_RECORD) && (segment_q == SEGMENT_SKIP) &&
      queue_valid;
  assign trailer_pop = running_q && (region_q == REGION_TRAILER || region_q == REGION_CRC) &&
      queue_valid;
  assign queue_pop = header_pop || skip_pop || trailer_pop || (step && lane_last);
  assign record_end = (skip_pop || (step && lane_last)) &&
      (words_left_q == RECORD_STRIDE_WIDTH'(1));
  assign crc_pop = queue_pop && (region_q != REGION_CRC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q       <= REGION_IDLE;
      segment_q      <= SEGMENT_NUMBER;
      header_index_q <= '0;
      lane_q         <= '0;
      segment_left_q <= '0;
      words_left_q   <= '0;
      record_q       <= '0;
      last_record_q  <= '0;
    end else if (seq_fetch_start) begin
      region_q       <= REGION_HEADER;
      header_index_q <= '0;
    end else if (!running_q) begin
      region_q <= REGION_IDLE;
    end else begin
      unique case (region_q)
        REGION_HEADER: begin
          if (header_pop) begin
            header_index_q <= header_index_q + 1'b1;
            if (&header_index_q) begin
              region_q <= REGION_VERDICT;
            end
          end
        end

        REGION_VERDICT: begin
          if (header_done && header_ok) begin
            region_q       <= REGION_RECORD;
            segment_q      <= SEGMENT_NUMBER;
            segment_left_q <= '0;
            lane_q         <= '0;
            words_left_q   <= stride;
            record_q       <= '0;
            last_record_q  <= RecordWidth'(frame.patterns_m1) + 1'b1;
          end
        end

        REGION_RECORD: begin
          if (step) begin
            lane_q         <= lane_q + 1'b1;
            segment_left_q <= segment_left_q - 1'b1;
            if (segment_last) begin
              unique case (segment_q)
                SEGMENT_NUMBER: begin
                  if (frame.mask_entries != '0) begin
                    segment_q      <= SEGMENT_MASK;
                    segment_left_q <= SegmentWidth'({frame.mask_entries, 1'b0}) - 1'b1;
                  end else begin
                    segment_q      <= SEGMENT_CHECK;
                    segment_left_q <= '0;
                  end
                end
                SEGMENT_MASK: begin
                  segment_q      <= SEGMENT_CHECK;
                  segment_left_q <= '0;
                end
                SEGMENT_INIT: begin
                  segment_q      <= SEGMENT_SHIFT;
                  segment_left_q <= frame.shift_length_m1;
                end
                default: begin
                  if (segment_q == SEGMENT_CHECK && !last_record) begin
                    segment_q      <= SEGMENT_INIT;
                    segment_left_q <= SegmentWidth'(frame.init_cycles) - 1'b1;
                  end else begin
                    segment_q <= SEGMENT_SKIP;
                  end
                end
              endcase
            end
          end
          if (queue_pop) begin
            words_left_q <= words_left_q - 1'b1;
          end
          if (record_end) begin
            if (last_record) begin
              region_q <= REGION_TRAILER;
            end else begin
              segment_q      <= SEGMENT_NUMBER;
              segment_left_q <= '0;
              lane_q         <= '0;
              words_left_q   <= stride;
              record_q       <= record_next_q;
            end
          end
        end

        REGION_TRAILER: begin
          if (trailer_pop) begin
            region_q <= REGION_CRC;
          end
        end

        REGION_CRC: begin
          if (trailer_pop) begin
            region_q <= REGION_DONE;
          end
        end

        default: ;
      endcase
    end
  end

  // The next record number is registered ahead, because the start has priority over the
  // step and synthesis folds the whole enable into the incrementer's carry. The number
  // only steps after a record that put at least five words on the port, so the copy is
  // always current by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_next_q <= '0;
    end else begin
      record_next_q <= record_q + 1'b1;
    end
  end

  // Word on the port
  logic out_load;

  assign out_load = step && delivers;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (seq_fetch_start || !running_q || out_load || take) begin
      out_valid_q <= out_load && running_q && !seq_fetch_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word_q <= '0;
    end else if (out_load) begin
      out_word_q <= lane_word;
    end
  end

  // Checks
  logic number_step;
  logic check_step;

  assign number_step = step && (segment_q == SEGMENT_NUMBER);
  assign check_step  = step && (segment_q == SEGMENT_CHECK);

  wkl_fetch_check #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (seq_fetch_start),
      .base_words      (base_q),
      .window_ok       (window_ok),
      .regs_cfg        (regs_cfg),
      .window_words    (window_words_q),
      .header_valid    (header_pop),
      .header_index    (header_index_q),
      .header_word     (head),
      .header_done     (header_done),
      .header_ok       (header_ok),
      .header_cause    (header_cause),
      .header_bad_index(header_bad_index),
      .frame           (frame),
      .stride          (stride),
      .image_words     (image_words),
      .number_valid    (number_step),
      .mask_valid      (step && (segment_q == SEGMENT_MASK)),
      .check_valid     (check_step),
      .record_word     (lane_word),
      .record_number   (record_q[PATTERN_WIDTH-1:0]),
      .record_checked  (record_checked),
      .record_bad      (record_bad),
      .record_cause    (record_cause),
      .crc_valid       (crc_pop),
      .crc_word        (head),
      .trailer_valid   (trailer_pop && (region_q == REGION_CRC)),
      .trailer_word    (head),
      .trailer_done    (trailer_done),
      .trailer_ok      (trailer_ok)
  );

  // Header verdict
  // The limit of the image replaces the header's 16 words on the edge on which the verdict
  // is first seen in VERDICT, so the data bursts follow at once.
  assign header_accept  = running_q && (region_q == REGION_VERDICT) && header_done && header_ok;
  assign header_refused = running_q && header_done && !header_ok;

  // The header counts as accepted only when no abort meets the verdict
  logic accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
    end else if (seq_fetch_start || header_accept) begin
      accepted_q <= header_accept && !stop && !seq_fetch_start;
    end
  end

  // Trailer word 0
  image_goldens_t goldens_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goldens_q <= '0;
    end else if (trailer_pop && (region_q == REGION_TRAILER)) begin
      goldens_q <= image_goldens_t'(head);
    end
  end

  // Addresses of the record and trailer words
  // head_addr_q is the address of the word at the queue head, number_addr_q and
  // check_addr_q those of the words holding the record's pattern number and check word,
  // and crc_addr_q that of trailer word 1. A check word in the last lane has already
  // moved the head when the check is seen, so its address is kept on the check step.
  word_addr_t head_addr_q;
  word_addr_t number_addr_q;
  word_addr_t check_addr_q;
  word_addr_t crc_addr_q;
  logic [WordAddrWidth-PageWordsWidth-1:0] head_page_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_addr_q <= '0;
    end else if (seq_fetch_start) begin
      head_addr_q <= regs_image_cfg.base[ADDR_WIDTH-1:3];
    end else if (queue_pop) begin
      head_addr_q[PageWordsWidth-1:0] <= head_addr_q[PageWordsWidth-1:0] + 1'b1;
      if (&head_addr_q[PageWordsWidth-1:0]) begin
        head_addr_q[WordAddrWidth-1:PageWordsWidth] <= head_page_next_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_page_next_q <= '0;
    end else begin
      head_page_next_q <= head_addr_q[WordAddrWidth-1:PageWordsWidth] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_addr_q <= '0;
    end else if (number_step) begin
      number_addr_q <= head_addr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_addr_q <= '0;
    end else if (check_step) begin
      check_addr_q <= head_addr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_addr_q <= '0;
    end else if (trailer_pop && (region_q == REGION_CRC)) begin
      crc_addr_q <= head_addr_q;
    end
  end

  // Header word address, the base plus the failing word's index
  word_addr_t header_addr;
  logic [PageWordsWidth:0] header_offset;

  assign header_offset = {1'b0, base_q[PageWordsWidth-1:0]} + (PageWordsWidth + 1)'(header_bad_index);
  assign header_addr = {
    header_offset[PageWordsWidth] ? base_page_next_q : base_q[WordAddrWidth-1:PageWordsWidth],
    header_offset[PageWordsWidth-1:0]
  };

  // Image errors
  // Only the first error of a session is reported. The bad record is seen one edge after
  // its check word, and the trailer mismatch once the CRC has been compared. An error that
  // aborts is dropped on an edge that ends the session without an abort, since the
  // sequencer would take its abort only after the end. Its abort pulse is held back when
  // the sequencer stops the unit on the same edge, so that every pulse is taken.
  logic record_failed;
  logic trailer_failed;
  logic bus_lost;
  logic error_seen_q;
  logic error_q;
  logic abort_q;
  image_cause_e cause_q;
  word_addr_t bad_addr_q;
  logic trailer_seen_q;
  image_cause_e cause_next;
  word_addr_t bad_addr_next;

  assign record_failed = found_running_q && record_checked && record_bad && !completing;
  assign bus_lost = running_q && bus_reset_sync;
  assign fatal = (running_q && (beat_error || record_failed)) || bus_lost;
  assign trailer_failed = found_running_q && trailer_done && !trailer_ok && !trailer_seen_q;

  // Errors found on the same edge keep the one with the lower code
  always_comb begin
    if (header_refused) begin
      cause_next    = header_cause;
      bad_addr_next = header_addr;
    end else if (beat_error) begin
      cause_next    = (beat_resp == AXI_RESP_DECERR) ? IMAGE_CAUSE_DECERR : IMAGE_CAUSE_SLVERR;
      bad_addr_next = beat_addr_q;
    end else if (record_failed) begin
      cause_next    = record_cause;
      bad_addr_next = (record_cause == IMAGE_CAUSE_NUMBER) ? number_addr_q : check_addr_q;
    end else if (trailer_failed) begin
      cause_next    = IMAGE_CAUSE_CRC;
      bad_addr_next = crc_addr_q;
    end else begin
      cause_next    = IMAGE_CAUSE_BUS_RESET;
      bad_addr_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_seen_q <= 1'b0;
    end else begin
      trailer_seen_q <= trailer_done && !seq_fetch_start;
    end
  end

  logic error_now;
  logic abort_now;
  logic error_late;

  assign error_now = !error_seen_q && (beat_error || record_failed || (bus_lost && !completing) ||
      header_refused || trailer_failed);
  assign abort_now = error_now && fatal && !seq_fetch_abort && !seq_fetch_clear;

  // An error judged after the stop is recorded on the coming edge, which is too late for
  // the session end that the sequencer may post on it, so it counts as set already. It
  // reads flops only, because the stop inputs arrive late.
  assign error_late = !running_q && found_running_q && !error_seen_q &&
      ((beat_valid && beat_resp[1]) || (record_checked && record_bad) ||
       (trailer_done && !trailer_ok && !trailer_seen_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
      error_q      <= 1'b0;
      abort_q      <= 1'b0;
    end else begin
      error_seen_q <= !seq_fetch_start && (error_seen_q || error_now);
      error_q      <= !seq_fetch_start && error_now;
      abort_q      <= !seq_fetch_start && abort_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q    <= IMAGE_CAUSE_NONE;
      bad_addr_q <= '0;
    end else if (seq_fetch_start) begin
      cause_q    <= IMAGE_CAUSE_NONE;
      bad_addr_q <= '0;
    end else if (error_now) begin
      cause_q    <= cause_next;
      bad_addr_q <= bad_addr_next;
    end
  end

  // Skipped periods
  logic [SKIP_COUNT_WIDTH-1:0] skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else if (seq_fetch_start) begin
      skip_q <= '0;
    end else if ((occ_fetch_skip || (decomp_fetch_request && !out_valid_q)) && running_q &&
                 !(&skip_q)) begin
      skip_q <= skip_q + 1'b1;
    end
  end

  // Outputs
  assign fetch_seq_header_done = header_done;
  assign fetch_seq_header_ok = header_ok;
  assign fetch_seq_frame = frame;
  assign fetch_seq_filled = filled;
  assign fetch_seq_record_checked = record_checked;
  assign fetch_seq_record_bad = record_bad;
  assign fetch_seq_trailer_done = trailer_done;
  assign fetch_seq_trailer_ok = trailer_ok;
  assign fetch_seq_goldens = goldens_q;
  assign fetch_seq_abort = abort_q;
  assign fetch_seq_cause_set = (cause_q != IMAGE_CAUSE_NONE) || error_late;
  assign fetch_drain_busy = drain_busy_sync || issue_taken || issue_taken_last_q;
  assign fetch_bus_reset = bus_reset_sync;

  assign fetch_decomp_available = out_valid_q && running_q;
  assign fetch_decomp_word = out_word_q;

  assign fetch_regs_error = error_q;
  assign fetch_regs_cause = cause_q;
  assign fetch_regs_bad_addr = axi_addr_t'({bad_addr_q, 3'b000});
  assign fetch_regs_header_ok = accepted_q;
  assign fetch_regs_skip_periods = skip_q;

endmodule
