// Formal harness for the drain stage and burst planning of wkl_fetch
//
// The drain stage and the burst planner are connected as in wkl_fetch, with a small
// buffer that is followed by a count alone. The core reset, the bus reset, the session
// start, stop, header limit and window hold, ARREADY, RVALID and RRESP are free, and
// the buffer gives words back in any cycle while it holds some. A start comes only while
// the drain stage is idle and out of bus reset and no session runs, which are the start
// rules of a stored-pattern session.
module wkl_fetch_formal
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH   = 16,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned BURST_BEATS  = 4,
    parameter int unsigned BURSTS_OWED  = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             axi_rst_n,
    input logic                             start,
    input logic                             stop,
    input logic                             hold,
    input logic                             limit_valid,
    input logic      [IMAGE_SIZE_WIDTH-4:0] limit_words,
    input logic      [IMAGE_SIZE_WIDTH-4:0] first_words,
    input logic      [      ADDR_WIDTH-1:0] base,
    input logic      [ AXI_CACHE_WIDTH-1:0] cache,
    input logic      [  AXI_PROT_WIDTH-1:0] prot,
    input logic                             arready,
    input logic                             rvalid,
    input axi_resp_e                        rresp,
    input logic                             release_word
);

  localparam int unsigned LenWidth = $clog2(BURST_BEATS);
  localparam int unsigned BeatsOwedWidth = $clog2(BURSTS_OWED * BURST_BEATS + 1);
  localparam int unsigned BurstsOwedWidth = $clog2(BURSTS_OWED + 1);
  localparam int unsigned CountWidth = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned GhostWidth = 5;
  localparam int unsigned PageWords = 512;

  // Units
  logic issue_valid;
  logic [ADDR_WIDTH-1:0] issue_addr;
  logic [LenWidth-1:0] issue_len;
  logic issue_taken;
  axi_ar_t ar;
  axi_r_t r;
  logic rready;
  logic beat_valid;
  axi_data_t beat_data;
  axi_resp_e beat_resp;
  logic [BeatsOwedWidth-1:0] beats_owed;
  logic [BurstsOwedWidth-1:0] bursts_owed;
  logic busy;
  logic beat_write;
  logic word_release;
  logic [CountWidth-1:0] reserved;
  logic [CountWidth-1:0] outstanding;
  logic [CountWidth-1:0] held;
  logic filled;

  always_comb begin
    r       = '0;
    r.valid = rvalid;
    r.resp  = rresp;
  end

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
      .issue_cache      (cache),
      .issue_prot       (prot),
      .issue_taken      (issue_taken),
      .lbist_axi_ar     (ar),
      .axi_lbist_arready(arready),
      .axi_lbist_r      (r),
      .lbist_axi_rready (rready),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data),
      .beat_resp        (beat_resp),
      .beats_owed       (beats_owed),
      .bursts_owed      (bursts_owed),
      .busy             (busy)
  );

  wkl_fetch_issue #(
      .ADDR_WIDTH  (ADDR_WIDTH),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .BURST_BEATS (BURST_BEATS)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .stop        (stop),
      .hold        (hold),
      .base        (base),
      .first_words (first_words),
      .limit_valid (limit_valid),
      .limit_words (limit_words),
      .beat_write  (beat_write),
      .word_release(word_release),
      .issue_valid (issue_valid),
      .issue_addr  (issue_addr),
      .issue_len   (issue_len),
      .issue_taken (issue_taken),
      .reserved    (reserved),
      .outstanding (outstanding),
      .held        (held),
      .filled      (filled)
  );

  // Start in both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !axi_rst_n);
    end
  end

  // Session, as wkl_fetch runs it
  // A beat is written when the session ran on the edge that accepted it, and an error
  // response is not written. The unit drops the beat of a stop that ends the session
  // without an abort, and the harness takes every stop as an abort, which writes the
  // most. The buffer's words are counted from the start.
  logic running_q;
  logic found_running_q;
  logic [GhostWidth-1:0] buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else if (start || stop) begin
      running_q <= start && !stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_running_q <= 1'b0;
    end else begin
      found_running_q <= running_q;
    end
  end

  assign beat_write   = beat_valid && found_running_q && !beat_resp[1];
  assign word_release = release_word && running_q && (buffer_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= '0;
    end else if (start) begin
      buffer_q <= '0;
    end else begin
      buffer_q <= buffer_q + GhostWidth'(beat_write) - GhostWidth'(word_release);
    end
  end

  always_comb begin
    if (start) begin
      assume (rst_n && axi_rst_n && !busy && !running_q);
    end
  end

  // Owed beats from the port alone
  logic ar_handshake;
  logic r_handshake;
  logic [GhostWidth-1:0] owed_q;

  assign ar_handshake = ar.valid && arready;
  assign r_handshake  = rvalid && rready;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (ar_handshake ? GhostWidth'(ar.len) + GhostWidth'(1) : '0) -
          GhostWidth'(r_handshake && owed_q != '0);
    end
  end

  // Sessions followed since the last core reset
  logic tracked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (start) begin
      tracked_q <= 1'b1;
    end
  end

  // Beats on their way: owed, offered at the port, and planned but not yet handed over.
  // A planned burst waits one edge before its request rises, and the request stays up
  // for the edge after its take, while its burst is offered.
  logic [GhostWidth-1:0] offered;
  logic [GhostWidth-1:0] planned;

  assign offered = ar.valid ? GhostWidth'(ar.len) + GhostWidth'(1) : '0;
  assign planned = (u_issue.take_q || (u_issue.request_q && !issue_taken)) ?
      GhostWidth'(u_issue.request_len_q) + GhostWidth'(1) : '0;

  // Address offered in the cycle before, while the drain stage was out of bus reset
  logic pending_q = 1'b0;
  axi_ar_t pending_ar_q;

  always_ff @(posedge clk) begin
    pending_q    <= axi_rst_n && ar.valid && !arready;
    pending_ar_q <= ar;
  end

  // Properties
  always_comb begin
    if (axi_rst_n && started_q) begin
      // A raised ARVALID and its payload hold until the handshake, whatever the core
      // reset and the stop do
      if (pending_q) begin
        assert (ar.valid);
        assert (ar == pending_ar_q);
      end

      // No burst crosses a 4 KB boundary, and none is longer than BURST_BEATS
      if (ar.valid) begin
        assert (int'(ar.addr[11:3]) + int'(ar.len) < PageWords);
        assert (int'(ar.len) < BURST_BEATS);
        assert (ar.size == AXI_SIZE_BEAT && ar.burst == AXI_BURST_INCR && ar.id == AXI_READ_ID);
      end

      // The owed count is the beats of the bursts handshaken less the beats received
      assert (int'(beats_owed) == int'(owed_q));
      assert (int'(bursts_owed) <= BURSTS_OWED);
      assert ((bursts_owed == '0) == (beats_owed == '0));
      assert (busy == (ar.valid || beats_owed != '0));
      if (beats_owed != '0) begin
        assert (rready);
      end
    end

    // Every owed beat has room in the buffer, so the buffer never overflows
    if (rst_n && started_q) begin
      assert (int'(buffer_q) <= BUFFER_DEPTH);
      if (axi_rst_n) begin
        assert (int'(beats_owed) + int'(buffer_q) <= BUFFER_DEPTH);
      end
    end

    // Inductive invariants: the reservations cover the buffer and every beat on its way,
    // and what a core reset leaves in the drain stage fits the buffer
    if (rst_n && started_q) begin
      assert (int'(held) == int'(buffer_q));
      assert (int'(reserved) == int'(held) + int'(outstanding));
      assert (int'(reserved) <= BUFFER_DEPTH);
      if (!tracked_q) begin
        assert (!u_issue.take_q && !u_issue.request_q && reserved == '0);
      end
    end
    if (axi_rst_n && started_q) begin
      assert (int'(beats_owed) + int'(offered) <= BUFFER_DEPTH);
      if (rst_n && tracked_q) begin
        assert (int'(beats_owed) + int'(offered) + int'(planned) <= int'(outstanding));
      end
    end

    // Nothing at the port while the drain stage is in bus reset
    if (!axi_rst_n) begin
      assert (!ar.valid && !rready);
    end
  end

endmodule
