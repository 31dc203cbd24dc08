// wkl_fetch with its struct ports opened into plain signals for the C++ bench
//
// The configuration fields that the unit must not use come from one noise word, so the
// bench can show that the header compare ignores them.
module wkl_fetch_tb
  import wkl_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          rst_axi_n,
    // AXI4 read master
    output logic                          arvalid,
    output logic [AXI_ADDR_WIDTH_MAX-1:0] araddr,
    output logic [     AXI_LEN_WIDTH-1:0] arlen,
    output logic [                   2:0] arsize,
    output logic [                   1:0] arburst,
    output logic [      AXI_ID_WIDTH-1:0] arid,
    output logic [   AXI_CACHE_WIDTH-1:0] arcache,
    output logic [    AXI_PROT_WIDTH-1:0] arprot,
    input  logic                          arready,
    input  logic                          rvalid,
    input  logic [    AXI_DATA_WIDTH-1:0] rdata,
    input  logic [                   1:0] rresp,
    input  logic                          rlast,
    input  logic [      AXI_ID_WIDTH-1:0] rid,
    output logic                          rready,
    // Locked registers that the header must match
    input  logic                          cfg_single_pulse,
    input  logic                          cfg_pe_force_capture,
    input  logic [    NUM_PARTITIONS-1:0] cfg_capture_enable,
    input  logic [    NUM_PARTITIONS-1:0] cfg_macro_bound,
    input  logic [    CLUSTER_CHAINS-1:0] cfg_static_mask_cluster,
    input  logic [     SHARED_CHAINS-1:0] cfg_static_mask_shared,
    input  logic [    NUM_WINDOWS*24-1:0] cfg_windows,
    input  logic [                  63:0] cfg_noise,
    input  logic [AXI_ADDR_WIDTH_MAX-1:0] image_base,
    input  logic [  IMAGE_SIZE_WIDTH-1:0] image_size,
    input  logic [   AXI_CACHE_WIDTH-1:0] image_cache,
    input  logic [    AXI_PROT_WIDTH-1:0] image_prot,
    // Sequencer
    input  logic                          seq_fetch_start,
    input  logic                          seq_fetch_abort,
    input  logic                          seq_fetch_clear,
    output logic                          header_done,
    output logic                          header_ok,
    output logic [     PATTERN_WIDTH-1:0] frame_patterns_m1,
    output logic [       SHIFT_WIDTH-1:0] frame_shift_length_m1,
    output logic [ INIT_CYCLES_WIDTH-1:0] frame_init_cycles,
    output logic [MASK_ENTRIES_WIDTH-1:0] frame_mask_entries,
    output logic                          filled,
    output logic                          record_checked,
    output logic                          record_bad,
    output logic                          trailer_done,
    output logic                          trailer_ok,
    output logic [        MISR_WIDTH-1:0] golden_cluster,
    output logic [        MISR_WIDTH-1:0] golden_shared,
    output logic                          fetch_abort,
    output logic                          cause_set,
    output logic                          drain_busy,
    output logic                          bus_reset_status,
    // Decompressor control
    input  logic                          decomp_request,
    input  logic                          occ_fetch_skip,
    output logic                          word_available,
    output logic [      NUM_CHANNELS-1:0] word,
    // Register file
    output logic                          regs_error,
    output logic [                   3:0] regs_cause,
    output logic [AXI_ADDR_WIDTH_MAX-1:0] regs_bad_addr,
    output logic                          regs_header_ok,
    output logic [  SKIP_COUNT_WIDTH-1:0] regs_skip_periods
);

  axi_ar_t ar;
  axi_r_t r;
  cfg_t cfg;
  image_cfg_t image_cfg;
  image_frame_t frame;
  image_goldens_t goldens;
  image_cause_e cause;
  axi_addr_t bad_addr;

  // Registers
  always_comb begin
    cfg = '0;
    cfg.patterns_m1 = cfg_noise[15:0];
    cfg.shift_length_m1 = cfg_noise[23:16];
    cfg.settle = cfg_noise[28:24];
    cfg.low_toggle = low_toggle_e'(cfg_noise[30:29]);
    cfg.reseed_interval = cfg_noise[38:31];
    cfg.compare_enable = cfg_noise[54:39];
    cfg.golden_enable = cfg_noise[55];
    cfg.quiesce_timeout = {cfg_noise[63:56], cfg_noise[11:0]};
    cfg.watchdog_limit = {cfg_noise[7:0], cfg_noise[63:52]};
    for (int seed = 0; seed < NUM_SEEDS; seed++)
    cfg.seeds[seed] = {cfg_noise[seed*7+:8], cfg_noise[63:8]};
    cfg.golden_cluster = cfg_noise[31:0];
    cfg.golden_shared = cfg_noise[63:32];
    cfg.compressed = cfg_noise[40];
    cfg.iso_off = cfg_noise[41];
    cfg.mask_entries = cfg_noise[44:42];
    cfg.init_cycles = cfg_noise[48:45];
    cfg.chan_cluster_enable = cfg_noise[63:48];
    cfg.single_pulse = cfg_single_pulse;
    cfg.pe_force_capture = cfg_pe_force_capture;
    cfg.capture_enable = cfg_capture_enable;
    cfg.macro_bound = cfg_macro_bound;
    cfg.static_mask_cluster = cfg_static_mask_cluster;
    cfg.static_mask_shared = cfg_static_mask_shared;
    for (int entry = 0; entry < NUM_WINDOWS; entry++)
    cfg.windows[entry] = cfg_windows[entry*24+:24];
  end

  always_comb begin
    image_cfg = '0;
    image_cfg.base = image_base;
    image_cfg.size = image_size;
    image_cfg.cache = image_cache;
    image_cfg.prot = image_prot;
  end

  // Bus
  always_comb begin
    r = '0;
    r.valid = rvalid;
    r.data = rdata;
    r.resp = axi_resp_e'(rresp);
    r.last = rlast;
    r.id = rid;
  end

  assign arvalid = ar.valid;
  assign araddr = ar.addr;
  assign arlen = ar.len;
  assign arsize = ar.size;
  assign arburst = ar.burst;
  assign arid = ar.id;
  assign arcache = ar.cache;
  assign arprot = ar.prot;

  // Verdicts
  assign frame_patterns_m1 = frame.patterns_m1;
  assign frame_shift_length_m1 = frame.shift_length_m1;
  assign frame_init_cycles = frame.init_cycles;
  assign frame_mask_entries = frame.mask_entries;
  assign golden_cluster = goldens.golden_cluster;
  assign golden_shared = goldens.golden_shared;
  assign regs_cause = cause;
  assign regs_bad_addr = bad_addr;

  wkl_fetch #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_axi_n               (rst_axi_n),
      .lbist_axi_ar            (ar),
      .axi_lbist_arready       (arready),
      .axi_lbist_r             (r),
      .lbist_axi_rready        (rready),
      .regs_cfg                (cfg),
      .regs_image_cfg          (image_cfg),
      .seq_fetch_start         (seq_fetch_start),
      .seq_fetch_abort         (seq_fetch_abort),
      .seq_fetch_clear         (seq_fetch_clear),
      .fetch_seq_header_done   (header_done),
      .fetch_seq_header_ok     (header_ok),
      .fetch_seq_frame         (frame),
      .fetch_seq_filled        (filled),
      .fetch_seq_record_checked(record_checked),
      .fetch_seq_record_bad    (record_bad),
      .fetch_seq_trailer_done  (trailer_done),
      .fetch_seq_trailer_ok    (trailer_ok),
      .fetch_seq_goldens       (goldens),
      .fetch_seq_abort         (fetch_abort),
      .fetch_seq_cause_set     (cause_set),
      .fetch_drain_busy        (drain_busy),
      .fetch_bus_reset         (bus_reset_status),
      .decomp_fetch_request    (decomp_request),
      .occ_fetch_skip          (occ_fetch_skip),
      .fetch_decomp_available  (word_available),
      .fetch_decomp_word       (word),
      .fetch_regs_error        (regs_error),
      .fetch_regs_cause        (cause),
      .fetch_regs_bad_addr     (bad_addr),
      .fetch_regs_header_ok    (regs_header_ok),
      .fetch_regs_skip_periods (regs_skip_periods)
  );

endmodule
