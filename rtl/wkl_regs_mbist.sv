// Memory BIST registers of the register file
//
// We hold the MBIST configuration and the repair-chain selection, turn register
// accesses into the controller's FIFO pops and chain operations, and read the
// controller's and the reporting unit's MBIST state. The configuration words are
// locked with the other locked registers, and a chain write is refused while a chain
// operation or a session runs and in the cycle a session starts.

module wkl_regs_mbist
  import wkl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  regs_mbist_access,
    input  logic                                  regs_mbist_write,
    input  logic          [   REG_ADDR_WIDTH-3:0] regs_mbist_word_addr,
    input  logic          [   REG_DATA_WIDTH-1:0] regs_mbist_write_data,
    input  logic          [   REG_DATA_WIDTH-1:0] regs_mbist_write_mask,
    input  logic                                  regs_mbist_config_lock,
    input  mbist_status_t                         mbist_regs_status,
    input  mbist_result_e                         seq_regs_mbist_result,
    input  logic          [MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched,
    input  logic          [    COUNTER_WIDTH-1:0] report_regs_count_mbist,
    input  logic          [    COUNTER_WIDTH-1:0] report_regs_count_repair,
    input  logic          [    COUNTER_WIDTH-1:0] report_regs_count_transient,
    output logic                                  mbist_regs_mapped,
    output logic                                  mbist_regs_writable,
    output logic                                  mbist_regs_locked,
    output logic                                  mbist_regs_refused,
    output logic          [   REG_DATA_WIDTH-1:0] mbist_regs_read_data,
    output mbist_cfg_t                            regs_mbist_cfg,
    output regs_mbist_t                           regs_mbist,
    output logic                                  regs_report_mbist_sched_write,
    output logic          [MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched
);

  localparam int unsigned WordAddrWidth = REG_ADDR_WIDTH - 2;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] word_t;

  function automatic word_addr_t word_at(logic [REG_ADDR_WIDTH-1:0] offset);
    return word_addr_t'(offset >> 2);
  endfunction

  localparam word_addr_t AddrFailMap0 = word_at(12'h400);
  localparam word_addr_t AddrFailMap16 = word_at(12'h440);
  localparam word_addr_t AddrMemFailStatus = word_at(12'h444);
  localparam word_addr_t AddrMemFailEntry = word_at(12'h448);
  localparam word_addr_t AddrMbistStatus = word_at(12'h44C);
  localparam word_addr_t AddrMbistCfg = word_at(12'h450);
  localparam word_addr_t AddrMbistSched = word_at(12'h454);
  localparam word_addr_t AddrMbistDepth = word_at(12'h458);
  localparam word_addr_t AddrMbistPosClu = word_at(12'h45C);
  localparam word_addr_t AddrMbistPosShr = word_at(12'h460);
  localparam word_addr_t AddrMarchLength = word_at(12'h464);
  localparam word_addr_t AddrPauseLength = word_at(12'h468);
  localparam word_addr_t AddrMarchElem0 = word_at(12'h470);
  localparam word_addr_t AddrMarchElem7 = word_at(12'h48C);
  localparam word_addr_t AddrCountMbist = word_at(12'h490);
  localparam word_addr_t AddrCountRepair = word_at(12'h494);
  localparam word_addr_t AddrCountTransient = word_at(12'h498);
  localparam word_addr_t AddrChainSelect = word_at(12'h4A0);
  localparam word_addr_t AddrChainCtrl = word_at(12'h4A4);
  localparam word_addr_t AddrChainData = word_at(12'h4A8);

  // Locked configuration words from MBIST_CFG to PAUSE_LENGTH, in address order, with
  // the gap of MBIST_SCHED left out
  localparam int unsigned NumSettings = 6;
  localparam int unsigned SettingCfg = 0;
  localparam int unsigned SettingDepth = 1;
  localparam int unsigned SettingPosClu = 2;
  localparam int unsigned SettingPosShr = 3;
  localparam int unsigned SettingMarchLength = 4;
  localparam int unsigned SettingPauseLength = 5;

  localparam word_t [NumSettings-1:0] SettingsBits = {
    32'h000F_FFFF,  // PAUSE_LENGTH
    32'h0000_000F,  // MARCH_LENGTH
    32'hFFFF_FFFF,  // MBIST_POS_SHR
    32'hFFFF_FFFF,  // MBIST_POS_CLU
    32'h0FFF_0FFF,  // MBIST_DEPTH
    32'h0000_00F3  // MBIST_CFG
  };

  localparam word_t [NumSettings-1:0] SettingsReset = {
    32'h0000_0000,  // PAUSE_LENGTH
    32'(MARCH_C_MINUS_LENGTH),  // MARCH_LENGTH
    32'hFFFF_FFFF,  // MBIST_POS_SHR
    32'hFFFF_FFFF,  // MBIST_POS_CLU
    32'h0FFF_0FFF,  // MBIST_DEPTH
    32'h0000_0011  // MBIST_CFG
  };

  localparam word_addr_t [NumSettings-1:0] SettingsAddr = {
    AddrPauseLength, AddrMarchLength, AddrMbistPosShr, AddrMbistPosClu, AddrMbistDepth, AddrMbistCfg
  };

  localparam int unsigned ElementBits = $bits(march_element_t);
  localparam word_t ElementMask = 32'h000F_FF1F;
  localparam int unsigned OpCountWidth = MARCH_OP_COUNT_WIDTH;
  localparam logic [OpCountWidth-1:0] OpCountMax = OpCountWidth'(MARCH_OPS);
  localparam logic [MARCH_LENGTH_WIDTH-1:0] MarchLengthMax = MARCH_LENGTH_WIDTH'(MARCH_ELEMENTS);
  localparam int unsigned ChainSelectWidth = PARTITION_WIDTH;

  word_addr_t word_addr;
  word_t write_data;
  word_t write_mask;
  logic write_valid;
  logic locked_write;

  assign word_addr = regs_mbist_word_addr;
  assign write_data = regs_mbist_write_data;
  assign write_mask = regs_mbist_write_mask;
  assign write_valid = regs_mbist_access && regs_mbist_write;
  assign locked_write = write_valid && !regs_mbist_config_lock;

  // Groups and decode
  logic in_fail_map;
  logic in_settings;
  logic in_march;
  logic chain_busy;

  assign in_fail_map = (word_addr >= AddrFailMap0) && (word_addr <= AddrFailMap16);
  assign in_march = (word_addr >= AddrMarchElem0) && (word_addr <= AddrMarchElem7);
  assign in_settings = (word_addr >= AddrMbistCfg) && (word_addr <= AddrPauseLength) &&
      (word_addr != AddrMbistSched);
  assign chain_busy = mbist_regs_status.chain_busy;

  always_comb begin
    mbist_regs_mapped   = 1'b1;
    mbist_regs_writable = 1'b0;
    mbist_regs_locked   = in_settings || in_march;
    unique case (word_addr)
      AddrMemFailStatus, AddrMemFailEntry, AddrMbistStatus, AddrCountMbist, AddrCountRepair,
          AddrCountTransient: begin
      end
      AddrMbistSched, AddrChainSelect, AddrChainCtrl, AddrChainData: begin
        mbist_regs_writable = 1'b1;
      end
      default: begin
        mbist_regs_writable = mbist_regs_locked;
        mbist_regs_mapped   = mbist_regs_locked || in_fail_map;
      end
    endcase
  end

  // Chain writes
  // A chain operation in flight, a session or a scheduler start in this cycle refuses a
  // CHAIN_CTRL or CHAIN_DATA write, and CHAIN_SELECT only waits for the chain.
  logic chain_ctrl_write;
  logic chain_data_write;
  logic chain_select_write;
  logic capture_bit;
  logic update_bit;
  logic chain_write_refused;

  assign capture_bit = write_data[0] && write_mask[0];
  assign update_bit = write_data[1] && write_mask[1];
  assign chain_ctrl_write = write_valid && (word_addr == AddrChainCtrl);
  assign chain_data_write = write_valid && (word_addr == AddrChainData);
  assign chain_select_write = write_valid && (word_addr == AddrChainSelect);
  assign chain_write_refused = chain_busy || regs_mbist_config_lock;

  assign mbist_regs_refused = (chain_select_write && chain_busy) ||
      (chain_ctrl_write && (chain_write_refused || (capture_bit && update_bit))) ||
      (chain_data_write && chain_write_refused);

  logic [ChainSelectWidth-1:0] chain_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_select_q <= '0;
    end else if (chain_select_write && !chain_busy) begin
      chain_select_q <= (chain_select_q & ~write_mask[ChainSelectWidth-1:0]) |
          (write_data[ChainSelectWidth-1:0] & write_mask[ChainSelectWidth-1:0]);
    end
  end

  // Settings
  word_t [NumSettings-1:0] settings_q;

  for (genvar index = 0; index < NumSettings; index++) begin : g_settings
    logic  setting_write;
    word_t merged;
    word_t stored;

    assign setting_write = locked_write && (word_addr == SettingsAddr[index]);
    assign merged = merge_bytes(settings_q[index], write_data, write_mask) & SettingsBits[index];

    if (index == SettingMarchLength) begin : g_length
      logic [MARCH_LENGTH_WIDTH-1:0] length_written;
      logic [MARCH_LENGTH_WIDTH-1:0] length_stored;

      // MARCH_LENGTH is stored saturated to 1..8
      assign length_written = merged[MARCH_LENGTH_WIDTH-1:0];
      assign length_stored = (length_written == '0) ? MARCH_LENGTH_WIDTH'(1) :
          (length_written > MarchLengthMax) ? MarchLengthMax : length_written;
      assign stored = {merged[REG_DATA_WIDTH-1:MARCH_LENGTH_WIDTH], length_stored};
    end else begin : g_plain
      assign stored = merged;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settings_q[index] <= SettingsReset[index];
      end else if (setting_write) begin
        settings_q[index] <= stored;
      end
    end
  end

  // March table
  march_element_t [MARCH_ELEMENTS-1:0] march_q;

  for (genvar element = 0; element < MARCH_ELEMENTS; element++) begin : g_march
    logic element_write;
    word_t merged;
    march_element_t written;

    assign element_write = locked_write && (word_addr == AddrMarchElem0 + word_addr_t'(element));
    assign merged = merge_bytes(word_t'(march_q[element]), write_data, write_mask) & ElementMask;

    logic unused_merged;

    assign unused_merged = ^merged[REG_DATA_WIDTH-1:ElementBits];

    // OPS is stored saturated to 1..6
    always_comb begin
      written = march_element_t'(merged[ElementBits-1:0]);
      if (written.op_count == '0) begin
        written.op_count = OpCountWidth'(1);
      end else if (written.op_count > OpCountMax) begin
        written.op_count = OpCountMax;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        march_q[element] <= MARCH_C_MINUS[element];
      end else if (element_write) begin
        march_q[element] <= written;
      end
    end
  end

  // Configuration out
  always_comb begin
    regs_mbist_cfg.repair_enable     = settings_q[SettingCfg][0];
    regs_mbist_cfg.fresh             = settings_q[SettingCfg][1];
    regs_mbist_cfg.backgrounds       = settings_q[SettingCfg][7:4];
    regs_mbist_cfg.depth_cluster_m1  = settings_q[SettingDepth][MBIST_ADDR_WIDTH-1:0];
    regs_mbist_cfg.depth_shared_m1   = settings_q[SettingDepth][16+:MBIST_ADDR_WIDTH];
    regs_mbist_cfg.positions_cluster = settings_q[SettingPosClu];
    regs_mbist_cfg.positions_shared  = settings_q[SettingPosShr];
    regs_mbist_cfg.march_length      = settings_q[SettingMarchLength][MARCH_LENGTH_WIDTH-1:0];
    regs_mbist_cfg.pause_length      = settings_q[SettingPauseLength][PAUSE_WIDTH-1:0];
    regs_mbist_cfg.march             = march_q;
  end

  // Controller requests
  // Bytes of CHAIN_DATA with a clear strobe shift in 0.
  logic fifo_not_empty;

  assign fifo_not_empty = (mbist_regs_status.fifo_count != '0);

  // The lock follows the scheduler's attempt late in the cycle, so it is applied at the
  // last gate of each chain command rather than through the refusal above.
  logic chain_capture_open;
  logic chain_update_open;
  logic chain_shift_open;

  assign chain_capture_open = chain_ctrl_write && !chain_busy && capture_bit && !update_bit;
  assign chain_update_open = chain_ctrl_write && !chain_busy && update_bit && !capture_bit;
  assign chain_shift_open = chain_data_write && !chain_busy;

  always_comb begin
    regs_mbist = '0;
    regs_mbist.fifo_pop        = regs_mbist_access && !regs_mbist_write &&
        (word_addr == AddrMemFailEntry) && fifo_not_empty;
    regs_mbist.chain_capture = chain_capture_open && !regs_mbist_config_lock;
    regs_mbist.chain_update = chain_update_open && !regs_mbist_config_lock;
    regs_mbist.chain_shift = chain_shift_open && !regs_mbist_config_lock;
    regs_mbist.chain_partition = chain_select_q;
    regs_mbist.chain_data = write_data & write_mask;
  end

  // MBIST_SCHED is kept by the scheduler
  assign regs_report_mbist_sched_write = write_valid && (word_addr == AddrMbistSched);
  assign regs_report_mbist_sched = (report_regs_mbist_sched & ~write_mask[MBIST_SCHED_WIDTH-1:0]) |
      (write_data[MBIST_SCHED_WIDTH-1:0] & write_mask[MBIST_SCHED_WIDTH-1:0]);

  // Read mux
  position_mask_t [NUM_PARTITIONS-1:0] fail_map;
  localparam int unsigned FailMapSlots = 2 ** PARTITION_WIDTH;
  position_mask_t [FailMapSlots-1:0] fail_map_padded;
  logic [PARTITION_WIDTH-1:0] fail_map_index;
  logic [MARCH_ELEMENT_INDEX_WIDTH-1:0] march_index;
  word_t fail_entry_word;
  word_t read_word;

  assign fail_map = mbist_regs_status.fail_map;
  assign fail_map_padded = {{(FailMapSlots - NUM_PARTITIONS) {position_mask_t'(0)}}, fail_map};
  assign fail_map_index = PARTITION_WIDTH'(word_addr - AddrFailMap0);
  assign march_index = MARCH_ELEMENT_INDEX_WIDTH'(word_addr - AddrMarchElem0);
  assign fail_entry_word = fifo_not_empty ? {1'b1, mbist_regs_status.fifo_head} : '0;

  always_comb begin
    unique case (word_addr)
      AddrMemFailStatus:
      read_word = {mbist_regs_status.fifo_dropped, 9'd0, mbist_regs_status.fifo_count};
      AddrMemFailEntry: read_word = fail_entry_word;
      AddrMbistStatus: read_word = {28'd0, mbist_regs_status.pass2, seq_regs_mbist_result};
      AddrMbistSched: read_word = word_t'(report_regs_mbist_sched);
      AddrCountMbist: read_word = report_regs_count_mbist;
      AddrCountRepair: read_word = report_regs_count_repair;
      AddrCountTransient: read_word = report_regs_count_transient;
      AddrChainSelect: read_word = word_t'(chain_select_q);
      AddrChainData: read_word = mbist_regs_status.chain_data;
      default: begin
        read_word = '0;
        if (in_fail_map) begin
          read_word = fail_map_padded[fail_map_index];
        end else if (in_march) begin
          read_word = word_t'(march_q[march_index]);
        end else if (in_settings) begin
          for (int index = 0; index < NumSettings; index++) begin
            if (word_addr == SettingsAddr[index]) begin
              read_word = settings_q[index];
            end
          end
        end
      end
    endcase
  end

  assign mbist_regs_read_data = read_word;

endmodule
