// Bound checker for wkl_fetch
module wkl_fetch_checker
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT,
    parameter int unsigned BUFFER_DEPTH = PREFETCH_DEPTH,
    parameter int unsigned BURST_BEATS = AXI_BURST_BEATS_MAX,
    parameter int unsigned BURSTS_OWED = AXI_BURSTS_OWED_MAX,
    localparam int unsigned BeatsOwedWidth = $clog2(BURSTS_OWED * BURST_BEATS + 1),
    localparam int unsigned BurstsOwedWidth = $clog2(BURSTS_OWED + 1),
    localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1),
    localparam int unsigned WordsWidth = IMAGE_SIZE_WIDTH - 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              rst_axi_n,
    input logic                              axi_rst_n,
    input axi_ar_t                           lbist_axi_ar,
    input logic                              axi_lbist_arready,
    input logic                              axi_lbist_rvalid,
    input logic                              lbist_axi_rready,
    input logic                              seq_fetch_start,
    input logic                              seq_fetch_abort,
    input logic                              seq_fetch_clear,
    input logic                              drain_busy,
    input logic                              fetch_drain_busy,
    input logic                              fetch_seq_cause_set,
    input logic                              cause_recorded,
    input logic                              decomp_fetch_request,
    input logic                              fetch_decomp_available,
    input logic    [       NUM_CHANNELS-1:0] fetch_decomp_word,
    input logic    [     BeatsOwedWidth-1:0] beats_owed,
    input logic    [    BurstsOwedWidth-1:0] bursts_owed,
    input logic    [         CountWidth-1:0] count_q,
    input logic    [         CountWidth-1:0] reserved,
    input logic    [         CountWidth-1:0] held,
    input logic    [         CountWidth-1:0] outstanding,
    input logic                              take_q,
    input logic                              request_q,
    input logic                              issue_taken,
    input logic    [$clog2(BURST_BEATS)-1:0] request_len_q,
    input logic                              beat_write,
    input logic                              read_enable,
    input logic                              running_q,
    input logic    [         ADDR_WIDTH-4:0] base_q,
    input logic    [         WordsWidth-1:0] window_words_q
);

  localparam longint unsigned PageBytes = longint'(AXI_BOUNDARY_BYTES);
  localparam int unsigned OwedMax = BURSTS_OWED * BURST_BEATS;
  localparam axi_addr_t AddrMask = {AXI_ADDR_WIDTH_MAX{1'b1}} >> (AXI_ADDR_WIDTH_MAX - ADDR_WIDTH);

  logic ar_handshake;
  logic r_handshake;
  longint unsigned ar_first;
  longint unsigned ar_bytes;

  assign ar_handshake = lbist_axi_ar.valid && axi_lbist_arready;
  assign r_handshake = axi_lbist_rvalid && lbist_axi_rready;
  assign ar_first = longint'(lbist_axi_ar.addr);
  assign ar_bytes = (longint'(lbist_axi_ar.len) + 1) * AXI_BEAT_BYTES;

  // Address channel
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      lbist_axi_ar.valid && !axi_lbist_arready |=> lbist_axi_ar.valid && $stable(
      lbist_axi_ar
  ));

  ar_len_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      lbist_axi_ar.valid |-> int'(lbist_axi_ar.len) < BURST_BEATS);

  ar_fixed_fields_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      lbist_axi_ar.valid |-> lbist_axi_ar.size == AXI_SIZE_BEAT &&
      lbist_axi_ar.burst == AXI_BURST_INCR && lbist_axi_ar.id == AXI_READ_ID &&
      lbist_axi_ar.addr[2:0] == 3'b000 && (lbist_axi_ar.addr & ~AddrMask) == '0);

  ar_no_boundary_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      lbist_axi_ar.valid |-> (ar_first % PageBytes) + ar_bytes <= PageBytes);

  // Inside the window of the running session, and taken at the latest on the edge that
  // stops it
  ar_in_window_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n || !rst_n) lbist_axi_ar.valid && $rose(
      lbist_axi_ar.valid
  ) |-> $past(
      running_q
  ) && ar_first >= longint'(base_q) * AXI_BEAT_BYTES &&
      ar_first + ar_bytes <= (longint'(base_q) + longint'(window_words_q)) * AXI_BEAT_BYTES);

  // Owed bursts and beats
  // The reference count follows the port alone. A beat while nothing is owed is ignored.
  int unsigned owed_reference_q;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      owed_reference_q <= 0;
    end else begin
      owed_reference_q <= owed_reference_q +
          (ar_handshake ? int'(lbist_axi_ar.len) + 1 : 0) -
          ((r_handshake && owed_reference_q != 0) ? 1 : 0);
    end
  end

  owed_follows_port_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) int'(beats_owed) == owed_reference_q);

  owed_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) int'(beats_owed) <= OwedMax);

  bursts_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) int'(bursts_owed) <= BURSTS_OWED);

  bursts_with_beats_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      (bursts_owed == '0) == (beats_owed == '0));

  offered_below_burst_limit_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) $rose(
      lbist_axi_ar.valid
  ) |-> int'(bursts_owed) < BURSTS_OWED);

  rready_while_owed_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) beats_owed != '0 |-> lbist_axi_rready);

  drain_busy_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      drain_busy == (lbist_axi_ar.valid || beats_owed != '0));

  // The core side's flag is late only in falling
  drain_flag_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n) drain_busy |-> fetch_drain_busy);

  // Bus reset
  // The drain stage's flops clear as the pin falls. A simulation that starts with the pin
  // low clears them on its first edge, and $past has no history before that edge, so the
  // check starts on the second edge.
  // A checker flop that must not depend on either reset, so it starts from its
  // declaration
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk) begin
    past_valid_q <= 1'b1;
  end
  /* verilator lint_on PROCASSINIT */

  bus_reset_quiet_a :
  assert property (@(posedge clk) past_valid_q && !rst_axi_n && $past(
      !rst_axi_n
  ) |-> !lbist_axi_ar.valid && !lbist_axi_rready && lbist_axi_ar.addr == '0 &&
      lbist_axi_ar.len == '0 && lbist_axi_ar.cache == '0 && lbist_axi_ar.prot == '0);

  // Buffer room
  // Every owed beat has a slot, so the buffer never overflows, also after an abort or a
  // core reset.
  start_after_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fetch_start |-> !drain_busy);

  buffer_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= BUFFER_DEPTH);

  // The buffer's words include the two-word queue behind it
  reserved_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count_q) <= int'(held) && int'(held) <= int'(reserved) &&
      int'(reserved) <= BUFFER_DEPTH);

  owed_fits_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_axi_n || !axi_rst_n)
      int'(beats_owed) + int'(held) <= BUFFER_DEPTH);

  // The reservations cover the buffer and every beat on its way. What a core reset leaves
  // in the drain stage was covered before it, so it fits the buffer too.
  int unsigned offered;
  int unsigned planned;
  logic tracked_q;

  assign offered = lbist_axi_ar.valid ? int'(lbist_axi_ar.len) + 1 : 0;
  assign planned = (take_q || (request_q && !issue_taken)) ? int'(request_len_q) + 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (seq_fetch_start) begin
      tracked_q <= 1'b1;
    end
  end

  reservations_add_up_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved) == int'(held) + int'(outstanding));

  offered_fits_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_axi_n || !axi_rst_n)
      int'(beats_owed) + offered <= BUFFER_DEPTH);

  on_the_way_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_axi_n || !axi_rst_n)
      tracked_q |-> int'(beats_owed) + offered + planned <= int'(outstanding));

  no_write_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_write |-> int'(count_q) < BUFFER_DEPTH || read_enable);

  no_read_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> count_q != '0);

  // Word stream
  // A word is withdrawn only when the unit stops
  word_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_decomp_available && !decomp_fetch_request |=> !running_q ||
      (fetch_decomp_available && $stable(
      fetch_decomp_word
  )));

  no_word_when_stopped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_abort || seq_fetch_clear |=> !fetch_decomp_available);

  // Image errors
  // The sequencer posts ERROR.IMAGE from the cause-set level, so the level never claims
  // a cause that is not recorded on the next edge
  cause_set_recorded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_seq_cause_set && !seq_fetch_start |=> cause_recorded);

endmodule

bind wkl_fetch wkl_fetch_checker #(
    .ADDR_WIDTH  (ADDR_WIDTH),
    .BUFFER_DEPTH(BUFFER_DEPTH),
    .BURST_BEATS (BURST_BEATS),
    .BURSTS_OWED (BURSTS_OWED)
) fetch_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rst_axi_n             (rst_axi_n),
    .axi_rst_n             (axi_rst_n),
    .lbist_axi_ar          (lbist_axi_ar),
    .axi_lbist_arready     (axi_lbist_arready),
    .axi_lbist_rvalid      (axi_lbist_r.valid),
    .lbist_axi_rready      (lbist_axi_rready),
    .seq_fetch_start       (seq_fetch_start),
    .seq_fetch_abort       (seq_fetch_abort),
    .seq_fetch_clear       (seq_fetch_clear),
    .drain_busy            (drain_busy),
    .fetch_drain_busy      (fetch_drain_busy),
    .fetch_seq_cause_set   (fetch_seq_cause_set),
    .cause_recorded        (cause_q != IMAGE_CAUSE_NONE),
    .decomp_fetch_request  (decomp_fetch_request),
    .fetch_decomp_available(fetch_decomp_available),
    .fetch_decomp_word     (fetch_decomp_word),
    .beats_owed            (beats_owed),
    .bursts_owed           (bursts_owed),
    .count_q               (count_q),
    .reserved              (reserved),
    .held                  (held),
    .outstanding           (outstanding),
    .take_q                (u_issue.take_q),
    .request_q             (u_issue.request_q),
    .issue_taken           (issue_taken),
    .request_len_q         (u_issue.request_len_q),
    .beat_write            (beat_write),
    .read_enable           (read_enable),
    .running_q             (running_q),
    .base_q                (base_q),
    .window_words_q        (window_words_q)
);
