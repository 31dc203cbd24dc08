// Wakatipu-LBIST core, shared by both builds
//
// The sequencer walks a session through its phases and the clock controller times
// every shift period and capture window. Stimulus comes from one ring generator through
// the phase shifter, broadcast to all clusters. Each partition's response is masked,
// compacted and signed in its own MISR, and the comparator votes the 16 clusters. An
// MBIST session hands the quiesced accelerator to the memory BIST controller, which
// drives the collars beside the macros. A stored-pattern session reads compressed
// patterns from system memory through the fetch unit's AXI4 read master and feeds them
// to the decompressor control in place of the tester channels.

module wkl_lbist
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0,
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH = 32,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_CONTROL_MASK = '0,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_SAFE_VALUE = '0,
    parameter logic [ACC_IN_WIDTH-1:0] ACC_IN_IDLE_VALUE = '0,
    parameter logic [TAP_IDCODE_WIDTH-1:0] TAP_IDCODE = TAP_IDCODE_DEFAULT,
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT,
    parameter int unsigned AXI_ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT
) (
    input  logic                                      clk_core,
    input  logic                                      rst_core_n,
    input  logic                                      pll_lock,
    input  logic                                      soc_lbist_abort,
    // APB4
    input  logic                                      apb_psel,
    input  logic                                      apb_penable,
    input  logic                                      apb_pwrite,
    input  logic           [      REG_ADDR_WIDTH-1:0] apb_paddr,
    input  logic           [      REG_DATA_WIDTH-1:0] apb_pwdata,
    input  logic           [      REG_STRB_WIDTH-1:0] apb_pstrb,
    input  logic           [                     2:0] apb_pprot,
    output logic                                      apb_pready,
    output logic           [      REG_DATA_WIDTH-1:0] apb_prdata,
    output logic                                      apb_pslverr,
    // Scan chains
    output logic           [          NUM_CHAINS-1:0] lbist_chain_scan_in,
    input  logic           [          NUM_CHAINS-1:0] chain_lbist_scan_out,
    // Partition controls
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_clk,
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_se,
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_rst_n,
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_iso,
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_macro_hold,
    output logic           [      NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    output logic           [        NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force,
    // Accelerator handshake and wrapper cells
    output logic                                      lbist_acc_quiesce_req,
    input  logic                                      acc_lbist_quiesce_ack,
    input  logic           [       ACC_OUT_WIDTH-1:0] acc_wrap_out,
    output logic           [       ACC_OUT_WIDTH-1:0] wrap_soc_out,
    input  logic           [        ACC_IN_WIDTH-1:0] soc_wrap_in,
    output logic           [        ACC_IN_WIDTH-1:0] wrap_acc_in,
    // Reporting
    output logic                                      lbist_soc_busy,
    output logic           [        NUM_CLUSTERS-1:0] lbist_soc_fence,
    output logic                                      lbist_soc_irq,
    output logic           [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm,
    // Memory collars
    output position_mask_t [      NUM_PARTITIONS-1:0] lbist_mem_active,
    output mem_cmd_t       [      NUM_PARTITIONS-1:0] lbist_mem_cmd,
    input  position_mask_t [      NUM_PARTITIONS-1:0] mem_lbist_fail,
    output mem_chain_t     [      NUM_PARTITIONS-1:0] lbist_mem_chain,
    input  logic           [      NUM_PARTITIONS-1:0] mem_lbist_chain,
    // AXI4 read master
    input  logic                                      rst_axi_n,
    output logic                                      lbist_axi_arvalid,
    output logic           [      AXI_ADDR_WIDTH-1:0] lbist_axi_araddr,
    output logic           [       AXI_LEN_WIDTH-1:0] lbist_axi_arlen,
    output logic           [                     2:0] lbist_axi_arsize,
    output logic           [                     1:0] lbist_axi_arburst,
    output logic           [        AXI_ID_WIDTH-1:0] lbist_axi_arid,
    output logic           [     AXI_CACHE_WIDTH-1:0] lbist_axi_arcache,
    output logic           [      AXI_PROT_WIDTH-1:0] lbist_axi_arprot,
    input  logic                                      axi_lbist_arready,
    input  logic                                      axi_lbist_rvalid,
    input  logic           [      AXI_DATA_WIDTH-1:0] axi_lbist_rdata,
    input  logic           [                     1:0] axi_lbist_rresp,
    input  logic                                      axi_lbist_rlast,
    input  logic           [        AXI_ID_WIDTH-1:0] axi_lbist_rid,
    output logic                                      lbist_axi_rready,
    // TAP, hybrid build
    input  logic                                      tck,
    input  logic                                      trst_n,
    input  logic                                      tms,
    input  logic                                      tdi,
    output logic                                      tdo,
    output logic                                      tdo_en,
    // Tester channels, hybrid build
    input  logic           [        NUM_CHANNELS-1:0] tester_lbist_chan,
    output logic           [        NUM_CHANNELS-1:0] lbist_tester_chan,
    output logic                                      lbist_tester_strobe
);

  // Reset and asynchronous inputs
  logic rst_n;
  logic sync_pll_lock;
  logic sync_abort_pin;

  wkl_reset_sync u_reset_sync (
      .clk        (clk_core),
      .rst_async_n(rst_core_n),
      .rst_sync_n (rst_n)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_pll_lock (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(pll_lock),
      .sync_out(sync_pll_lock)
  );

  wkl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_abort_pin (
      .clk     (clk_core),
      .rst_n   (rst_n),
      .async_in(soc_lbist_abort),
      .sync_out(sync_abort_pin)
  );

  // Register access
  reg_req_t apb_regs_req;
  reg_rsp_t regs_apb_rsp;
  reg_req_t tap_regs_req;
  // Only the hybrid build's TAP crossing takes the response and the status
  /* verilator lint_off UNUSEDSIGNAL */
  reg_rsp_t regs_tap_rsp;
  tap_core_status_t regs_cdc_status;
  tap_mbist_status_t regs_cdc_mbist_status;
  /* verilator lint_on UNUSEDSIGNAL */

  wkl_apb u_apb (
      .clk         (clk_core),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_pready  (apb_pready),
      .apb_prdata  (apb_prdata),
      .apb_pslverr (apb_pslverr),
      .apb_regs_req(apb_regs_req),
      .regs_apb_rsp(regs_apb_rsp)
  );

  // Configuration and status
  cfg_t regs_cfg;
  logic regs_seq_start;
  logic regs_seq_abort;
  logic regs_seq_parity_error;
  logic regs_seq_config_ok;
  logic regs_seq_hist_read;
  logic [HIST_INDEX_WIDTH-1:0] regs_seq_hist_index;
  master_e regs_seq_hist_master;
  logic regs_cmp_fifo_pop;
  report_write_t regs_report_write;
  logic regs_report_parity_rise;
  seq_status_t seq_regs_status;
  cmp_status_t cmp_regs_status;
  report_status_t report_regs_status;
  logic report_seq_sched_start;
  logic report_regs_sched_allowed;
  signature_t [NUM_PARTITIONS-1:0] misr_signature;

  // MBIST registers, session hand-off and reporting
  mbist_cfg_t regs_mbist_cfg;
  regs_mbist_t regs_mbist;
  mbist_status_t mbist_regs_status;
  logic regs_seq_mbist;
  logic regs_seq_parity_ok;
  logic seq_mbist_session;
  logic seq_quiesce_release;
  logic seq_mbist_start_allowed;
  mbist_result_e seq_regs_mbist_result;
  logic seq_report_memory;
  logic seq_report_mbist_start;
  seq_mbist_t seq_mbist;
  mbist_seq_t mbist_seq;
  mbist_count_t mbist_report_count;
  logic report_seq_sched_mbist;
  logic report_regs_memory;
  logic report_regs_irq_memory;
  logic [MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched;
  logic [COUNTER_WIDTH-1:0] report_regs_count_mbist;
  logic [COUNTER_WIDTH-1:0] report_regs_count_repair;
  logic [COUNTER_WIDTH-1:0] report_regs_count_transient;
  logic regs_report_memory_clear;
  logic regs_report_irq_memory;
  logic [2:0] regs_report_mbist_counter_clear;
  logic regs_report_mbist_sched_write;
  logic [MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched;
  logic quiesce_occ_pe_force;
  logic fetch_cause_set;

  // Stored-pattern registers and hand-off
  image_cfg_t regs_image_cfg;
  logic regs_seq_stored;
  logic regs_seq_stored_ok;
  logic report_seq_sched_stored;
  logic seq_stored_session;
  logic seq_stored_start_allowed;
  logic seq_regs_header_ok;
  logic seq_report_image;
  logic report_regs_image;
  logic report_regs_irq_image;
  logic [STORED_SCHED_WIDTH-1:0] report_regs_stored_sched;
  logic regs_report_image_clear;
  logic regs_report_irq_image;
  logic regs_report_stored_sched_write;
  logic [STORED_SCHED_WIDTH-1:0] regs_report_stored_sched;
  image_cause_e fetch_regs_cause;
  axi_addr_t fetch_regs_bad_addr;
  logic [SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods;
  logic fetch_drain_busy;
  logic fetch_bus_reset;

  wkl_regs #(
      .HYBRID        (HYBRID),
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_regs (
      .clk                            (clk_core),
      .rst_n                          (rst_n),
      .apb_regs_req                   (apb_regs_req),
      .regs_apb_rsp                   (regs_apb_rsp),
      .tap_regs_req                   (tap_regs_req),
      .regs_tap_rsp                   (regs_tap_rsp),
      .sync_abort_pin                 (sync_abort_pin),
      .sync_pll_lock                  (sync_pll_lock),
      .report_regs_sched_allowed      (report_regs_sched_allowed),
      .seq_regs_status                (seq_regs_status),
      .seq_regs_mbist                 (seq_mbist_session),
      .seq_regs_mbist_allowed         (seq_mbist_start_allowed),
      .seq_regs_stored                (seq_stored_session),
      .seq_regs_stored_allowed        (seq_stored_start_allowed),
      .seq_regs_mbist_result          (seq_regs_mbist_result),
      .cmp_regs_status                (cmp_regs_status),
      .report_regs_status             (report_regs_status),
      .report_regs_memory             (report_regs_memory),
      .report_regs_irq_memory         (report_regs_irq_memory),
      .report_regs_mbist_sched        (report_regs_mbist_sched),
      .report_regs_count_mbist        (report_regs_count_mbist),
      .report_regs_count_repair       (report_regs_count_repair),
      .report_regs_count_transient    (report_regs_count_transient),
      .report_regs_image              (report_regs_image),
      .report_regs_irq_image          (report_regs_irq_image),
      .report_regs_stored_sched       (report_regs_stored_sched),
      .fetch_regs_cause               (fetch_regs_cause),
      .fetch_regs_bad_addr            (fetch_regs_bad_addr),
      .fetch_regs_header_ok           (seq_regs_header_ok),
      .fetch_regs_skip_periods        (fetch_regs_skip_periods),
      .fetch_regs_drain               (fetch_drain_busy),
      .fetch_regs_bus_reset           (fetch_bus_reset),
      .mbist_regs_status              (mbist_regs_status),
      .misr_regs_signature            (misr_signature),
      .regs_cfg                       (regs_cfg),
      .regs_mbist_cfg                 (regs_mbist_cfg),
      .regs_image_cfg                 (regs_image_cfg),
      .regs_mbist                     (regs_mbist),
      .regs_seq_start                 (regs_seq_start),
      .regs_seq_mbist                 (regs_seq_mbist),
      .regs_seq_stored                (regs_seq_stored),
      .regs_seq_abort                 (regs_seq_abort),
      .regs_seq_parity_error          (regs_seq_parity_error),
      .regs_seq_config_ok             (regs_seq_config_ok),
      .regs_seq_parity_ok             (regs_seq_parity_ok),
      .regs_seq_stored_ok             (regs_seq_stored_ok),
      .regs_seq_hist_read             (regs_seq_hist_read),
      .regs_seq_hist_index            (regs_seq_hist_index),
      .regs_seq_hist_master           (regs_seq_hist_master),
      .regs_cmp_fifo_pop              (regs_cmp_fifo_pop),
      .regs_report_write              (regs_report_write),
      .regs_report_memory_clear       (regs_report_memory_clear),
      .regs_report_irq_memory         (regs_report_irq_memory),
      .regs_report_mbist_counter_clear(regs_report_mbist_counter_clear),
      .regs_report_mbist_sched_write  (regs_report_mbist_sched_write),
      .regs_report_mbist_sched        (regs_report_mbist_sched),
      .regs_report_parity_rise        (regs_report_parity_rise),
      .regs_report_image_clear        (regs_report_image_clear),
      .regs_report_irq_image          (regs_report_irq_image),
      .regs_report_stored_sched_write (regs_report_stored_sched_write),
      .regs_report_stored_sched       (regs_report_stored_sched),
      .regs_cdc_status                (regs_cdc_status),
      .regs_cdc_mbist_status          (regs_cdc_mbist_status)
  );

  // Configuration of the session that runs
  // A stored-pattern session takes its frame from the accepted header, and it is no
  // compressed session whatever COMP_CFG holds. The fetch unit compares the header with
  // the registers themselves.
  image_frame_t fetch_seq_frame;
  cfg_t session_cfg;

  always_comb begin
    session_cfg = regs_cfg;
    if (seq_stored_session) begin
      session_cfg.compressed      = 1'b0;
      session_cfg.patterns_m1     = fetch_seq_frame.patterns_m1;
      session_cfg.shift_length_m1 = fetch_seq_frame.shift_length_m1;
      session_cfg.init_cycles     = fetch_seq_frame.init_cycles;
      session_cfg.mask_entries    = fetch_seq_frame.mask_entries;
    end
  end

  // Session sequencer
  seq_occ_t seq_occ;
  occ_seq_t occ_seq;
  sample_t occ_sample;
  tag_t seq_resp_tag;
  phase_e seq_phase;
  logic seq_prpg_load;
  prpg_t seq_prpg_seed;
  logic seq_session_clear;
  tag_t misr_seq_tag;
  snapshot_t seq_cmp_snapshot;
  vote_t cmp_seq_vote;
  cluster_mask_t cmp_seq_failed;
  logic cmp_seq_busy;
  logic cmp_seq_vote_busy;
  quiesce_seq_t quiesce_seq;
  session_event_t seq_report_event;
  logic decomp_synced;
  logic seq_fetch_start;
  logic seq_fetch_abort;
  logic seq_fetch_clear;
  logic fetch_seq_header_done;
  logic fetch_seq_header_ok;
  logic fetch_seq_filled;
  logic fetch_seq_record_checked;
  logic fetch_seq_record_bad;
  logic fetch_seq_trailer_done;
  logic fetch_seq_trailer_ok;
  image_goldens_t fetch_seq_goldens;
  logic fetch_seq_abort;
  logic occ_seq_frame_begin;
  logic occ_seq_period_taken;

  wkl_seq u_seq (
      .clk                     (clk_core),
      .rst_n                   (rst_n),
      .regs_cfg                (session_cfg),
      .regs_seq_start          (regs_seq_start),
      .regs_seq_mbist          (regs_seq_mbist),
      .regs_seq_stored         (regs_seq_stored),
      .regs_seq_abort          (regs_seq_abort),
      .report_seq_sched_start  (report_seq_sched_start),
      .report_seq_sched_mbist  (report_seq_sched_mbist),
      .report_seq_sched_stored (report_seq_sched_stored),
      .sync_abort_pin          (sync_abort_pin),
      .sync_pll_lock           (sync_pll_lock),
      .regs_seq_parity_error   (regs_seq_parity_error),
      .regs_seq_config_ok      (regs_seq_config_ok),
      .regs_seq_parity_ok      (regs_seq_parity_ok),
      .regs_seq_stored_ok      (regs_seq_stored_ok),
      .seq_occ                 (seq_occ),
      .occ_seq                 (occ_seq),
      .occ_sample              (occ_sample),
      .seq_resp_tag            (seq_resp_tag),
      .seq_phase               (seq_phase),
      .seq_prpg_load           (seq_prpg_load),
      .seq_prpg_seed           (seq_prpg_seed),
      .seq_session_clear       (seq_session_clear),
      .misr_seq_tag            (misr_seq_tag),
      .misr_seq_signature      (misr_signature),
      .seq_cmp_snapshot        (seq_cmp_snapshot),
      .cmp_seq_vote            (cmp_seq_vote),
      .cmp_seq_failed          (cmp_seq_failed),
      .cmp_seq_busy            (cmp_seq_busy),
      .cmp_seq_vote_busy       (cmp_seq_vote_busy),
      .quiesce_seq             (quiesce_seq),
      .decomp_synced           (decomp_synced),
      .regs_seq_hist_read      (regs_seq_hist_read),
      .regs_seq_hist_index     (regs_seq_hist_index),
      .regs_seq_hist_master    (regs_seq_hist_master),
      .seq_regs_status         (seq_regs_status),
      .seq_report_event        (seq_report_event),
      .lbist_soc_busy          (lbist_soc_busy),
      .seq_mbist               (seq_mbist),
      .mbist_seq               (mbist_seq),
      .mbist_seq_chain_busy    (mbist_regs_status.chain_busy),
      .seq_mbist_session       (seq_mbist_session),
      .seq_quiesce_release     (seq_quiesce_release),
      .seq_mbist_start_allowed (seq_mbist_start_allowed),
      .seq_regs_mbist_result   (seq_regs_mbist_result),
      .seq_report_memory       (seq_report_memory),
      .seq_report_mbist_start  (seq_report_mbist_start),
      .seq_fetch_start         (seq_fetch_start),
      .seq_fetch_abort         (seq_fetch_abort),
      .seq_fetch_clear         (seq_fetch_clear),
      .fetch_seq_header_done   (fetch_seq_header_done),
      .fetch_seq_header_ok     (fetch_seq_header_ok),
      .fetch_seq_trailer_done  (fetch_seq_trailer_done),
      .fetch_seq_trailer_ok    (fetch_seq_trailer_ok),
      .fetch_seq_goldens       (fetch_seq_goldens),
      .fetch_seq_abort         (fetch_seq_abort),
      .fetch_seq_cause_set     (fetch_cause_set),
      .fetch_seq_drain_busy    (fetch_drain_busy),
      .fetch_seq_bus_reset     (fetch_bus_reset),
      .occ_seq_frame_begin     (occ_seq_frame_begin),
      .occ_seq_period_taken    (occ_seq_period_taken),
      .seq_stored_session      (seq_stored_session),
      .seq_stored_start_allowed(seq_stored_start_allowed),
      .seq_regs_header_ok      (seq_regs_header_ok),
      .seq_report_image        (seq_report_image)
  );

  // Pattern fetch
  axi_ar_t fetch_axi_ar;
  axi_r_t axi_fetch_r;
  logic decomp_fetch_request;
  logic occ_fetch_skip;
  logic fetch_decomp_available;
  compact_t fetch_decomp_word;
  // The register file shows the sequencer's header verdict, which an abort can overrule,
  // and the error pulse only repeats what the cause shows
  logic fetch_regs_header_ok_unused;
  logic fetch_regs_error_unused;

  always_comb begin
    axi_fetch_r       = '0;
    axi_fetch_r.valid = axi_lbist_rvalid;
    axi_fetch_r.data  = axi_lbist_rdata;
    axi_fetch_r.resp  = axi_resp_e'(axi_lbist_rresp);
    axi_fetch_r.last  = axi_lbist_rlast;
    axi_fetch_r.id    = axi_lbist_rid;
  end

  wkl_fetch #(
      .ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_fetch (
      .clk                     (clk_core),
      .rst_n                   (rst_n),
      .rst_axi_n               (rst_axi_n),
      .lbist_axi_ar            (fetch_axi_ar),
      .axi_lbist_arready       (axi_lbist_arready),
      .axi_lbist_r             (axi_fetch_r),
      .lbist_axi_rready        (lbist_axi_rready),
      .regs_cfg                (regs_cfg),
      .regs_image_cfg          (regs_image_cfg),
      .seq_fetch_start         (seq_fetch_start),
      .seq_fetch_abort         (seq_fetch_abort),
      .seq_fetch_clear         (seq_fetch_clear),
      .fetch_seq_header_done   (fetch_seq_header_done),
      .fetch_seq_header_ok     (fetch_seq_header_ok),
      .fetch_seq_frame         (fetch_seq_frame),
      .fetch_seq_filled        (fetch_seq_filled),
      .fetch_seq_record_checked(fetch_seq_record_checked),
      .fetch_seq_record_bad    (fetch_seq_record_bad),
      .fetch_seq_trailer_done  (fetch_seq_trailer_done),
      .fetch_seq_trailer_ok    (fetch_seq_trailer_ok),
      .fetch_seq_goldens       (fetch_seq_goldens),
      .fetch_seq_abort         (fetch_seq_abort),
      .fetch_seq_cause_set     (fetch_cause_set),
      .fetch_drain_busy        (fetch_drain_busy),
      .fetch_bus_reset         (fetch_bus_reset),
      .decomp_fetch_request    (decomp_fetch_request),
      .occ_fetch_skip          (occ_fetch_skip),
      .fetch_decomp_available  (fetch_decomp_available),
      .fetch_decomp_word       (fetch_decomp_word),
      .fetch_regs_error        (fetch_regs_error_unused),
      .fetch_regs_cause        (fetch_regs_cause),
      .fetch_regs_bad_addr     (fetch_regs_bad_addr),
      .fetch_regs_header_ok    (fetch_regs_header_ok_unused),
      .fetch_regs_skip_periods (fetch_regs_skip_periods)
  );

  assign lbist_axi_arvalid = fetch_axi_ar.valid;
  assign lbist_axi_araddr  = fetch_axi_ar.addr[AXI_ADDR_WIDTH-1:0];
  assign lbist_axi_arlen   = fetch_axi_ar.len;
  assign lbist_axi_arsize  = fetch_axi_ar.size;
  assign lbist_axi_arburst = fetch_axi_ar.burst;
  assign lbist_axi_arid    = fetch_axi_ar.id;
  assign lbist_axi_arcache = fetch_axi_ar.cache;
  assign lbist_axi_arprot  = fetch_axi_ar.prot;

  // Memory BIST controller
  wkl_mbist #(
      .MBIST_STAGES(MBIST_STAGES)
  ) u_mbist (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .regs_mbist_cfg    (regs_mbist_cfg),
      .seq_mbist         (seq_mbist),
      .mbist_seq         (mbist_seq),
      .mbist_report_count(mbist_report_count),
      .regs_mbist        (regs_mbist),
      .mbist_regs        (mbist_regs_status),
      .lbist_mem_active  (lbist_mem_active),
      .lbist_mem_cmd     (lbist_mem_cmd),
      .mem_lbist_fail    (mem_lbist_fail),
      .lbist_mem_chain   (lbist_mem_chain),
      .mem_lbist_chain   (mem_lbist_chain)
  );

  // Clock controller
  logic occ_prpg_advance;
  logic occ_shifter_hold;
  decomp_occ_t decomp_occ;
  occ_decomp_t occ_decomp;
  logic fetch_record_ok;

  assign fetch_record_ok = fetch_seq_record_checked && !fetch_seq_record_bad;

  logic occ_decomp_request;
  logic decomp_occ_available;

  wkl_occ u_occ (
      .clk                   (clk_core),
      .rst_n                 (rst_n),
      .regs_cfg              (session_cfg),
      .seq_occ               (seq_occ),
      .occ_seq               (occ_seq),
      .occ_prpg_advance      (occ_prpg_advance),
      .occ_shifter_hold      (occ_shifter_hold),
      .occ_sample            (occ_sample),
      .decomp_synced         (decomp_synced),
      .decomp_occ            (decomp_occ),
      .occ_decomp            (occ_decomp),
      .seq_occ_stored        (seq_stored_session),
      .fetch_occ_filled      (fetch_seq_filled),
      .fetch_occ_record_ok   (fetch_record_ok),
      .decomp_occ_available  (decomp_occ_available),
      .occ_decomp_request    (occ_decomp_request),
      .occ_fetch_skip        (occ_fetch_skip),
      .occ_seq_frame_begin   (occ_seq_frame_begin),
      .occ_seq_period_taken  (occ_seq_period_taken),
      .lbist_part_clk        (lbist_part_clk),
      .lbist_part_se         (lbist_part_se),
      .lbist_part_macro_hold (lbist_part_macro_hold),
      .lbist_clu_pe_clk_force(lbist_clu_pe_clk_force),
      .quiesce_occ_pe_force  (quiesce_occ_pe_force)
  );

  // Stimulus
  prpg_t prpg_state;
  compact_t decomp_prpg_inject;
  logic decomp_prpg_clear;
  logic decomp_compressed_mode;

  wkl_prpg u_prpg (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .seq_prpg_load     (seq_prpg_load),
      .seq_prpg_seed     (seq_prpg_seed),
      .occ_prpg_advance  (occ_prpg_advance),
      .decomp_prpg_clear (decomp_prpg_clear),
      .decomp_prpg_inject(decomp_prpg_inject),
      .prpg_state        (prpg_state)
  );

  wkl_phase_shifter u_phase_shifter (
      .clk                   (clk_core),
      .rst_n                 (rst_n),
      .regs_cfg              (session_cfg),
      .seq_session_clear     (seq_session_clear),
      .occ_prpg_advance      (occ_shifter_hold),
      .decomp_compressed_mode(decomp_compressed_mode),
      .prpg_state            (prpg_state),
      .lbist_chain_scan_in   (lbist_chain_scan_in)
  );

  // X-control
  stream_masks_t   decomp_xctl_stream;
  cluster_chains_t xctl_cluster_mask;
  shared_chains_t  xctl_shared_mask;

  wkl_xctl u_xctl (
      .clk               (clk_core),
      .rst_n             (rst_n),
      .regs_cfg          (session_cfg),
      .seq_resp_tag      (seq_resp_tag),
      .decomp_xctl_stream(decomp_xctl_stream),
      .seq_xctl_stored   (seq_stored_session),
      .xctl_cluster_mask (xctl_cluster_mask),
      .xctl_shared_mask  (xctl_shared_mask)
  );

  // Compactors and MISRs, one per partition
  compact_t [NUM_PARTITIONS-1:0] compactor_word;
  tag_t [NUM_PARTITIONS-1:0] compactor_tag;
  tag_t [NUM_PARTITIONS-1:0] misr_tag;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    localparam bit IsShared = (partition == SHARED_PARTITION);
    localparam int unsigned Chains = IsShared ? SHARED_CHAINS : CLUSTER_CHAINS;
    localparam int unsigned ChainBase = partition * CLUSTER_CHAINS;

    logic [Chains-1:0] part_scan_out;
    logic [Chains-1:0] part_mask;

    assign part_scan_out = chain_lbist_scan_out[ChainBase+:Chains];

    if (IsShared) begin : g_shared_mask
      assign part_mask = xctl_shared_mask;
    end else begin : g_cluster_mask
      assign part_mask = xctl_cluster_mask;
    end

    wkl_compactor #(
        .SHARED(IsShared),
        .CHAINS(Chains)
    ) u_compactor (
        .clk           (clk_core),
        .rst_n         (rst_n),
        .seq_resp_tag  (seq_resp_tag),
        .part_scan_out (part_scan_out),
        .xctl_mask     (part_mask),
        .compactor_word(compactor_word[partition]),
        .compactor_tag (compactor_tag[partition])
    );

    wkl_misr u_misr (
        .clk              (clk_core),
        .rst_n            (rst_n),
        .seq_session_clear(seq_session_clear),
        .compactor_word   (compactor_word[partition]),
        .compactor_tag    (compactor_tag[partition]),
        .misr_signature   (misr_signature[partition]),
        .misr_tag         (misr_tag[partition])
    );
  end

  assign misr_seq_tag = misr_tag[SHARED_PARTITION];

  // Cross-cluster comparator
  wkl_cmp u_cmp (
      .clk              (clk_core),
      .rst_n            (rst_n),
      .regs_cfg         (session_cfg),
      .seq_session_clear(seq_session_clear),
      .compactor_word   (compactor_word[NUM_CLUSTERS-1:0]),
      .compactor_tag    (compactor_tag[0]),
      .seq_cmp_snapshot (seq_cmp_snapshot),
      .cmp_seq_vote     (cmp_seq_vote),
      .cmp_seq_failed   (cmp_seq_failed),
      .cmp_seq_busy     (cmp_seq_busy),
      .cmp_seq_vote_busy(cmp_seq_vote_busy),
      .regs_cmp_fifo_pop(regs_cmp_fifo_pop),
      .cmp_regs_status  (cmp_regs_status)
  );

  // Quiesce, wrappers and restore
  wkl_quiesce #(
      .ACC_OUT_WIDTH       (ACC_OUT_WIDTH),
      .ACC_IN_WIDTH        (ACC_IN_WIDTH),
      .ACC_OUT_CONTROL_MASK(ACC_OUT_CONTROL_MASK),
      .ACC_OUT_SAFE_VALUE  (ACC_OUT_SAFE_VALUE),
      .ACC_IN_IDLE_VALUE   (ACC_IN_IDLE_VALUE)
  ) u_quiesce (
      .clk                    (clk_core),
      .rst_n                  (rst_n),
      .seq_phase              (seq_phase),
      .occ_functional         (occ_seq.functional),
      .regs_quiesce_compressed(session_cfg.compressed),
      .regs_quiesce_iso_off   (session_cfg.iso_off),
      .seq_quiesce_mbist      (seq_mbist_session),
      .seq_quiesce_release    (seq_quiesce_release),
      .quiesce_seq            (quiesce_seq),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_wblock(lbist_part_macro_wblock),
      .quiesce_occ_pe_force   (quiesce_occ_pe_force)
  );

  // Reporting and scheduler
  wkl_report u_report (
      .clk                            (clk_core),
      .rst_n                          (rst_n),
      .seq_report_event               (seq_report_event),
      .seq_report_memory              (seq_report_memory),
      .seq_report_image               (seq_report_image),
      .seq_report_mbist_start         (seq_report_mbist_start),
      .seq_start_allowed              (seq_regs_status.start_allowed),
      .seq_mbist_start_allowed        (seq_mbist_start_allowed),
      .seq_stored_start_allowed       (seq_stored_start_allowed),
      .regs_seq_start                 (regs_seq_start),
      .regs_seq_abort                 (regs_seq_abort),
      .regs_report_write              (regs_report_write),
      .regs_report_memory_clear       (regs_report_memory_clear),
      .regs_report_irq_memory         (regs_report_irq_memory),
      .regs_report_mbist_counter_clear(regs_report_mbist_counter_clear),
      .regs_report_mbist_sched_write  (regs_report_mbist_sched_write),
      .regs_report_mbist_sched        (regs_report_mbist_sched),
      .regs_report_parity_rise        (regs_report_parity_rise),
      .regs_report_image_clear        (regs_report_image_clear),
      .regs_report_irq_image          (regs_report_irq_image),
      .regs_report_stored_sched_write (regs_report_stored_sched_write),
      .regs_report_stored_sched       (regs_report_stored_sched),
      .mbist_report_count             (mbist_report_count),
      .report_regs_sched_allowed      (report_regs_sched_allowed),
      .report_seq_sched_start         (report_seq_sched_start),
      .report_seq_sched_mbist         (report_seq_sched_mbist),
      .report_seq_sched_stored        (report_seq_sched_stored),
      .report_regs_status             (report_regs_status),
      .report_regs_memory             (report_regs_memory),
      .report_regs_irq_memory         (report_regs_irq_memory),
      .report_regs_mbist_sched        (report_regs_mbist_sched),
      .report_regs_count_mbist        (report_regs_count_mbist),
      .report_regs_count_repair       (report_regs_count_repair),
      .report_regs_count_transient    (report_regs_count_transient),
      .report_regs_image              (report_regs_image),
      .report_regs_irq_image          (report_regs_irq_image),
      .report_regs_stored_sched       (report_regs_stored_sched),
      .lbist_soc_irq                  (lbist_soc_irq),
      .lbist_soc_alarm                (lbist_soc_alarm),
      .lbist_soc_fence                (lbist_soc_fence)
  );

  // Decompressor control, fed by the tester channels (hybrid build) or the fetch unit
  // (stored-pattern sessions, both builds). The in-system top ties the channels to 0.
  logic decomp_strobe;

  wkl_decomp u_decomp (
      .clk                   (clk_core),
      .rst_n                 (rst_n),
      .regs_cfg              (session_cfg),
      .seq_phase             (seq_phase),
      .tester_lbist_chan     (tester_lbist_chan),
      .lbist_tester_strobe   (decomp_strobe),
      .decomp_synced         (decomp_synced),
      .occ_decomp            (occ_decomp),
      .decomp_occ            (decomp_occ),
      .decomp_prpg_clear     (decomp_prpg_clear),
      .decomp_prpg_inject    (decomp_prpg_inject),
      .decomp_xctl_stream    (decomp_xctl_stream),
      .seq_decomp_stored     (seq_stored_session),
      .occ_decomp_request    (occ_decomp_request),
      .decomp_occ_available  (decomp_occ_available),
      .decomp_fetch_request  (decomp_fetch_request),
      .fetch_decomp_available(fetch_decomp_available),
      .fetch_decomp_word     (fetch_decomp_word)
  );

  // Low toggle would make the decompressor's equations nonlinear
  assign decomp_compressed_mode = session_cfg.compressed || seq_stored_session;
  assign lbist_tester_strobe = HYBRID && decomp_strobe;

  // Hybrid build: TAP and tester channels
  if (HYBRID) begin : g_hybrid
    tap_access_t tap_cdc_access;
    logic tap_cdc_reset;
    tap_result_t cdc_tap_result;
    tap_status_t cdc_tap_status;

    wkl_tap #(
        .TAP_IDCODE(TAP_IDCODE)
    ) u_tap (
        .tck           (tck),
        .trst_n        (trst_n),
        .tms           (tms),
        .tdi           (tdi),
        .tdo           (tdo),
        .tdo_en        (tdo_en),
        .tap_cdc_access(tap_cdc_access),
        .tap_cdc_reset (tap_cdc_reset),
        .cdc_tap_result(cdc_tap_result),
        .cdc_tap_status(cdc_tap_status)
    );

    wkl_tap_cdc u_tap_cdc (
        .tck                  (tck),
        .trst_n               (trst_n),
        .clk_core             (clk_core),
        .rst_core_n           (rst_core_n),
        .rst_n                (rst_n),
        .tap_cdc_access       (tap_cdc_access),
        .tap_cdc_reset        (tap_cdc_reset),
        .cdc_tap_result       (cdc_tap_result),
        .cdc_tap_status       (cdc_tap_status),
        .cdc_regs_req         (tap_regs_req),
        .regs_cdc_rsp         (regs_tap_rsp),
        .regs_cdc_status      (regs_cdc_status),
        .regs_cdc_mbist_status(regs_cdc_mbist_status)
    );

    wkl_tester_io u_tester_io (
        .clk              (clk_core),
        .rst_n            (rst_n),
        .regs_cfg         (session_cfg),
        .compactor_tag    (compactor_tag[SHARED_PARTITION]),
        .compactor_word   (compactor_word),
        .lbist_tester_chan(lbist_tester_chan)
    );
  end else begin : g_insys
    assign tdo = 1'b0;
    assign tdo_en = 1'b0;
    assign tap_regs_req = '0;
    assign lbist_tester_chan = '0;
  end

endmodule
