// Configuration registers of the register file
//
// We hold the session settings, static masks, mask windows, seeds and goldens, and in the
// hybrid build the compressed configuration, all locked while a session runs. Seeds and
// goldens carry an even parity bit each, checked continuously, and the start permission
// of the configuration is registered from the values that the words take at each edge.

module wkl_regs_config
  import wkl_pkg::*;
#(
    parameter bit HYBRID = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           regs_config_write,
    input  logic                           regs_config_lock,
    input  logic [     REG_ADDR_WIDTH-3:0] regs_config_word_addr,
    input  logic [     REG_DATA_WIDTH-1:0] regs_config_write_data,
    input  logic [     REG_DATA_WIDTH-1:0] regs_config_write_mask,
    output logic                           config_regs_locked,
    output logic [     REG_DATA_WIDTH-1:0] config_regs_read_data,
    output logic [NUM_PROTECTED_WORDS-1:0] config_regs_parity_status,
    output cfg_t                           regs_cfg,
    output logic                           regs_seq_parity_error,
    output logic                           regs_seq_config_ok,
    output logic                           regs_seq_parity_ok,
    input  logic                           image_config_size_ok_next,
    output logic                           regs_seq_stored_ok,
    output logic                           regs_report_parity_rise
);

  localparam int unsigned WordAddrWidth = REG_ADDR_WIDTH - 2;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] word_t;

  // Word addresses of the register map
  localparam word_addr_t AddrPatterns = word_addr_t'(12'h020 >> 2);
  localparam word_addr_t AddrWatchdogLimit = word_addr_t'(12'h044 >> 2);
  localparam word_addr_t AddrErrInject = word_addr_t'(12'h094 >> 2);
  localparam word_addr_t AddrCompCfg = word_addr_t'(12'h0A0 >> 2);
  localparam word_addr_t AddrChanClusterEnable = word_addr_t'(12'h0A4 >> 2);
  localparam word_addr_t AddrSeed0Lo = word_addr_t'(12'h200 >> 2);
  localparam word_addr_t AddrGoldenShared = word_addr_t'(12'h244 >> 2);
  localparam word_addr_t AddrStaticMask0 = word_addr_t'(12'h300 >> 2);
  localparam word_addr_t AddrStaticMask3 = word_addr_t'(12'h30C >> 2);
  localparam word_addr_t AddrWindow0 = word_addr_t'(12'h340 >> 2);
  localparam word_addr_t AddrWindow15 = word_addr_t'(12'h37C >> 2);

  // Settings words from PATTERNS to WATCHDOG_LIMIT, in address order
  localparam int unsigned NumSettings = 10;
  localparam int unsigned SettingsIndexWidth = $clog2(NumSettings);
  localparam int unsigned SettingPatterns = 0;
  localparam int unsigned SettingShiftLength = 1;
  localparam int unsigned SettingClock = 2;
  localparam int unsigned SettingReseed = 3;
  localparam int unsigned SettingCompare = 4;
  localparam int unsigned SettingCapture = 5;
  localparam int unsigned SettingMacroBound = 6;
  localparam int unsigned SettingCheck = 7;
  localparam int unsigned SettingQuiesceTimeout = 8;
  localparam int unsigned SettingWatchdog = 9;

  localparam word_t [NumSettings-1:0] SettingsBits = {
    32'h000F_FFFF,  // WATCHDOG_LIMIT
    32'h000F_FFFF,  // QUIESCE_TIMEOUT
    32'h0000_0001,  // CHECK_CFG
    32'h0001_FFFF,  // MACRO_BOUND
    32'h0001_FFFF,  // CAPTURE_ENABLE
    32'h0000_FFFF,  // COMPARE_ENABLE
    32'h0000_00FF,  // RESEED_CFG
    32'h0000_331F,  // CLOCK_CFG
    32'h0000_00FF,  // SHIFT_LENGTH
    32'h0000_FFFF  // PATTERNS
  };

  localparam word_t [NumSettings-1:0] SettingsReset = {
    32'h0000_1000,  // WATCHDOG_LIMIT
    32'h0000_1000,  // QUIESCE_TIMEOUT
    32'h0000_0001,  // CHECK_CFG
    32'h0001_FFFF,  // MACRO_BOUND
    32'h0001_FFFF,  // CAPTURE_ENABLE
    32'h0000_FFFF,  // COMPARE_ENABLE
    32'h0000_0000,  // RESEED_CFG
    32'h0000_0208,  // CLOCK_CFG
    32'h0000_00FF,  // SHIFT_LENGTH
    32'h0000_0FFF  // PATTERNS
  };

  localparam int unsigned NumStaticMasks = 4;
  localparam word_t [NumStaticMasks-1:0] StaticMaskBits = {
    32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0FFF_FFFF, 32'hFFFF_FFFF
  };
  localparam int unsigned WindowBits = $bits(window_t);

  localparam logic [SETTLE_WIDTH-1:0] SettleMin = SETTLE_WIDTH'(SETTLE_MIN);
  localparam logic [SETTLE_WIDTH-1:0] SettleMax = SETTLE_WIDTH'(SETTLE_MAX);

  // Compressed configuration, hybrid build only
  localparam word_t CompCfgBits = 32'h0000_0F1F;
  localparam word_t CompCfgReset = 32'h0000_0400;
  localparam int unsigned CompCompressedBit = 0;
  localparam int unsigned CompIsoOffBit = 1;
  localparam int unsigned CompMaskEntriesLsb = 2;
  localparam int unsigned CompInitCyclesLsb = 8;
  localparam word_t ChanClusterEnableReset = 32'h0000_FFFF;
  localparam logic [MASK_ENTRIES_WIDTH-1:0] MaskEntriesMax = MASK_ENTRIES_WIDTH'(MASK_ENTRIES_MAX);
  localparam logic [INIT_CYCLES_WIDTH-1:0] InitCyclesMin = INIT_CYCLES_WIDTH'(INIT_CYCLES_MIN);

  // Compare rule
  // A majority needs three compared clusters, unless the golden check or a compressed
  // session stands in for the compare.
  localparam int unsigned ClusterCountWidth = $clog2(NUM_CLUSTERS + 1);
  localparam logic [ClusterCountWidth-1:0] MinCompareClusters = 3;

  function automatic logic compare_rule_met(logic [NUM_CLUSTERS-1:0] compare_enable,
                                            logic golden_enable, logic compressed);
    logic [ClusterCountWidth-1:0] count;
    count = '0;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      count += ClusterCountWidth'(compare_enable[cluster]);
    end
    return compressed || golden_enable || (count >= MinCompareClusters);
  endfunction

  localparam logic ConfigOkReset = compare_rule_met(
      SettingsReset[SettingCompare][NUM_CLUSTERS-1:0],
      SettingsReset[SettingCheck][0],
      CompCfgReset[CompCompressedBit]
  );

  word_addr_t word_addr;
  word_t write_data;
  word_t write_mask;
  logic write_valid;
  logic locked_write;

  assign word_addr = regs_config_word_addr;
  assign write_data = regs_config_write_data;
  assign write_mask = regs_config_write_mask;
  assign write_valid = regs_config_write;
  assign locked_write = write_valid && !regs_config_lock;

  // Register groups
  logic in_settings;
  logic in_protected;
  logic in_static_mask;
  logic in_window;
  logic in_hybrid_cfg;

  assign in_settings = (word_addr >= AddrPatterns) && (word_addr <= AddrWatchdogLimit);
  assign in_protected = (word_addr >= AddrSeed0Lo) && (word_addr <= AddrGoldenShared);
  assign in_static_mask = (word_addr >= AddrStaticMask0) && (word_addr <= AddrStaticMask3);
  assign in_window = (word_addr >= AddrWindow0) && (word_addr <= AddrWindow15);
  assign in_hybrid_cfg = HYBRID &&
      ((word_addr == AddrCompCfg) || (word_addr == AddrChanClusterEnable));

  // Every word here is locked during a session
  assign config_regs_locked = in_settings || in_protected || in_static_mask || in_window ||
      in_hybrid_cfg;

  // Settings
  word_t [NumSettings-1:0] settings_q;
  word_t [NumSettings-1:0] settings_next;
  logic  [NumSettings-1:0] settings_write;

  for (genvar index = 0; index < NumSettings; index++) begin : g_settings
    word_t merged;

    assign settings_write[index] = locked_write && (word_addr == AddrPatterns + word_addr_t'(index));
    assign merged = merge_bytes(settings_q[index], write_data, write_mask) & SettingsBits[index];

    if (index == SettingClock) begin : g_settle
      logic [SETTLE_WIDTH-1:0] settle_written;
      logic [SETTLE_WIDTH-1:0] settle_stored;

      // SETTLE is stored saturated to 1..20, so reads show the value in use
      assign settle_written = merged[SETTLE_WIDTH-1:0];
      assign settle_stored = (settle_written < SettleMin) ? SettleMin :
          (settle_written > SettleMax) ? SettleMax : settle_written;
      assign settings_next[index] = {merged[REG_DATA_WIDTH-1:SETTLE_WIDTH], settle_stored};
    end else begin : g_plain
      assign settings_next[index] = merged;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settings_q[index] <= SettingsReset[index];
      end else if (settings_write[index]) begin
        settings_q[index] <= settings_next[index];
      end
    end
  end

  // Static masks and mask windows
  word_t [NumStaticMasks-1:0] static_mask_q;
  window_t [NUM_WINDOWS-1:0] window_q;

  for (genvar index = 0; index < NumStaticMasks; index++) begin : g_static_mask
    logic mask_write;

    assign mask_write = locked_write && (word_addr == AddrStaticMask0 + word_addr_t'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        static_mask_q[index] <= '0;
      end else if (mask_write) begin
        static_mask_q[index] <= merge_bytes(static_mask_q[index], write_data, write_mask) &
            StaticMaskBits[index];
      end
    end
  end

  for (genvar index = 0; index < NUM_WINDOWS; index++) begin : g_window
    logic window_write;

    assign window_write = locked_write && (word_addr == AddrWindow0 + word_addr_t'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q[index] <= '0;
      end else if (window_write) begin
        window_q[index] <= (window_q[index] & ~write_mask[WindowBits-1:0]) |
            (write_data[WindowBits-1:0] & write_mask[WindowBits-1:0]);
      end
    end
  end

  // Seeds and golden signatures with parity
  // Word i is SEED(i/2) LO for even i and HI for odd i, then the two goldens.
  logic [PROTECTED_INDEX_WIDTH-1:0] protected_index;
  word_t [NUM_PROTECTED_WORDS-1:0] protected_word_q;
  logic [NUM_PROTECTED_WORDS-1:0] protected_parity_q;
  logic [NUM_PROTECTED_WORDS-1:0] parity_status;
  logic [NUM_PROTECTED_WORDS-1:0] parity_status_next;
  logic inject_write;
  logic inject_flip;
  logic [PROTECTED_INDEX_WIDTH-1:0] inject_index;

  assign protected_index = word_addr[PROTECTED_INDEX_WIDTH-1:0];

  // The write mask repeats each byte strobe over its byte
  assign inject_write = write_valid && (word_addr == AddrErrInject);
  assign inject_flip = write_data[REG_DATA_WIDTH-1] && write_mask[REG_DATA_WIDTH-1];
  assign inject_index = write_data[PROTECTED_INDEX_WIDTH-1:0] & {PROTECTED_INDEX_WIDTH{write_mask[0]}};

  for (genvar index = 0; index < NUM_PROTECTED_WORDS; index++) begin : g_protected
    logic  word_write;
    logic  parity_flip;
    word_t merged;

    assign word_write = locked_write && (word_addr == AddrSeed0Lo + word_addr_t'(index));
    assign parity_flip = inject_write && inject_flip && (inject_index == PROTECTED_INDEX_WIDTH'(index));
    assign merged = merge_bytes(protected_word_q[index], write_data, write_mask);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        protected_word_q[index] <= '0;
      end else if (word_write) begin
        protected_word_q[index] <= merged;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        protected_parity_q[index] <= 1'b0;
      end else if (word_write || parity_flip) begin
        protected_parity_q[index] <= word_write ? ^merged : !protected_parity_q[index];
      end
    end

    // Continuous check
    assign parity_status[index] = ^{protected_word_q[index], protected_parity_q[index]};

    // Status after this edge: a write stores matching parity and a flip inverts it
    assign parity_status_next[index] = !word_write && (parity_flip ^ parity_status[index]);
  end

  assign regs_seq_parity_error = |parity_status;

  // A bit that rises sets ERROR.PARITY in any phase. A standing error that software has
  // cleared from ERROR stays cleared until a bit rises again.
  logic [NUM_PROTECTED_WORDS-1:0] parity_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_status_q <= '0;
    end else begin
      parity_status_q <= parity_status;
    end
  end

  assign regs_report_parity_rise = |(parity_status & ~parity_status_q);

  // Compressed configuration
  word_t comp_cfg;
  word_t chan_cluster_enable;
  logic  compressed_next;
  logic  iso_off_next;

  if (HYBRID) begin : g_comp_cfg
    logic comp_cfg_write;
    logic chan_enable_write;
    word_t comp_cfg_merged;
    logic [MASK_ENTRIES_WIDTH-1:0] mask_entries_written;
    logic [INIT_CYCLES_WIDTH-1:0] init_cycles_written;
    word_t comp_cfg_next;
    word_t comp_cfg_q;
    word_t chan_cluster_enable_q;

    assign comp_cfg_write = locked_write && (word_addr == AddrCompCfg);
    assign chan_enable_write = locked_write && (word_addr == AddrChanClusterEnable);
    assign comp_cfg_merged = merge_bytes(comp_cfg_q, write_data, write_mask) & CompCfgBits;

    // MASK_ENTRIES is stored saturated to 4 and INIT_CYCLES to 4..15
    assign mask_entries_written = comp_cfg_merged[CompMaskEntriesLsb+:MASK_ENTRIES_WIDTH];
    assign init_cycles_written = comp_cfg_merged[CompInitCyclesLsb+:INIT_CYCLES_WIDTH];

    always_comb begin
      comp_cfg_next = comp_cfg_merged;
      comp_cfg_next[CompMaskEntriesLsb+:MASK_ENTRIES_WIDTH] =
          (mask_entries_written > MaskEntriesMax) ? MaskEntriesMax : mask_entries_written;
      comp_cfg_next[CompInitCyclesLsb+:INIT_CYCLES_WIDTH] =
          (init_cycles_written < InitCyclesMin) ? InitCyclesMin : init_cycles_written;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        comp_cfg_q <= CompCfgReset;
      end else if (comp_cfg_write) begin
        comp_cfg_q <= comp_cfg_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chan_cluster_enable_q <= ChanClusterEnableReset;
      end else if (chan_enable_write) begin
        chan_cluster_enable_q <= merge_bytes(chan_cluster_enable_q, write_data, write_mask) &
            ChanClusterEnableReset;
      end
    end

    assign comp_cfg = comp_cfg_q;
    assign chan_cluster_enable = chan_cluster_enable_q;
    assign compressed_next = comp_cfg_write ? comp_cfg_next[CompCompressedBit] :
        comp_cfg_q[CompCompressedBit];
    assign iso_off_next = comp_cfg_write ? comp_cfg_next[CompIsoOffBit] : comp_cfg_q[CompIsoOffBit];
  end else begin : g_no_comp_cfg
    assign comp_cfg = CompCfgReset;
    assign chan_cluster_enable = ChanClusterEnableReset;
    assign compressed_next = CompCfgReset[CompCompressedBit];
    assign iso_off_next = CompCfgReset[CompIsoOffBit];
  end

  // Start permission of the configuration
  // The parity check and the compare rule are registered from the values the words take
  // at this edge, so the start permission leaves a flop and still sees a write of the
  // cycle before. Only an upset of a stored word reaches it a cycle late. For a protected
  // word the parity abort level stops a session started in that cycle.
  logic [NUM_CLUSTERS-1:0] compare_enable_next;
  logic golden_enable_next;
  logic config_ok_next;
  logic config_ok_q;

  assign compare_enable_next = settings_write[SettingCompare] ?
      settings_next[SettingCompare][NUM_CLUSTERS-1:0] :
      settings_q[SettingCompare][NUM_CLUSTERS-1:0];
  assign golden_enable_next = settings_write[SettingCheck] ? settings_next[SettingCheck][0] :
      settings_q[SettingCheck][0];
  assign config_ok_next = !(|parity_status_next) && compare_rule_met(
      compare_enable_next, golden_enable_next, compressed_next
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_ok_q <= ConfigOkReset;
    end else begin
      config_ok_q <= config_ok_next;
    end
  end

  assign regs_seq_config_ok = config_ok_q;

  // Kept apart from config_ok_q because an MBIST start skips the compare rule
  logic parity_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_ok_q <= 1'b1;
    end else begin
      parity_ok_q <= !(|parity_status_next);
    end
  end

  assign regs_seq_parity_ok = parity_ok_q;

  // A stored-pattern start takes the compare rule whatever COMPRESSED holds, and also
  // needs a window that fits the header and isolation left on
  localparam logic StoredOkReset = 1'b0;

  logic stored_ok_next;
  logic stored_ok_q;

  assign stored_ok_next = !(|parity_status_next) && image_config_size_ok_next && !iso_off_next &&
      compare_rule_met(
      compare_enable_next, golden_enable_next, 1'b0
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_ok_q <= StoredOkReset;
    end else begin
      stored_ok_q <= stored_ok_next;
    end
  end

  assign regs_seq_stored_ok = stored_ok_q;

  // Configuration out
  always_comb begin
    regs_cfg.patterns_m1         = settings_q[SettingPatterns][PATTERN_WIDTH-1:0];
    regs_cfg.shift_length_m1     = settings_q[SettingShiftLength][SHIFT_WIDTH-1:0];
    regs_cfg.settle              = settings_q[SettingClock][SETTLE_WIDTH-1:0];
    regs_cfg.single_pulse        = settings_q[SettingClock][8];
    regs_cfg.pe_force_capture    = settings_q[SettingClock][9];
    regs_cfg.low_toggle          = low_toggle_e'(settings_q[SettingClock][13:12]);
    regs_cfg.reseed_interval     = settings_q[SettingReseed][RESEED_WIDTH-1:0];
    regs_cfg.compare_enable      = settings_q[SettingCompare][NUM_CLUSTERS-1:0];
    regs_cfg.capture_enable      = settings_q[SettingCapture][NUM_PARTITIONS-1:0];
    regs_cfg.macro_bound         = settings_q[SettingMacroBound][NUM_PARTITIONS-1:0];
    regs_cfg.golden_enable       = settings_q[SettingCheck][0];
    regs_cfg.quiesce_timeout     = settings_q[SettingQuiesceTimeout][TIMER_WIDTH-1:0];
    regs_cfg.watchdog_limit      = settings_q[SettingWatchdog][TIMER_WIDTH-1:0];
    regs_cfg.static_mask_cluster = {static_mask_q[1][CLUSTER_CHAINS-33:0], static_mask_q[0]};
    regs_cfg.static_mask_shared  = {static_mask_q[3], static_mask_q[2]};
    regs_cfg.windows             = window_q;
    regs_cfg.seeds               = protected_word_q[2*NUM_SEEDS-1:0];
    regs_cfg.golden_cluster      = protected_word_q[NUM_PROTECTED_WORDS-2];
    regs_cfg.golden_shared       = protected_word_q[NUM_PROTECTED_WORDS-1];
    regs_cfg.compressed          = comp_cfg[CompCompressedBit];
    regs_cfg.iso_off             = comp_cfg[CompIsoOffBit];
    regs_cfg.mask_entries        = comp_cfg[CompMaskEntriesLsb+:MASK_ENTRIES_WIDTH];
    regs_cfg.init_cycles         = comp_cfg[CompInitCyclesLsb+:INIT_CYCLES_WIDTH];
    regs_cfg.chan_cluster_enable = chan_cluster_enable[NUM_CLUSTERS-1:0];
  end

  // Read data
  // The selects index arrays padded with zero words up to a power of two, so no index
  // falls outside them.
  localparam int unsigned SettingsSlots = 2 ** SettingsIndexWidth;
  localparam int unsigned ProtectedSlots = 2 ** PROTECTED_INDEX_WIDTH;

  logic [SettingsIndexWidth-1:0] settings_index;
  word_t [SettingsSlots-1:0] settings_padded;
  word_t [ProtectedSlots-1:0] protected_padded;
  word_t settings_word;
  word_t protected_word;
  word_t hybrid_word;

  assign settings_index = SettingsIndexWidth'(word_addr - AddrPatterns);
  assign settings_padded = {{(SettingsSlots - NumSettings) {word_t'(0)}}, settings_q};
  assign protected_padded = {
    {(ProtectedSlots - NUM_PROTECTED_WORDS) {word_t'(0)}}, protected_word_q
  };
  assign settings_word = settings_padded[settings_index];
  assign protected_word = protected_padded[protected_index];
  assign hybrid_word = word_addr[0] ? chan_cluster_enable : comp_cfg;

  assign config_regs_read_data = ({REG_DATA_WIDTH{in_settings}} & settings_word) |
      ({REG_DATA_WIDTH{in_protected}} & protected_word) |
      ({REG_DATA_WIDTH{in_static_mask}} & static_mask_q[word_addr[1:0]]) |
      ({REG_DATA_WIDTH{in_window}} & word_t'(window_q[word_addr[3:0]])) |
      ({REG_DATA_WIDTH{in_hybrid_cfg}} & hybrid_word);

  assign config_regs_parity_status = parity_status;

endmodule
