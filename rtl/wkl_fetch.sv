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
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT,
    parameter int unsigned BUFFER_DEPTH = PREFETCH_DEPTH,
    parameter int unsigned BURST_BEATS = AXI_BURST_BEATS_MAX,
    parameter int unsigned BURSTS_OWED = AXI_BURSTS_OWED_MAX
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                rst_axi_n,
    // AXI4 read master
    output axi_ar_t                             lbist_axi_ar,
    input  logic                                axi_lbist_arready,
    input  axi_r_t                              axi_lbist_r,
    output logic                                lbist_axi_rready,
    // Locked configuration
    input  cfg_t                                regs_cfg,
    input  image_cfg_t                          regs_image_cfg,
    // Sequencer
    input  logic                                seq_fetch_start,
    input  logic                                seq_fetch_abort,
    input  logic                                seq_fetch_clear,
    output logic                                fetch_seq_header_done,
    output logic                                fetch_seq_header_ok,
    output image_frame_t                        fetch_seq_frame,
    output logic                                fetch_seq_filled,
    output logic                                fetch_seq_record_checked,
    output logic                                fetch_seq_record_bad,
    output logic                                fetch_seq_trailer_done,
    output logic                                fetch_seq_trailer_ok,
    output image_goldens_t                      fetch_seq_goldens,
    output logic                                fetch_seq_abort,
    output logic                                fetch_drain_busy,
    // Decompressor control
    input  logic                                decomp_fetch_request,
    output logic                                fetch_decomp_available,
    output logic           [  NUM_CHANNELS-1:0] fetch_decomp_word,
    // Register file
    output logic                                fetch_regs_error,
    output image_cause_e                        fetch_regs_cause,
    output axi_addr_t                           fetch_regs_bad_addr,
    output logic                                fetch_regs_header_ok,
    output logic           [SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods
);

endmodule
