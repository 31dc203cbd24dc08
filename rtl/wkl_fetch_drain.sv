// Drain stage of the pattern fetch
//
// We hold the AXI address channel register and the count of beats and bursts still owed,
// on the bus reset alone. A burst is taken from the core side only while the address
// register is empty, and ARVALID then stays up with its payload until ARREADY. The owed
// counts follow every handshake at the port, so beats of bursts whose session was
// aborted or lost to a core reset are still accepted, and the core side drops them.
// Everything the core side reads leaves a flop that the bus reset does not clear.

module wkl_fetch_drain
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT,
    parameter int unsigned BURST_BEATS = AXI_BURST_BEATS_MAX,
    parameter int unsigned BURSTS_OWED = AXI_BURSTS_OWED_MAX,
    localparam int unsigned LenWidth = $clog2(BURST_BEATS),
    localparam int unsigned BeatsOwedWidth = $clog2(BURSTS_OWED * BURST_BEATS + 1),
    localparam int unsigned BurstsOwedWidth = $clog2(BURSTS_OWED + 1)
) (
    input  logic                            clk,
    input  logic                            rst_axi_n,
    // Burst from the core side
    input  logic                            issue_valid,
    input  logic      [     ADDR_WIDTH-1:0] issue_addr,
    input  logic      [       LenWidth-1:0] issue_len,
    input  logic      [AXI_CACHE_WIDTH-1:0] issue_cache,
    input  logic      [ AXI_PROT_WIDTH-1:0] issue_prot,
    output logic                            issue_taken,
    // AXI4 read channels
    output axi_ar_t                         lbist_axi_ar,
    input  logic                            axi_lbist_arready,
    // RLAST and RID are not used, and only the checker looks at them
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_r_t                          axi_lbist_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            lbist_axi_rready,
    // Registered beats to the core side
    output logic                            beat_valid,
    output axi_data_t                       beat_data,
    output axi_resp_e                       beat_resp,
    // Port state
    output logic      [ BeatsOwedWidth-1:0] beats_owed,
    output logic      [BurstsOwedWidth-1:0] bursts_owed,
    output logic                            busy
);

  if (BURST_BEATS < 2 || (1 << LenWidth) != BURST_BEATS) begin : g_beats_check
    $fatal(1, "wkl_fetch_drain: BURST_BEATS must be a power of two from 2");
  end

  if (ADDR_WIDTH < 13 || ADDR_WIDTH > AXI_ADDR_WIDTH_MAX) begin : g_addr_check
    $fatal(1, "wkl_fetch_drain: ADDR_WIDTH must be from 13 to %0d", AXI_ADDR_WIDTH_MAX);
  end

  // Handshakes at the port
  logic arvalid_q;
  logic rready_q;
  logic ar_handshake;
  logic r_handshake;
  logic issue_ready;
  logic issue_handshake;
  logic beat_counted;
  logic [BeatsOwedWidth-1:0] beats_owed_q;
  logic [BurstsOwedWidth-1:0] bursts_owed_q;
  logic bursts_full;

  assign ar_handshake = arvalid_q && axi_lbist_arready;
  assign r_handshake = axi_lbist_r.valid && rready_q;
  assign issue_ready = rready_q && !arvalid_q && !bursts_full;
  assign issue_handshake = issue_valid && issue_ready;

  // Hand-off from the core side
  // The core side drops its request on the edge after a take. The address register is
  // full until then, so the same burst is never taken twice.
  logic issue_taken_q;

  always_ff @(posedge clk) begin
    issue_taken_q <= issue_handshake;
  end

  assign issue_taken = issue_taken_q;

  // Address channel register
  // The payload loads only while ARVALID is low, so it holds until the handshake.
  logic [ADDR_WIDTH-1:0] araddr_q;
  logic [LenWidth-1:0] arlen_q;
  logic [AXI_CACHE_WIDTH-1:0] arcache_q;
  logic [AXI_PROT_WIDTH-1:0] arprot_q;

  always_ff @(posedge clk or negedge rst_axi_n) begin
    if (!rst_axi_n) begin
      arvalid_q <= 1'b0;
    end else if (issue_handshake || ar_handshake) begin
      arvalid_q <= issue_handshake;
    end
  end

  always_ff @(posedge clk or negedge rst_axi_n) begin
    if (!rst_axi_n) begin
      araddr_q  <= '0;
      arlen_q   <= '0;
      arcache_q <= '0;
      arprot_q  <= '0;
    end else if (issue_handshake) begin
      araddr_q  <= issue_addr;
      arlen_q   <= issue_len;
      arcache_q <= issue_cache;
      arprot_q  <= issue_prot;
    end
  end

  always_comb begin
    lbist_axi_ar       = '0;
    lbist_axi_ar.valid = arvalid_q;
    lbist_axi_ar.addr  = axi_addr_t'(araddr_q);
    lbist_axi_ar.len   = AXI_LEN_WIDTH'(arlen_q);
    lbist_axi_ar.size  = AXI_SIZE_BEAT;
    lbist_axi_ar.burst = AXI_BURST_INCR;
    lbist_axi_ar.id    = AXI_READ_ID;
    lbist_axi_ar.cache = arcache_q;
    lbist_axi_ar.prot  = arprot_q;
  end

  // Read data channel
  // RREADY rises on the first edge after the bus reset and then stays up, so a beat is
  // never kept waiting and the interconnect never sees back-pressure.
  always_ff @(posedge clk or negedge rst_axi_n) begin
    if (!rst_axi_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign lbist_axi_rready = rready_q;

  // Registered beat
  // These flops have no reset, so a bus reset changes what the core side reads only on
  // a clock edge. RREADY is low in the bus reset, so the valid flop clears on its first
  // edge.
  logic beat_valid_q;
  axi_data_t beat_data_q;
  axi_resp_e beat_resp_q;

  always_ff @(posedge clk) begin
    beat_valid_q <= beat_counted;
  end

  always_ff @(posedge clk) begin
    if (beat_counted) begin
      beat_data_q <= axi_lbist_r.data;
      beat_resp_q <= axi_lbist_r.resp;
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat_data  = beat_data_q;
  assign beat_resp  = beat_resp_q;

  // Owed beats
  // A beat that arrives while nothing is owed breaks the slave's protocol. It is taken
  // and ignored, so it neither reaches the buffer nor wraps the count.
  logic [BeatsOwedWidth-1:0] beats_added;

  assign beat_counted = r_handshake && (beats_owed_q != '0);
  assign beats_added  = ar_handshake ? BeatsOwedWidth'(arlen_q) + BeatsOwedWidth'(1) : '0;

  always_ff @(posedge clk or negedge rst_axi_n) begin
    if (!rst_axi_n) begin
      beats_owed_q <= '0;
    end else if (ar_handshake || beat_counted) begin
      beats_owed_q <= beats_owed_q + beats_added - BeatsOwedWidth'(beat_counted);
    end
  end

  // Owed bursts
  // RLAST is not used, so the length of every burst owed is kept until its beats have
  // been counted.
  logic [LenWidth-1:0] head_len;
  logic [LenWidth-1:0] head_beat_q;
  logic head_done;
  // Only the checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic bursts_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_done = beat_counted && (head_beat_q == head_len);

  wkl_fifo #(
      .DEPTH(BURSTS_OWED),
      .WIDTH(LenWidth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_axi_n),
      .clear    (1'b0),
      .push     (ar_handshake),
      .push_data(arlen_q),
      .full     (bursts_full),
      .pop      (head_done),
      .pop_data (head_len),
      .empty    (bursts_empty),
      .count    (bursts_owed_q)
  );

  always_ff @(posedge clk or negedge rst_axi_n) begin
    if (!rst_axi_n) begin
      head_beat_q <= '0;
    end else if (beat_counted) begin
      head_beat_q <= head_done ? '0 : head_beat_q + 1'b1;
    end
  end

  assign beats_owed = beats_owed_q;
  assign bursts_owed = bursts_owed_q;
  assign busy = arvalid_q || (beats_owed_q != '0);

endmodule
