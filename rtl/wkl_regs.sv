// Register file
//
// We serve one request per cycle, the APB request first and a waiting TAP request in a
// cycle without one. The response comes combinationally from the registered address and
// a write takes effect at the end of the cycle. The locked configuration words with their
// parity sit in one unit below and the MBIST registers in another, and the registers of
// the other units are read from their status ports or forwarded as writes. The image
// registers of stored-pattern sessions sit in a unit of their own. Each master reads the
// fail FIFO and the history through its own copies, so that APB and TAP reads can
// interleave.

module wkl_regs
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0,
    parameter int unsigned AXI_ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  reg_req_t                                   apb_regs_req,
    output reg_rsp_t                                   regs_apb_rsp,
    input  reg_req_t                                   tap_regs_req,
    output reg_rsp_t                                   regs_tap_rsp,
    input  logic                                       sync_abort_pin,
    input  logic                                       sync_pll_lock,
    input  logic                                       report_regs_sched_allowed,
    input  seq_status_t                                seq_regs_status,
    input  logic                                       seq_regs_mbist,
    input  logic                                       seq_regs_mbist_allowed,
    input  logic                                       seq_regs_stored,
    input  logic                                       seq_regs_stored_allowed,
    input  mbist_result_e                              seq_regs_mbist_result,
    input  cmp_status_t                                cmp_regs_status,
    input  report_status_t                             report_regs_status,
    input  logic                                       report_regs_memory,
    input  logic                                       report_regs_irq_memory,
    input  logic              [ MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_mbist,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_repair,
    input  logic              [     COUNTER_WIDTH-1:0] report_regs_count_transient,
    input  logic                                       report_regs_image,
    input  logic                                       report_regs_irq_image,
    input  logic              [STORED_SCHED_WIDTH-1:0] report_regs_stored_sched,
    input  image_cause_e                               fetch_regs_cause,
    input  axi_addr_t                                  fetch_regs_bad_addr,
    input  logic                                       fetch_regs_header_ok,
    input  logic              [  SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods,
    input  logic                                       fetch_regs_drain,
    input  logic                                       fetch_regs_bus_reset,
    input  mbist_status_t                              mbist_regs_status,
    input  signature_t        [    NUM_PARTITIONS-1:0] misr_regs_signature,
    output cfg_t                                       regs_cfg,
    output mbist_cfg_t                                 regs_mbist_cfg,
    output image_cfg_t                                 regs_image_cfg,
    output regs_mbist_t                                regs_mbist,
    output logic                                       regs_seq_start,
    output logic                                       regs_seq_mbist,
    output logic                                       regs_seq_stored,
    output logic                                       regs_seq_abort,
    output logic                                       regs_seq_parity_error,
    output logic                                       regs_seq_config_ok,
    output logic                                       regs_seq_parity_ok,
    output logic                                       regs_seq_stored_ok,
    output logic                                       regs_seq_hist_read,
    output logic              [  HIST_INDEX_WIDTH-1:0] regs_seq_hist_index,
    output master_e                                    regs_seq_hist_master,
    output logic                                       regs_cmp_fifo_pop,
    output report_write_t                              regs_report_write,
    output logic                                       regs_report_memory_clear,
    output logic                                       regs_report_irq_memory,
    output logic              [                   2:0] regs_report_mbist_counter_clear,
    output logic                                       regs_report_mbist_sched_write,
    output logic              [ MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched,
    output logic                                       regs_report_parity_rise,
    output logic                                       regs_report_image_clear,
    output logic                                       regs_report_irq_image,
    output logic                                       regs_report_stored_sched_write,
    output logic              [STORED_SCHED_WIDTH-1:0] regs_report_stored_sched,
    output tap_core_status_t                           regs_cdc_status,
    output tap_mbist_status_t                          regs_cdc_mbist_status
);

  localparam int unsigned WordAddrWidth = REG_ADDR_WIDTH - 2;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] word_t;

  // Word addresses, from the byte offsets of the register map
  function automatic word_addr_t word_at(logic [REG_ADDR_WIDTH-1:0] offset);
    return word_addr_t'(offset >> 2);
  endfunction

  localparam word_addr_t AddrId = word_at(12'h000);
  localparam word_addr_t AddrBuild = word_at(12'h004);
  localparam word_addr_t AddrCtrl = word_at(12'h008);
  localparam word_addr_t AddrStatus = word_at(12'h00C);
  localparam word_addr_t AddrError = word_at(12'h010);
  localparam word_addr_t AddrIrqStatus = word_at(12'h014);
  localparam word_addr_t AddrIrqEnable = word_at(12'h018);
  localparam word_addr_t AddrFence = word_at(12'h01C);
  localparam word_addr_t AddrSchedPeriod = word_at(12'h048);
  localparam word_addr_t AddrCounterClear = word_at(12'h050);
  localparam word_addr_t AddrCountRun = word_at(12'h054);
  localparam word_addr_t AddrCountFail = word_at(12'h058);
  localparam word_addr_t AddrCountAbort = word_at(12'h05C);
  localparam word_addr_t AddrCountSkip = word_at(12'h060);
  localparam word_addr_t AddrProgress = word_at(12'h064);
  localparam word_addr_t AddrFailStatus = word_at(12'h068);
  localparam word_addr_t AddrFailEntryLo = word_at(12'h06C);
  localparam word_addr_t AddrFailEntryHi = word_at(12'h070);
  localparam word_addr_t AddrHistIndex = word_at(12'h074);
  localparam word_addr_t AddrHistDataLo = word_at(12'h078);
  localparam word_addr_t AddrHistDataHi = word_at(12'h07C);
  localparam word_addr_t AddrHistStatus = word_at(12'h080);
  localparam word_addr_t AddrHistNoMajority0 = word_at(12'h084);
  localparam word_addr_t AddrHistNoMajority3 = word_at(12'h090);
  localparam word_addr_t AddrErrInject = word_at(12'h094);
  localparam word_addr_t AddrParityStatus = word_at(12'h098);
  localparam word_addr_t AddrFirstFail0 = word_at(12'h100);
  localparam word_addr_t AddrFirstFail15 = word_at(12'h13C);
  localparam word_addr_t AddrVoteFail0 = word_at(12'h140);
  localparam word_addr_t AddrVoteFail15 = word_at(12'h17C);
  localparam word_addr_t AddrSignature0 = word_at(12'h180);
  localparam word_addr_t AddrSignature16 = word_at(12'h1C0);
  localparam word_addr_t AddrMbistFirst = word_at(12'h400);
  localparam word_addr_t AddrMbistLast = word_at(12'h4A8);
  localparam word_addr_t AddrImageFirst = word_at(12'h4C0);
  localparam word_addr_t AddrImageLast = word_at(12'h4E0);

  // Fixed values
  localparam word_t IdValue = 32'h574B_4C01;
  localparam word_t BuildValue = {16'(NUM_CHAINS), 8'(NUM_PARTITIONS), 7'd0, HYBRID};

  // Request selection
  logic apb_served;
  logic tap_served;
  logic access_valid;
  logic access_write;
  word_addr_t word_addr;
  word_t write_data;
  word_t write_mask;
  logic [REG_STRB_WIDTH-1:0] write_strobe;
  master_e access_master;

  assign apb_served   = apb_regs_req.valid;
  assign tap_served   = HYBRID && tap_regs_req.valid && !apb_regs_req.valid;
  assign access_valid = apb_served || tap_served;

  always_comb begin
    if (tap_served) begin
      access_master = MASTER_TAP;
    end else begin
      access_master = MASTER_APB;
    end
  end

  always_comb begin
    if (tap_served) begin
      access_write = tap_regs_req.write;
      word_addr    = tap_regs_req.addr[REG_ADDR_WIDTH-1:2];
      write_data   = tap_regs_req.wdata;
      write_strobe = tap_regs_req.wstrb;
    end else begin
      access_write = apb_regs_req.write;
      word_addr    = apb_regs_req.addr[REG_ADDR_WIDTH-1:2];
      write_data   = apb_regs_req.wdata;
      write_strobe = apb_regs_req.wstrb;
    end
  end

  for (genvar byte_index = 0; byte_index < REG_STRB_WIDTH; byte_index++) begin : g_write_mask
    assign write_mask[8*byte_index+:8] = {8{write_strobe[byte_index]}};
  end

  // Register groups
  logic in_hist_no_majority;
  logic in_first_fail;
  logic in_vote_fail;
  logic in_signature;
  logic in_mbist;
  logic in_image;

  assign in_hist_no_majority = (word_addr >= AddrHistNoMajority0) &&
      (word_addr <= AddrHistNoMajority3);
  assign in_first_fail = (word_addr >= AddrFirstFail0) && (word_addr <= AddrFirstFail15);
  assign in_vote_fail = (word_addr >= AddrVoteFail0) && (word_addr <= AddrVoteFail15);
  assign in_signature = (word_addr >= AddrSignature0) && (word_addr <= AddrSignature16);
  assign in_mbist = (word_addr >= AddrMbistFirst) && (word_addr <= AddrMbistLast);
  assign in_image = (word_addr >= AddrImageFirst) && (word_addr <= AddrImageLast);

  // Address decode
  logic addr_mapped;
  logic addr_writable;
  logic addr_locked;
  logic mbist_mapped;
  logic mbist_writable;
  logic mbist_locked;
  logic mbist_refused;
  logic image_mapped;
  logic image_writable;
  logic image_locked;
  logic config_locked;

  always_comb begin
    addr_mapped   = 1'b1;
    addr_writable = 1'b0;
    addr_locked   = 1'b0;
    unique case (word_addr)
      AddrId, AddrBuild, AddrStatus, AddrCountRun, AddrCountFail, AddrCountAbort, AddrCountSkip,
          AddrProgress, AddrFailStatus, AddrFailEntryLo, AddrFailEntryHi, AddrHistDataLo,
          AddrHistDataHi, AddrHistStatus, AddrParityStatus: begin
      end
      AddrCtrl, AddrError, AddrIrqStatus, AddrIrqEnable, AddrFence, AddrSchedPeriod,
          AddrCounterClear, AddrHistIndex, AddrErrInject: begin
        addr_writable = 1'b1;
      end
      default: begin
        addr_locked = config_locked || (in_mbist && mbist_locked) || (in_image && image_locked);
        addr_writable = addr_locked || (in_mbist && mbist_writable) || (in_image && image_writable);
        addr_mapped = addr_locked || in_hist_no_majority || in_first_fail || in_vote_fail ||
            in_signature || (in_mbist && mbist_mapped) || (in_image && image_mapped);
      end
    endcase
  end

  // Locking and start refusal
  // A scheduler attempt that the start rule allows locks too, so the session sees the old
  // settings. When an APB or TAP start or abort takes the cycle instead, the request
  // served is a CTRL write, which the lock does not touch.
  logic config_lock;
  logic ctrl_write;
  logic ctrl_start;
  logic ctrl_mbist;
  logic ctrl_stored;
  logic ctrl_abort;
  logic start_requested;
  logic start_several;
  logic start_type_allowed;
  logic start_refused;
  logic access_error;
  logic write_valid;

  assign config_lock = seq_regs_status.busy || report_regs_sched_allowed;

  assign ctrl_write = access_valid && access_write && (word_addr == AddrCtrl);
  assign ctrl_start = write_data[0] && write_strobe[0];
  assign ctrl_abort = write_data[1] && write_strobe[0];
  assign ctrl_mbist = write_data[2] && write_strobe[0];
  assign ctrl_stored = write_data[3] && write_strobe[0];
  assign start_requested = ctrl_start || ctrl_mbist || ctrl_stored;

  // More than one start bit fails and starts nothing
  assign start_several = (ctrl_start && ctrl_mbist) || (ctrl_start && ctrl_stored) ||
      (ctrl_mbist && ctrl_stored);
  assign start_type_allowed = ctrl_mbist ? seq_regs_mbist_allowed :
      ctrl_stored ? seq_regs_stored_allowed : seq_regs_status.start_allowed;
  assign start_refused = start_requested && (ctrl_abort || start_several || !start_type_allowed);

  assign access_error = !addr_mapped ||
      (access_write && !addr_writable) ||
      (access_write && addr_locked && config_lock) ||
      (ctrl_write && start_refused) ||
      (in_mbist && mbist_refused);

  // Write enables are decoded beside the error, not through it. Only a locked register
  // can fail a write to a mapped writable address, and CTRL holds no state here, so the
  // lock stays off every other enable path.
  assign write_valid = access_valid && access_write;

  // Session control
  // START and ABORT in one write fails the access, yet the abort still goes out. The
  // abort wins over the start, and while idle it does nothing anyway.
  assign regs_seq_start = ctrl_write && start_requested && !start_refused;
  assign regs_seq_mbist = ctrl_mbist;
  assign regs_seq_stored = ctrl_stored;
  assign regs_seq_abort = ctrl_write && ctrl_abort;

  // Configuration registers
  word_t config_read_data;
  logic [NUM_PROTECTED_WORDS-1:0] parity_status;
  logic image_size_ok_next;

  wkl_regs_config #(
      .HYBRID(HYBRID)
  ) u_config (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_config_write        (write_valid),
      .regs_config_lock         (config_lock),
      .regs_config_word_addr    (word_addr),
      .regs_config_write_data   (write_data),
      .regs_config_write_mask   (write_mask),
      .config_regs_locked       (config_locked),
      .config_regs_read_data    (config_read_data),
      .config_regs_parity_status(parity_status),
      .regs_cfg                 (regs_cfg),
      .regs_seq_parity_error    (regs_seq_parity_error),
      .regs_seq_config_ok       (regs_seq_config_ok),
      .regs_seq_parity_ok       (regs_seq_parity_ok),
      .image_config_size_ok_next(image_size_ok_next),
      .regs_seq_stored_ok       (regs_seq_stored_ok),
      .regs_report_parity_rise  (regs_report_parity_rise)
  );

  // Writes forwarded to reporting
  localparam int unsigned IrqMemoryBit = NUM_ERROR_CLASSES + 1;
  localparam int unsigned IrqImageBit = NUM_ERROR_CLASSES + 2;

  logic report_error_write;
  logic report_done_write;
  logic report_fence_write;
  logic report_counter_write;
  word_t sched_period_merged;
  logic [NUM_ERROR_CLASSES:0] irq_enable_merged;
  logic [NUM_CLUSTERS-1:0] written_ones;

  // Bytes with a clear strobe count as written with 0 for W1C and WO registers
  assign written_ones = write_data[NUM_CLUSTERS-1:0] & write_mask[NUM_CLUSTERS-1:0];

  assign report_error_write = write_valid && (word_addr == AddrError);
  assign report_done_write = write_valid && (word_addr == AddrIrqStatus);
  assign report_fence_write = write_valid && (word_addr == AddrFence);
  assign report_counter_write = write_valid && (word_addr == AddrCounterClear);
  assign sched_period_merged = (report_regs_status.sched_period & ~write_mask) |
      (write_data & write_mask);
  assign irq_enable_merged = (report_regs_status.irq_enable & ~write_mask[NUM_ERROR_CLASSES:0]) |
      (write_data[NUM_ERROR_CLASSES:0] & write_mask[NUM_ERROR_CLASSES:0]);

  always_comb begin
    regs_report_write.error_clear = report_error_write ? written_ones[NUM_ERROR_CLASSES-1:0] : '0;
    regs_report_write.done_clear = report_done_write && written_ones[0];
    regs_report_write.irq_enable_write = write_valid && (word_addr == AddrIrqEnable);
    regs_report_write.irq_enable = irq_enable_merged;
    regs_report_write.fence_clear = report_fence_write ? written_ones : '0;
    regs_report_write.sched_period_write = write_valid && (word_addr == AddrSchedPeriod);
    regs_report_write.sched_period = sched_period_merged;
    regs_report_write.counter_clear = report_counter_write ? written_ones[3:0] : '0;
  end

  assign regs_report_memory_clear = report_error_write && written_ones[ERROR_MEMORY];
  assign regs_report_irq_memory = write_mask[IrqMemoryBit] ? write_data[IrqMemoryBit] :
      report_regs_irq_memory;
  assign regs_report_image_clear = report_error_write && written_ones[ERROR_IMAGE];
  assign regs_report_irq_image = write_mask[IrqImageBit] ? write_data[IrqImageBit] :
      report_regs_irq_image;
  assign regs_report_mbist_counter_clear = report_counter_write ? written_ones[6:4] : '0;

  // Fail entry copies and history indexes, one per master
  logic fifo_not_empty;
  logic fifo_clear;
  logic fail_lo_read;
  logic fail_hi_read;
  logic hist_index_write;
  fail_entry_t fifo_head;
  word_t fail_entry_hi_word;
  logic [HIST_INDEX_WIDTH-1:0] hist_index_read;

  assign fifo_head = cmp_regs_status.head;
  assign fifo_not_empty = (cmp_regs_status.count != '0);
  assign fifo_clear = (seq_regs_status.phase == PHASE_SEED);
  assign fail_lo_read = access_valid && !access_write && (word_addr == AddrFailEntryLo);
  assign fail_hi_read = access_valid && !access_write && (word_addr == AddrFailEntryHi);
  assign hist_index_write = write_valid && (word_addr == AddrHistIndex);

  wkl_regs_copies #(
      .HYBRID(HYBRID)
  ) u_copies (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .regs_copies_master        (access_master),
      .regs_copies_lo_read       (fail_lo_read),
      .regs_copies_hi_read       (fail_hi_read),
      .regs_copies_hist_write    (hist_index_write),
      .regs_copies_write_data    (write_data[HIST_INDEX_WIDTH-1:0]),
      .regs_copies_write_mask    (write_mask[HIST_INDEX_WIDTH-1:0]),
      .regs_copies_fifo_not_empty(fifo_not_empty),
      .regs_copies_head_pattern  (fifo_head.pattern),
      .regs_copies_fifo_clear    (fifo_clear),
      .regs_cmp_fifo_pop         (regs_cmp_fifo_pop),
      .copies_regs_hi_word       (fail_entry_hi_word),
      .regs_seq_hist_read        (regs_seq_hist_read),
      .regs_seq_hist_index       (regs_seq_hist_index),
      .regs_seq_hist_master      (regs_seq_hist_master),
      .copies_regs_hist_index    (hist_index_read)
  );

  // MBIST registers
  word_t mbist_read_data;

  wkl_regs_mbist u_mbist (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_mbist_access            (access_valid),
      .regs_mbist_write             (access_write),
      .regs_mbist_word_addr         (word_addr),
      .regs_mbist_write_data        (write_data),
      .regs_mbist_write_mask        (write_mask),
      .regs_mbist_config_lock       (config_lock),
      .mbist_regs_status            (mbist_regs_status),
      .seq_regs_mbist_result        (seq_regs_mbist_result),
      .report_regs_mbist_sched      (report_regs_mbist_sched),
      .report_regs_count_mbist      (report_regs_count_mbist),
      .report_regs_count_repair     (report_regs_count_repair),
      .report_regs_count_transient  (report_regs_count_transient),
      .mbist_regs_mapped            (mbist_mapped),
      .mbist_regs_writable          (mbist_writable),
      .mbist_regs_locked            (mbist_locked),
      .mbist_regs_refused           (mbist_refused),
      .mbist_regs_read_data         (mbist_read_data),
      .regs_mbist_cfg               (regs_mbist_cfg),
      .regs_mbist                   (regs_mbist),
      .regs_report_mbist_sched_write(regs_report_mbist_sched_write),
      .regs_report_mbist_sched      (regs_report_mbist_sched)
  );

  // Image registers
  word_t image_read_data;

  wkl_regs_image #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_image (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_image_access             (access_valid),
      .regs_image_write              (access_write),
      .regs_image_word_addr          (word_addr),
      .regs_image_write_data         (write_data),
      .regs_image_write_mask         (write_mask),
      .regs_image_config_lock        (config_lock),
      .fetch_regs_cause              (fetch_regs_cause),
      .fetch_regs_bad_addr           (fetch_regs_bad_addr),
      .fetch_regs_header_ok          (fetch_regs_header_ok),
      .fetch_regs_skip_periods       (fetch_regs_skip_periods),
      .fetch_regs_drain              (fetch_regs_drain),
      .fetch_regs_bus_reset          (fetch_regs_bus_reset),
      .report_regs_stored_sched      (report_regs_stored_sched),
      .image_regs_mapped             (image_mapped),
      .image_regs_writable           (image_writable),
      .image_regs_locked             (image_locked),
      .image_regs_read_data          (image_read_data),
      .image_regs_size_ok_next       (image_size_ok_next),
      .regs_image_cfg                (regs_image_cfg),
      .regs_report_stored_sched_write(regs_report_stored_sched_write),
      .regs_report_stored_sched      (regs_report_stored_sched)
  );

  // Read sources
  word_t status_word;
  word_t fail_entry_lo_word;
  word_t first_fail_word;
  word_t vote_fail_word;
  word_t signature_word;
  logic [1:0] hist_no_majority_index;
  word_t hist_no_majority_word;
  signature_t [NUM_CLUSTERS-1:0] cluster_signature;
  first_fail_t [NUM_CLUSTERS-1:0] first_fail_all;
  vote_fail_t [NUM_CLUSTERS-1:0] vote_fail_all;
  word_t [HIST_DEPTH/REG_DATA_WIDTH-1:0] hist_no_majority_all;
  first_fail_t first_fail_read;
  vote_fail_t vote_fail_read;

  assign status_word = {
    13'd0,
    seq_regs_stored_allowed,
    seq_regs_stored,
    mbist_regs_status.chain_busy,
    seq_regs_mbist,
    seq_regs_status.start_allowed,
    seq_regs_status.hist_unrecorded,
    cmp_regs_status.no_majority,
    cmp_regs_status.overflow,
    regs_seq_parity_error,
    !sync_pll_lock,
    sync_abort_pin,
    1'b0,
    seq_regs_status.result,
    seq_regs_status.phase,
    seq_regs_status.busy
  };

  assign fail_entry_lo_word = fifo_not_empty ? {
    fifo_not_empty,
    2'd0,
    fifo_head.no_majority,
    fifo_head.cluster,
    fifo_head.shift,
    fifo_head.mismatch
  } : '0;

  // The status arrays are copied out of their structs before the indexed select
  assign first_fail_all = cmp_regs_status.first_fail;
  assign vote_fail_all = cmp_regs_status.vote_fail;
  assign hist_no_majority_all = seq_regs_status.hist_no_majority;

  assign first_fail_read = first_fail_all[word_addr[CLUSTER_WIDTH-1:0]];
  assign first_fail_word = {
    first_fail_read.valid, 7'd0, first_fail_read.pattern, first_fail_read.shift
  };

  assign vote_fail_read = vote_fail_all[word_addr[CLUSTER_WIDTH-1:0]];
  assign vote_fail_word = {
    vote_fail_read.valid, (31 - INTERVAL_WIDTH)'(0), vote_fail_read.interval
  };

  // SIGNATURE16 sits at the one address above the fifteen below it
  assign cluster_signature = misr_regs_signature[NUM_CLUSTERS-1:0];
  assign signature_word = word_addr[4] ? misr_regs_signature[SHARED_PARTITION] :
      cluster_signature[word_addr[CLUSTER_WIDTH-1:0]];

  assign hist_no_majority_index = 2'(word_addr - AddrHistNoMajority0);
  assign hist_no_majority_word = hist_no_majority_all[hist_no_majority_index];

  // History data of the master served
  logic [HIST_WIDTH-1:0] hist_data;

  if (HYBRID) begin : g_hist_data_two
    assign hist_data = tap_served ? seq_regs_status.hist_data_tap : seq_regs_status.hist_data;
  end else begin : g_hist_data_one
    logic unused_hist_data_tap;

    assign hist_data = seq_regs_status.hist_data;
    assign unused_hist_data_tap = ^seq_regs_status.hist_data_tap;
  end

  // Read mux
  // Single registers decode the whole address, and the groups are ORed in under their
  // range selects.
  word_t read_data;
  word_t group_read_data;

  assign group_read_data = ({REG_DATA_WIDTH{in_hist_no_majority}} & hist_no_majority_word) |
      ({REG_DATA_WIDTH{in_first_fail}} & first_fail_word) |
      ({REG_DATA_WIDTH{in_vote_fail}} & vote_fail_word) |
      ({REG_DATA_WIDTH{in_signature}} & signature_word) |
      ({REG_DATA_WIDTH{in_mbist}} & mbist_read_data) |
      ({REG_DATA_WIDTH{in_image}} & image_read_data) |
      config_read_data;

  always_comb begin
    unique case (word_addr)
      AddrId: read_data = IdValue;
      AddrBuild: read_data = BuildValue;
      AddrStatus: read_data = status_word;
      AddrError:
      read_data = word_t'({report_regs_image, report_regs_memory, report_regs_status.errors});
      AddrIrqStatus: read_data = word_t'(report_regs_status.done);
      AddrIrqEnable:
      read_data = word_t'({
        report_regs_irq_image, report_regs_irq_memory, report_regs_status.irq_enable
      });
      AddrFence: read_data = word_t'(report_regs_status.fence);
      AddrSchedPeriod: read_data = report_regs_status.sched_period;
      AddrCountRun: read_data = report_regs_status.count_run;
      AddrCountFail: read_data = report_regs_status.count_fail;
      AddrCountAbort: read_data = report_regs_status.count_abort;
      AddrCountSkip: read_data = report_regs_status.count_skip;
      AddrProgress: read_data = {seq_regs_status.intervals_voted, seq_regs_status.load_pattern};
      AddrFailStatus: read_data = {cmp_regs_status.dropped, 9'd0, cmp_regs_status.count};
      AddrFailEntryLo: read_data = fail_entry_lo_word;
      AddrFailEntryHi: read_data = fail_entry_hi_word;
      AddrHistIndex: read_data = word_t'(hist_index_read);
      AddrHistDataLo: read_data = hist_data[MISR_WIDTH-1:0];
      AddrHistDataHi: read_data = hist_data[HIST_WIDTH-1:MISR_WIDTH];
      AddrHistStatus:
      read_data = {23'd0, seq_regs_status.hist_unrecorded, seq_regs_status.hist_count};
      AddrParityStatus: read_data = word_t'(parity_status);
      default: read_data = group_read_data;
    endcase
  end

  // Core status for the TAP's STATUS register, registered ahead of the crossing
  // The error classes are posted one edge after BUSY falls, so BUSY, PHASE and RESULT
  // take one flop more. A snapshot that shows BUSY low then holds the whole outcome.
  logic session_busy_q;
  phase_e session_phase_q;
  result_e session_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_busy_q   <= 1'b0;
      session_phase_q  <= PHASE_IDLE;
      session_result_q <= RESULT_NONE;
    end else begin
      session_busy_q   <= seq_regs_status.busy;
      session_phase_q  <= seq_regs_status.phase;
      session_result_q <= seq_regs_status.result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cdc_status       <= '0;
      regs_cdc_mbist_status <= '0;
    end else begin
      regs_cdc_status.start_allowed        <= seq_regs_status.start_allowed;
      regs_cdc_status.errors               <= report_regs_status.errors;
      regs_cdc_status.result               <= session_result_q;
      regs_cdc_status.phase                <= session_phase_q;
      regs_cdc_status.busy                 <= session_busy_q;
      regs_cdc_mbist_status.chain_busy     <= mbist_regs_status.chain_busy;
      regs_cdc_mbist_status.memory         <= report_regs_memory;
      regs_cdc_mbist_status.stored_allowed <= seq_regs_stored_allowed;
      regs_cdc_mbist_status.image          <= report_regs_image;
    end
  end

  // Responses
  always_comb begin
    regs_apb_rsp.ready = apb_served;
    regs_apb_rsp.rdata = access_write ? '0 : read_data;
    regs_apb_rsp.error = access_error;
    regs_tap_rsp.ready = tap_served;
    regs_tap_rsp.rdata = access_write ? '0 : read_data;
    regs_tap_rsp.error = access_error;
  end

endmodule
