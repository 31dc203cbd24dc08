// Burst planning of the pattern fetch
//
// We walk the image from its base address and plan one burst at a time: at most
// BURST_BEATS beats, cut at the 4 KB boundary and at the words left in the part being
// read (the header first, and once it is accepted the rest of the image). A burst is
// planned only when the buffer has room for all of its beats beside the words it holds
// and the beats already reserved, and the reservation is given back as words leave the
// buffer. The plan is formed over two cycles from registers, so the decision to offer a
// burst reads only flops. The burst is offered to the drain stage one edge after its
// plan, from flops that the core reset does not clear asynchronously.

module wkl_fetch_issue
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT,
    parameter int unsigned BUFFER_DEPTH = PREFETCH_DEPTH,
    parameter int unsigned BURST_BEATS = AXI_BURST_BEATS_MAX,
    localparam int unsigned WordsWidth = IMAGE_SIZE_WIDTH - 3,
    localparam int unsigned LenWidth = $clog2(BURST_BEATS),
    localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Session control
    input  logic                       start,
    input  logic                       stop,
    input  logic                       hold,
    // Only the word address bits of the base are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     ADDR_WIDTH-1:0] base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [AXI_CACHE_WIDTH-1:0] cache,
    input  logic [ AXI_PROT_WIDTH-1:0] prot,
    input  logic [     WordsWidth-1:0] first_words,
    input  logic                       limit_valid,
    input  logic [     WordsWidth-1:0] limit_words,
    // Buffer events
    input  logic                       beat_write,
    input  logic                       word_release,
    // Burst to the drain stage
    output logic                       issue_valid,
    output logic [     ADDR_WIDTH-1:0] issue_addr,
    output logic [       LenWidth-1:0] issue_len,
    output logic [AXI_CACHE_WIDTH-1:0] issue_cache,
    output logic [ AXI_PROT_WIDTH-1:0] issue_prot,
    input  logic                       issue_taken,
    // State
    output logic [     CountWidth-1:0] reserved,
    output logic [     CountWidth-1:0] outstanding,
    output logic [     CountWidth-1:0] held,
    output logic                       filled
);

  localparam int unsigned PageWords = 512;
  localparam int unsigned OffsetWidth = $clog2(PageWords);
  localparam int unsigned PageWidth = ADDR_WIDTH - OffsetWidth - 3;
  localparam int unsigned BeatsWidth = LenWidth + 1;

  if (BUFFER_DEPTH < BURST_BEATS) begin : g_depth_check
    $fatal(1, "wkl_fetch_issue: the buffer must hold one whole burst");
  end

  typedef logic [WordsWidth-1:0] words_t;
  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [CountWidth-1:0] count_t;

  // Session
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (start || stop) begin
      running_q <= start && !stop;
    end
  end

  // Plan
  // Stage 1 takes the burst length from the address and the words left, stage 2 the room
  // from the reservation. fresh_q counts the stages since the last change of their
  // inputs, and a burst is taken only when both are current.
  logic [PageWidth-1:0] page_q;
  logic [PageWidth-1:0] page_next_q;
  logic [OffsetWidth-1:0] offset_q;
  words_t left_q;
  words_t issued_q;
  count_t reserved_q;
  count_t outstanding_q;
  logic [1:0] fresh_q;
  beats_t beats_q;
  logic more_q;
  logic room_q;

  logic page_end;
  beats_t page_beats;
  logic left_short;
  beats_t plan_beats;

  assign page_end = &offset_q[OffsetWidth-1:LenWidth];
  assign page_beats = page_end ? beats_t'(BURST_BEATS) - beats_t'(offset_q[LenWidth-1:0]) :
      beats_t'(BURST_BEATS);
  assign left_short = (left_q[WordsWidth-1:BeatsWidth] == '0) &&
      (left_q[BeatsWidth-1:0] < page_beats);
  assign plan_beats = left_short ? left_q[BeatsWidth-1:0] : page_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q     <= '0;
      more_q      <= 1'b0;
      room_q      <= 1'b0;
      page_next_q <= '0;
    end else begin
      beats_q <= plan_beats;
      more_q <= left_q != '0;
      room_q      <= ({1'b0, reserved_q} + (CountWidth + 1)'(beats_q)) <=
          (CountWidth + 1)'(BUFFER_DEPTH);
      page_next_q <= page_q + 1'b1;
    end
  end

  // Take a burst
  logic take_q;
  logic request_q;
  logic plan;
  logic take;
  logic changed;

  // The plan reads flops only, because the stop can come late in the cycle from the
  // sequencer, and the synthesized counters would otherwise add behind it. A stop in the
  // planning cycle keeps the burst off the bus, and its reservation stays until the next
  // start clears the counts.
  assign plan = running_q && !hold && !limit_valid && !request_q && (fresh_q == 2'b11) &&
      more_q && room_q;
  assign take = plan && !stop;
  assign changed = start || plan || limit_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= changed ? 2'b00 : {fresh_q[0], 1'b1};
    end
  end

  // Address walk
  logic [OffsetWidth:0] offset_sum;

  assign offset_sum = {1'b0, offset_q} + (OffsetWidth + 1)'(beats_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q   <= '0;
      offset_q <= '0;
    end else if (start) begin
      page_q   <= base[ADDR_WIDTH-1:OffsetWidth+3];
      offset_q <= base[OffsetWidth+2:3];
    end else if (plan) begin
      page_q   <= offset_sum[OffsetWidth] ? page_next_q : page_q;
      offset_q <= offset_sum[OffsetWidth-1:0];
    end
  end

  // Words left and words planned
  // The image limit replaces the window once the header is accepted. Bursts planned
  // past the image end before that are still within the window.
  logic [WordsWidth:0] limit_left;

  assign limit_left = {1'b0, limit_words} - {1'b0, issued_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q   <= '0;
      issued_q <= '0;
    end else if (start) begin
      left_q   <= first_words;
      issued_q <= '0;
    end else if (limit_valid) begin
      left_q <= limit_left[WordsWidth] ? '0 : limit_left[WordsWidth-1:0];
    end else if (plan) begin
      left_q   <= left_q - words_t'(beats_q);
      issued_q <= issued_q + words_t'(beats_q);
    end
  end

  // Reservations
  // A word is reserved from the plan until it leaves the buffer, outstanding from the plan
  // until its beat is written, and held from then until it leaves.
  count_t added;
  count_t held_q;

  assign added = plan ? count_t'(beats_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q    <= '0;
      outstanding_q <= '0;
      held_q        <= '0;
    end else if (start) begin
      reserved_q    <= '0;
      outstanding_q <= '0;
      held_q        <= '0;
    end else begin
      reserved_q    <= reserved_q + added - count_t'(word_release);
      outstanding_q <= outstanding_q + added - count_t'(beat_write);
      held_q        <= held_q + count_t'(beat_write) - count_t'(word_release);
    end
  end

  // Burst offered to the drain stage
  // The drain stage is not on the core reset, so nothing it reads may be cleared
  // asynchronously. The plan loads the payload on one edge and raises request_q on the
  // next, and request_q clears synchronously. A core reset whose arrival tears the
  // payload on one edge therefore clears the request on the next, and a request that
  // goes metastable has a cycle to settle before the drain stage samples it. The request
  // stays up until the edge after the take. A stop clears it too, but the drain stage
  // can still take the burst on the edge that ends the stop. The payload has no reset,
  // since it is read only with request_q.
  logic [ADDR_WIDTH-1:0] request_addr_q;
  logic [LenWidth-1:0] request_len_q;
  logic [AXI_CACHE_WIDTH-1:0] request_cache_q;
  logic [AXI_PROT_WIDTH-1:0] request_prot_q;

  // The synchronous clear comes from a local flop that the core reset sets, because the
  // reset net itself fans out to the whole block and has no place on a data path.
  logic reset_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q       <= 1'b0;
      reset_hold_q <= 1'b1;
    end else begin
      take_q       <= take;
      reset_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_hold_q) begin
      request_q <= 1'b0;
    end else if (take_q || stop || issue_taken) begin
      request_q <= take_q && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (plan) begin
      request_addr_q  <= {page_q, offset_q, 3'b000};
      request_len_q   <= LenWidth'(beats_q - 1'b1);
      request_cache_q <= cache;
      request_prot_q  <= prot;
    end
  end

  assign issue_valid = request_q;
  assign issue_addr  = request_addr_q;
  assign issue_len   = request_len_q;
  assign issue_cache = request_cache_q;
  assign issue_prot  = request_prot_q;

  // Buffer filled
  // Once the image limit is in place, the buffer counts as filled when it holds all but
  // the longest burst that can be kept waiting for room, or when the last word of the
  // image has been written.
  localparam int unsigned FillWords = BUFFER_DEPTH - BURST_BEATS + 1;

  logic limited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limited_q <= 1'b0;
    end else if (start || limit_valid) begin
      limited_q <= limit_valid && !start;
    end
  end

  assign reserved = reserved_q;
  assign outstanding = outstanding_q;
  assign held = held_q;
  assign filled = running_q && limited_q &&
      ((held_q >= count_t'(FillWords)) || ((left_q == '0) && (outstanding_q == '0)));

endmodule
