// Wakatipu-LBIST shared widths, structs and enums

package wkl_pkg;

  // Partitions and chains
  localparam int unsigned NUM_CLUSTERS = 16;
  localparam int unsigned NUM_PARTITIONS = 17;
  localparam int unsigned SHARED_PARTITION = 16;
  localparam int unsigned CLUSTER_CHAINS = 60;
  localparam int unsigned SHARED_CHAINS = 64;
  localparam int unsigned NUM_CHAINS = NUM_CLUSTERS * CLUSTER_CHAINS + SHARED_CHAINS;
  localparam int unsigned SHARED_CHAIN_BASE = NUM_CLUSTERS * CLUSTER_CHAINS;
  localparam int unsigned MAX_CHAIN_LENGTH = 256;

  // Counters and datapath widths
  localparam int unsigned SHIFT_WIDTH = 8;
  localparam int unsigned PATTERN_WIDTH = 16;
  localparam int unsigned INTERVAL_PATTERNS = 64;
  localparam int unsigned INTERVAL_WIDTH = PATTERN_WIDTH - $clog2(INTERVAL_PATTERNS);
  localparam int unsigned CLUSTER_WIDTH = $clog2(NUM_CLUSTERS);
  localparam int unsigned COMPACT_WIDTH = 16;
  localparam int unsigned MISR_WIDTH = 32;
  localparam int unsigned PRPG_WIDTH = 64;
  localparam int unsigned NUM_SEEDS = 8;
  localparam int unsigned SEED_INDEX_WIDTH = $clog2(NUM_SEEDS);
  localparam int unsigned RESEED_WIDTH = 8;
  localparam int unsigned NUM_WINDOWS = 16;
  localparam int unsigned FAIL_FIFO_DEPTH = 64;
  localparam int unsigned FAIL_COUNT_WIDTH = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int unsigned DROP_COUNT_WIDTH = 16;
  localparam int unsigned HIST_DEPTH = 128;
  localparam int unsigned HIST_INDEX_WIDTH = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_WIDTH = 2 * MISR_WIDTH;
  localparam int unsigned HIST_COUNT_WIDTH = $clog2(HIST_DEPTH + 1);
  localparam int unsigned VOTED_COUNT_WIDTH = 16;  // PROGRESS[31:16]
  localparam int unsigned TIMER_WIDTH = 20;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned NUM_ERROR_CLASSES = 4;
  localparam int unsigned NUM_PROTECTED_WORDS = 18;
  localparam int unsigned PROTECTED_INDEX_WIDTH = 5;

  // Clocking and restore timing
  localparam int unsigned SHIFT_PERIOD = 4;
  localparam int unsigned SETTLE_WIDTH = 5;
  localparam int unsigned SETTLE_MIN = 1;
  localparam int unsigned SETTLE_MAX = 20;
  localparam int unsigned SETTLE_DEFAULT = 8;
  localparam int unsigned RESET_HOLD_CYCLES = 8;
  localparam int unsigned RESET_STAGGER_CYCLES = 4;
  localparam int unsigned ACK_RELEASE_CYCLES = 16;
  localparam int unsigned ABORT_BOUND_CYCLES = 192;

  // Hybrid build: tester channels and compressed sessions
  localparam int unsigned NUM_CHANNELS = 16;
  localparam logic [NUM_CHANNELS-1:0] CHANNEL_START_WORD = 16'hC3A5;
  localparam int unsigned INIT_CYCLES_WIDTH = 4;
  localparam int unsigned INIT_CYCLES_MIN = 4;
  localparam int unsigned INIT_CYCLES_DEFAULT = 4;
  localparam int unsigned MASK_ENTRIES_MAX = 4;
  localparam int unsigned MASK_ENTRIES_WIDTH = 3;

  // Hybrid build: TAP
  localparam int unsigned TAP_IR_WIDTH = 4;
  localparam logic [TAP_IR_WIDTH-1:0] TAP_IR_CAPTURE = 4'b0001;
  localparam logic [TAP_IR_WIDTH-1:0] TAP_IR_IDCODE = 4'b0001;
  localparam logic [TAP_IR_WIDTH-1:0] TAP_IR_REG_ACCESS = 4'b1000;
  localparam logic [TAP_IR_WIDTH-1:0] TAP_IR_STATUS = 4'b1001;
  localparam logic [TAP_IR_WIDTH-1:0] TAP_IR_BYPASS = 4'b1111;
  localparam int unsigned TAP_IDCODE_WIDTH = 32;
  localparam logic [TAP_IDCODE_WIDTH-1:0] TAP_IDCODE_DEFAULT = 32'h1574_B001;
  localparam int unsigned TAP_REG_ACCESS_WIDTH = 46;
  localparam int unsigned TAP_STATUS_WIDTH = 32;

  // Register bus
  localparam int unsigned REG_ADDR_WIDTH = 12;
  localparam int unsigned REG_DATA_WIDTH = 32;
  localparam int unsigned REG_STRB_WIDTH = REG_DATA_WIDTH / 8;

  typedef logic [SHIFT_WIDTH-1:0] shift_t;
  typedef logic [PATTERN_WIDTH-1:0] pattern_t;
  typedef logic [INTERVAL_WIDTH-1:0] interval_t;
  typedef logic [CLUSTER_WIDTH-1:0] cluster_t;
  typedef logic [COMPACT_WIDTH-1:0] compact_t;
  typedef logic [MISR_WIDTH-1:0] signature_t;
  typedef logic [PRPG_WIDTH-1:0] prpg_t;
  typedef logic [NUM_CLUSTERS-1:0] cluster_mask_t;
  typedef logic [NUM_PARTITIONS-1:0] partition_mask_t;
  typedef logic [CLUSTER_CHAINS-1:0] cluster_chains_t;
  typedef logic [SHARED_CHAINS-1:0] shared_chains_t;

  // Session phases, as read in STATUS.PHASE
  typedef enum logic [3:0] {
    PHASE_IDLE    = 4'd0,
    PHASE_QUIESCE = 4'd1,
    PHASE_HOLD    = 4'd2,
    PHASE_SWITCH  = 4'd3,
    PHASE_SEED    = 4'd4,
    PHASE_SHIFT   = 4'd5,
    PHASE_CAPTURE = 4'd6,
    PHASE_CHECK   = 4'd7,
    PHASE_RESTORE = 4'd8,
    PHASE_RELEASE = 4'd9,
    PHASE_SYNC    = 4'd10,
    PHASE_MARCH   = 4'd11,
    PHASE_COLLECT = 4'd12,
    PHASE_COMMIT  = 4'd13,
    PHASE_HEADER  = 4'd14,
    PHASE_FILL    = 4'd15
  } phase_e;

  typedef enum logic [1:0] {
    RESULT_NONE    = 2'd0,
    RESULT_PASS    = 2'd1,
    RESULT_FAIL    = 2'd2,
    RESULT_ABORTED = 2'd3
  } result_e;

  typedef enum logic [1:0] {
    TOGGLE_OFF     = 2'd0,
    TOGGLE_HALF    = 2'd1,
    TOGGLE_QUARTER = 2'd2,
    TOGGLE_EIGHTH  = 2'd3
  } low_toggle_e;

  // Error classes, bit positions in ERROR and lbist_soc_alarm
  localparam int unsigned ERROR_SIGNATURE = 0;
  localparam int unsigned ERROR_PARITY = 1;
  localparam int unsigned ERROR_WATCHDOG = 2;
  localparam int unsigned ERROR_ABORT = 3;
  typedef logic [NUM_ERROR_CLASSES-1:0] error_t;

  // Mask window entry, laid out as register WINDOWn[23:0]
  typedef struct packed {
    shift_t     last;
    shift_t     first;
    logic [5:0] chain;
    logic       shared_class;
    logic       valid;
  } window_t;

  // Session configuration, held by the register file and locked during a session
  typedef struct packed {
    pattern_t                      patterns_m1;
    shift_t                        shift_length_m1;
    logic [SETTLE_WIDTH-1:0]       settle;
    logic                          single_pulse;
    logic                          pe_force_capture;
    low_toggle_e                   low_toggle;
    logic [RESEED_WIDTH-1:0]       reseed_interval;
    cluster_mask_t                 compare_enable;
    partition_mask_t               capture_enable;
    partition_mask_t               macro_bound;
    logic                          golden_enable;
    logic [TIMER_WIDTH-1:0]        quiesce_timeout;
    logic [TIMER_WIDTH-1:0]        watchdog_limit;
    cluster_chains_t               static_mask_cluster;
    shared_chains_t                static_mask_shared;
    window_t [NUM_WINDOWS-1:0]     windows;
    prpg_t [NUM_SEEDS-1:0]         seeds;
    signature_t                    golden_cluster;
    signature_t                    golden_shared;
    // Hybrid build only, 0 and reset values in the in-system build
    logic                          compressed;
    logic                          iso_off;
    logic [MASK_ENTRIES_WIDTH-1:0] mask_entries;
    logic [INIT_CYCLES_WIDTH-1:0]  init_cycles;
    cluster_mask_t                 chan_cluster_enable;
  } cfg_t;

  // Response tag, carried with every scan-out sample down the response path
  typedef struct packed {
    logic     valid;
    logic     observe;       // pass 1 or later, compacted (MISRs, comparator or channels)
    logic     compare;       // observe in an LBIST session: MISRs and comparator step
    logic     last_shift;    // shift cycle L-1
    logic     interval_end;  // last shift cycle of pattern 64i+63 or of pattern N-1
    pattern_t pattern;       // pattern whose response is unloading
    shift_t   shift;
  } tag_t;

  // Scan-out sample strobe from the clock controller
  typedef struct packed {
    logic   valid;
    logic   last;
    shift_t shift;
  } sample_t;

  // Fail FIFO entry
  typedef struct packed {
    logic     no_majority;
    cluster_t cluster;
    compact_t mismatch;
    shift_t   shift;
    pattern_t pattern;
  } fail_entry_t;

  typedef struct packed {
    logic     valid;
    pattern_t pattern;
    shift_t   shift;
  } first_fail_t;

  typedef struct packed {
    logic      valid;
    interval_t interval;
  } vote_fail_t;

  // Register file masters, each with its own fail-entry copy and history index
  typedef enum logic {
    MASTER_APB = 1'b0,
    MASTER_TAP = 1'b1
  } master_e;

  // Internal register bus
  typedef struct packed {
    logic                      valid;
    logic                      write;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [REG_DATA_WIDTH-1:0] wdata;
    logic [REG_STRB_WIDTH-1:0] wstrb;
  } reg_req_t;

  typedef struct packed {
    logic                      ready;  // request taken this cycle
    logic [REG_DATA_WIDTH-1:0] rdata;
    logic                      error;
  } reg_rsp_t;

  // Mask-stream entries of the current compressed frame, decompressor to X-control
  typedef window_t [MASK_ENTRIES_MAX-1:0] stream_masks_t;

  // Channel words of a compressed frame
  localparam int unsigned MASK_WORD_WIDTH = $clog2(2 * MASK_ENTRIES_MAX);

  typedef enum logic [1:0] {
    WORD_MASK  = 2'd0,
    WORD_INIT  = 2'd1,
    WORD_SHIFT = 2'd2
  } word_kind_e;

  // Clock controller to decompressor, compressed sessions only
  typedef struct packed {
    logic                       frame_start;  // pulse, clear the ring for a new frame
    logic                       take;         // pulse, strobe the word of this period
    word_kind_e                 kind;         // with take
    logic [MASK_WORD_WIDTH-1:0] mask_word;    // with take of a mask word, 0 to 2E-1
  } occ_decomp_t;

  // Decompressor to clock controller
  typedef struct packed {
    logic step;  // advance the ring with the word register injected
  } decomp_occ_t;

  // TAP controller states
  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET,
    TAP_RUN_TEST_IDLE,
    TAP_SELECT_DR_SCAN,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR_SCAN,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  // TAP access, TCK domain, valid for one TCK cycle after Update-DR
  typedef struct packed {
    logic                      valid;
    logic                      write;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [REG_DATA_WIDTH-1:0] data;
  } tap_access_t;

  // REG_ACCESS status codes
  typedef enum logic [2:0] {
    TAP_STATUS_NONE       = 3'd0,
    TAP_STATUS_OK         = 3'd1,
    TAP_STATUS_ERROR      = 3'd2,
    TAP_STATUS_PENDING    = 3'd3,
    TAP_STATUS_CORE_RESET = 3'd4,
    TAP_STATUS_DISCARDED  = 3'd5
  } tap_status_e;

  // Outcome of the last TAP access, TCK domain
  typedef struct packed {
    tap_status_e               status;
    logic [REG_DATA_WIDTH-1:0] rdata;
  } tap_result_t;

  // Core status for the STATUS TDR, snapshot crossed to TCK
  typedef struct packed {
    logic    start_allowed;
    error_t  errors;
    result_e result;
    phase_e  phase;
    logic    busy;
  } tap_core_status_t;

  // Status of the later session types for the STATUS TDR, snapshot beside the core status
  typedef struct packed {
    logic stored_allowed;
    logic image;
    logic chain_busy;
    logic memory;
  } tap_mbist_status_t;

  // STATUS TDR as captured
  typedef struct packed {
    logic [TAP_STATUS_WIDTH-19:0] zero;
    tap_mbist_status_t            mbist;
    logic                         access_pending;
    logic                         core_reset;
    tap_core_status_t             core;
  } tap_status_t;

  // Sequencer to clock controller
  typedef struct packed {
    logic test_mode;  // functional clocks stopped, scan enable up and settled
    logic run;        // run passes and capture windows
    logic last_pass;  // the pass now running is pass N
  } seq_occ_t;

  // Clock controller to sequencer
  typedef struct packed {
    logic ready;       // test mode, scan enable settled high, no pass running
    logic pass_start;  // pulse, first stimulus advance of a pass
    logic pass_end;    // pulse, last stimulus advance of a pass
    logic capture;     // inside a capture window
    logic done;        // after the last pass, scan enable settled low, clocks stopped
    logic functional;  // functional clocks running and scan enable settled low
  } occ_seq_t;

  // Quiesce unit to sequencer
  typedef struct packed {
    logic acked;      // request and acknowledge both high
    logic held;       // wrappers hold, isolation and macro write block on
    logic restored;   // every partition reset released in order
    logic released;   // wrappers transparent, request and acknowledge low
    logic ack_stale;  // acknowledge high while the request is low
  } quiesce_seq_t;

  // Interval snapshot, sequencer to comparator
  typedef struct packed {
    logic                          valid;
    interval_t                     interval;
    signature_t [NUM_CLUSTERS-1:0] cluster_signature;
  } snapshot_t;

  // Interval vote result, comparator to sequencer
  typedef struct packed {
    logic       valid;
    interval_t  interval;
    logic       no_majority;
    signature_t majority;
  } vote_t;

  // Session events, sequencer to reporting
  typedef struct packed {
    logic          start;
    logic          done;
    result_e       result;
    error_t        errors;
    cluster_mask_t failed_clusters;
  } session_event_t;

  // Software writes forwarded to reporting
  typedef struct packed {
    error_t                     error_clear;
    logic                       done_clear;
    logic                       irq_enable_write;
    logic [NUM_ERROR_CLASSES:0] irq_enable;
    cluster_mask_t              fence_clear;
    logic                       sched_period_write;
    logic [31:0]                sched_period;
    logic [3:0]                 counter_clear;
  } report_write_t;

  typedef struct packed {
    error_t                     errors;
    logic                       done;
    logic [NUM_ERROR_CLASSES:0] irq_enable;
    cluster_mask_t              fence;
    logic [31:0]                sched_period;
    logic [COUNTER_WIDTH-1:0]   count_run;
    logic [COUNTER_WIDTH-1:0]   count_fail;
    logic [COUNTER_WIDTH-1:0]   count_abort;
    logic [COUNTER_WIDTH-1:0]   count_skip;
  } report_status_t;

  typedef struct packed {
    phase_e                       phase;
    logic                         busy;
    result_e                      result;
    logic                         start_allowed;
    pattern_t                     load_pattern;
    logic [VOTED_COUNT_WIDTH-1:0] intervals_voted;
    logic [HIST_COUNT_WIDTH-1:0]  hist_count;
    logic                         hist_unrecorded;
    logic [HIST_DEPTH-1:0]        hist_no_majority;
    logic [HIST_WIDTH-1:0]        hist_data;         // entry at the APB master's HIST_INDEX
    logic [HIST_WIDTH-1:0]        hist_data_tap;     // entry at the TAP master's HIST_INDEX
  } seq_status_t;

  typedef struct packed {
    fail_entry_t                    head;
    logic [FAIL_COUNT_WIDTH-1:0]    count;
    logic [DROP_COUNT_WIDTH-1:0]    dropped;
    logic                           overflow;
    logic                           no_majority;
    first_fail_t [NUM_CLUSTERS-1:0] first_fail;
    vote_fail_t [NUM_CLUSTERS-1:0]  vote_fail;
  } cmp_status_t;

  // Register write with byte strobes, the mask holding the strobes as bytes
  function automatic logic [REG_DATA_WIDTH-1:0] merge_bytes(
      input logic [REG_DATA_WIDTH-1:0] old_value, input logic [REG_DATA_WIDTH-1:0] new_value,
      input logic [REG_DATA_WIDTH-1:0] byte_mask);
    return (old_value & ~byte_mask) | (new_value & byte_mask);
  endfunction

  // Ones in a 16-bit word, as an adder tree four small adders deep
  function automatic logic [4:0] popcount16(input logic [15:0] bits);
    logic [1:0] pairs [8];
    logic [2:0] quads [4];
    logic [3:0] octets[2];
    for (int index = 0; index < 8; index++) begin
      pairs[index] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
    end
    for (int index = 0; index < 4; index++) begin
      quads[index] = {1'b0, pairs[2*index]} + {1'b0, pairs[2*index+1]};
    end
    for (int index = 0; index < 2; index++) begin
      octets[index] = {1'b0, quads[2*index]} + {1'b0, quads[2*index+1]};
    end
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  // Memory BIST: positions, collar sizes and the command path
  localparam int unsigned MBIST_POSITIONS = 32;
  localparam int unsigned MBIST_POSITION_WIDTH = $clog2(MBIST_POSITIONS);
  localparam int unsigned PARTITION_WIDTH = $clog2(NUM_PARTITIONS);
  localparam int unsigned MBIST_MAX_DEPTH = 4096;
  localparam int unsigned MBIST_ADDR_WIDTH = $clog2(MBIST_MAX_DEPTH);
  localparam int unsigned MBIST_MAX_WIDTH = 64;
  localparam int unsigned MBIST_MAX_SPARES = 4;
  localparam int unsigned MBIST_SPARE_INDEX_WIDTH = $clog2(MBIST_MAX_SPARES);
  localparam int unsigned MBIST_DEFAULT_SPARES = 2;
  localparam int unsigned MBIST_MAX_WORDS_PER_ROW = 16;
  localparam int unsigned MBIST_STAGES_MAX = 8;
  localparam int unsigned MBIST_STAGES_DEFAULT = 2;
  // Schedule figures, each plus a multiple of MBIST_STAGES as in the specification
  localparam int unsigned MBIST_COLLAR_LATENCY = 4;  // command at the collar to its fail bit
  localparam int unsigned MBIST_ROUND_TRIP = 5;  // command out to fail bit sampled, + 2 stages
  localparam int unsigned MBIST_PASS_GAP = 8;  // last operation to the next command, + 2 stages
  localparam int unsigned MBIST_END_WAIT = 5;  // final command to the active level low, + 2 stages
  localparam int unsigned MBIST_RELEASE_WAIT = 14;  // final command to RELEASE, + 3 stages
  localparam int unsigned MBIST_ABORT_DISCARD = 2;  // abort edge to DISCARD out

  // Memory BIST: march table, backgrounds and result
  localparam int unsigned MARCH_ELEMENTS = 8;
  localparam int unsigned MARCH_ELEMENT_INDEX_WIDTH = $clog2(MARCH_ELEMENTS);
  localparam int unsigned MARCH_LENGTH_WIDTH = $clog2(MARCH_ELEMENTS + 1);
  localparam int unsigned MARCH_OPS = 6;
  localparam int unsigned MARCH_OP_INDEX_WIDTH = $clog2(MARCH_OPS);
  localparam int unsigned MARCH_OP_COUNT_WIDTH = $clog2(MARCH_OPS + 1);
  localparam int unsigned MARCH_C_MINUS_LENGTH = 6;
  localparam int unsigned PAUSE_WIDTH = 20;
  localparam int unsigned MBIST_BACKGROUNDS = 4;
  localparam int unsigned MBIST_QUERIES = 1 + 2 * MBIST_MAX_SPARES;
  localparam int unsigned MEM_FAIL_FIFO_DEPTH = 64;
  localparam int unsigned MEM_FAIL_COUNT_WIDTH = $clog2(MEM_FAIL_FIFO_DEPTH + 1);
  localparam int unsigned MBIST_REPAIR_COUNT_WIDTH = $clog2(
      NUM_PARTITIONS * MBIST_POSITIONS * MBIST_MAX_SPARES + 1
  );
  localparam int unsigned MBIST_SCHED_WIDTH = 8;
  localparam int unsigned CHAIN_WORD_WIDTH = 32;
  localparam int unsigned ERROR_MEMORY = 4;
  localparam int unsigned MBIST_ERROR_CLASSES = 5;

  typedef logic [MBIST_ADDR_WIDTH-1:0] mem_addr_t;
  typedef logic [MBIST_POSITIONS-1:0] position_mask_t;
  typedef logic [PARTITION_WIDTH-1:0] partition_t;
  typedef logic [MBIST_POSITION_WIDTH-1:0] position_t;

  // Collar command op codes, lbist_mem_cmd.op
  typedef enum logic [2:0] {
    MEM_OP_READ        = 3'd0,
    MEM_OP_WRITE       = 3'd1,
    MEM_OP_START       = 3'd2,
    MEM_OP_START_FRESH = 3'd3,
    MEM_OP_PASS2       = 3'd4,
    MEM_OP_QUERY       = 3'd5,
    MEM_OP_COMMIT      = 3'd6,
    MEM_OP_DISCARD     = 3'd7
  } mem_op_e;

  // Status query codes, carried in lbist_mem_cmd.addr[3:0] of a QUERY
  localparam logic [3:0] MEM_QUERY_UNREPAIRABLE = 4'd0;
  localparam logic [3:0] MEM_QUERY_KEPT = 4'd1;  // 1 + spare index
  localparam logic [3:0] MEM_QUERY_RELEASED = 4'd5;  // 5 + spare index

  // Data backgrounds, in the order a session runs them
  typedef enum logic [1:0] {
    BACKGROUND_SOLID         = 2'd0,
    BACKGROUND_CHECKERBOARD  = 2'd1,
    BACKGROUND_ROW_STRIPE    = 2'd2,
    BACKGROUND_COLUMN_STRIPE = 2'd3
  } background_e;

  // Command to the collars, one per partition
  typedef struct packed {
    logic        valid;
    mem_op_e     op;
    mem_addr_t   addr;
    background_e background;
    logic        invert;
    logic        pass2;
  } mem_cmd_t;

  // Repair-chain control to the collars, one per partition
  typedef struct packed {
    logic capture;
    logic update;
    logic shift;
    logic data;
  } mem_chain_t;

  // March operation and element, laid out as register MARCH_ELEMn[19:0]
  typedef struct packed {
    logic invert;
    logic write;
  } march_op_t;

  typedef struct packed {
    march_op_t [MARCH_OPS-1:0]       ops;
    logic [2:0]                      reserved;
    logic                            pause;
    logic                            down;
    logic [MARCH_OP_COUNT_WIDTH-1:0] op_count;
  } march_element_t;

  // March C-: up w0, up (r0, w1), up (r1, w0), down (r0, w1), down (r1, w0), up r0
  localparam march_element_t [MARCH_ELEMENTS-1:0] MARCH_C_MINUS = '{
      20'h00001,
      20'h00001,
      20'h00001,
      20'h0060A,
      20'h00C0A,
      20'h00602,
      20'h00C02,
      20'h00101
  };

  // MBIST configuration, locked during a session
  typedef struct packed {
    logic                                repair_enable;
    logic                                fresh;
    logic [MBIST_BACKGROUNDS-1:0]        backgrounds;
    mem_addr_t                           depth_cluster_m1;
    mem_addr_t                           depth_shared_m1;
    position_mask_t                      positions_cluster;
    position_mask_t                      positions_shared;
    logic [MARCH_LENGTH_WIDTH-1:0]       march_length;
    logic [PAUSE_WIDTH-1:0]              pause_length;
    march_element_t [MARCH_ELEMENTS-1:0] march;
  } mbist_cfg_t;

  // MBIST session result, as read in MBIST_STATUS.RESULT
  typedef enum logic [2:0] {
    MBIST_RESULT_NONE     = 3'd0,
    MBIST_RESULT_PASS     = 3'd1,
    MBIST_RESULT_REPAIRED = 3'd2,
    MBIST_RESULT_FAIL     = 3'd3,
    MBIST_RESULT_ABORTED  = 3'd4
  } mbist_result_e;

  // Memory fail FIFO entry, laid out as register MEM_FAIL_ENTRY[30:0]
  typedef struct packed {
    partition_t                           partition;
    position_t                            position;
    logic                                 pass2;
    background_e                          background;
    logic [MARCH_ELEMENT_INDEX_WIDTH-1:0] element;
    logic [MARCH_OP_INDEX_WIDTH-1:0]      operation;
    mem_addr_t                            addr;
  } mem_fail_entry_t;

  // Sequencer to MBIST controller
  typedef struct packed {
    logic start;    // pulse, the session enters MARCH
    logic discard;  // pulse, an abort that discards the session
  } seq_mbist_t;

  // MBIST controller to sequencer
  typedef struct packed {
    logic          marching;    // START sent, passes running or draining
    logic          collecting;  // status queries running
    logic          committing;  // COMMIT or DISCARD sent, waiting for the active level to fall
    logic          done;        // pulse, the session may enter RELEASE
    logic          progress;    // an operation or command left this cycle, for the watchdog
    mbist_result_e result;      // with done
    cluster_mask_t fence;       // with done
    logic          memory;      // with done, ERROR.MEMORY
  } mbist_seq_t;

  // MBIST counter increments, posted with done
  typedef struct packed {
    logic                                valid;
    logic [MBIST_REPAIR_COUNT_WIDTH-1:0] repairs;
    logic [MBIST_REPAIR_COUNT_WIDTH-1:0] transients;
  } mbist_count_t;

  // Register file to MBIST controller
  typedef struct packed {
    logic                        fifo_pop;
    logic                        chain_capture;
    logic                        chain_update;
    logic                        chain_shift;
    partition_t                  chain_partition;
    logic [CHAIN_WORD_WIDTH-1:0] chain_data;
  } regs_mbist_t;

  // MBIST controller to register file
  typedef struct packed {
    position_mask_t [NUM_PARTITIONS-1:0] fail_map;
    mem_fail_entry_t                     fifo_head;
    logic [MEM_FAIL_COUNT_WIDTH-1:0]     fifo_count;
    logic [DROP_COUNT_WIDTH-1:0]         fifo_dropped;
    logic                                pass2;
    logic                                chain_busy;
    logic [CHAIN_WORD_WIDTH-1:0]         chain_data;
  } mbist_status_t;

  // Operation tag, carried beside each collar command until its fail bit returns
  typedef struct packed {
    logic read;  // a READ left, its fail bit is an entry candidate
    logic query;  // a QUERY left, its code is in addr[3:0]
    logic pass2;
    background_e background;
    logic [MARCH_ELEMENT_INDEX_WIDTH-1:0] element;
    logic [MARCH_OP_INDEX_WIDTH-1:0] operation;
    mem_addr_t addr;
  } mbist_tag_t;

  // Stored-pattern sessions: AXI4 read master
  localparam int unsigned AXI_ADDR_WIDTH_MAX = 64;
  localparam int unsigned AXI_ADDR_WIDTH_DEFAULT = 40;
  localparam int unsigned AXI_DATA_WIDTH = 64;
  localparam int unsigned AXI_ID_WIDTH = 4;
  localparam int unsigned AXI_LEN_WIDTH = 8;
  localparam int unsigned AXI_CACHE_WIDTH = 4;
  localparam int unsigned AXI_PROT_WIDTH = 3;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int unsigned AXI_BURST_BEATS_MAX = 16;
  localparam int unsigned AXI_BURSTS_OWED_MAX = 8;
  localparam int unsigned AXI_BOUNDARY_BYTES = 4096;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_ID_WIDTH-1:0] AXI_READ_ID = '0;

  typedef logic [AXI_ADDR_WIDTH_MAX-1:0] axi_addr_t;
  typedef logic [AXI_DATA_WIDTH-1:0] axi_data_t;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // AR channel, master to slave; the address is cut to AXI_ADDR_WIDTH at the tops
  typedef struct packed {
    logic                       valid;
    axi_addr_t                  addr;
    logic [AXI_LEN_WIDTH-1:0]   len;
    logic [2:0]                 size;
    logic [1:0]                 burst;
    logic [AXI_ID_WIDTH-1:0]    id;
    logic [AXI_CACHE_WIDTH-1:0] cache;
    logic [AXI_PROT_WIDTH-1:0]  prot;
  } axi_ar_t;

  // R channel, slave to master
  typedef struct packed {
    logic                    valid;
    axi_data_t               data;
    axi_resp_e               resp;
    logic                    last;
    logic [AXI_ID_WIDTH-1:0] id;
  } axi_r_t;

  // Stored-pattern sessions: prefetch buffer and image format
  localparam int unsigned PREFETCH_DEPTH = 128;
  localparam int unsigned PREFETCH_INDEX_WIDTH = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_WIDTH = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned CHANNEL_WORDS_PER_BEAT = AXI_DATA_WIDTH / NUM_CHANNELS;
  localparam int unsigned IMAGE_HEADER_WORDS = 16;
  localparam int unsigned IMAGE_TRAILER_WORDS = 2;
  localparam int unsigned IMAGE_HEADER_BYTES = IMAGE_HEADER_WORDS * AXI_BEAT_BYTES;
  localparam logic [31:0] IMAGE_IDENT = 32'h574B_5350;
  localparam logic [15:0] IMAGE_VERSION = 16'd1;
  localparam int unsigned IMAGE_SIZE_WIDTH = 32;
  localparam int unsigned SKIP_COUNT_WIDTH = 32;
  // Record check word: CRC-16/CCITT, most significant bit first
  localparam logic [15:0] RECORD_CHECK_POLY = 16'h1021;
  localparam logic [15:0] RECORD_CHECK_INIT = 16'hFFFF;
  // Image CRC-32, reflected, as zlib's crc32
  localparam logic [31:0] IMAGE_CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] IMAGE_CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] IMAGE_CRC_FINAL_XOR = 32'hFFFF_FFFF;
  // Longest record stride, ceil((2 + 2*4 + 15 + 256) / 4) memory words
  localparam int unsigned RECORD_STRIDE_MAX = 71;
  localparam int unsigned RECORD_STRIDE_WIDTH = $clog2(RECORD_STRIDE_MAX + 1);

  // Window entry as the header carries it, bits [31:24] reserved
  typedef struct packed {
    logic [7:0] reserved;
    window_t    entry;
  } image_window_t;

  // Image header, memory words 15 down to 0, word 0 in the low bits
  typedef struct packed {
    logic [3*AXI_DATA_WIDTH-1:0]     reserved_tail;        // words 13 to 15
    image_window_t [NUM_WINDOWS-1:0] windows;              // words 5 to 12, two a word
    shared_chains_t                  static_mask_shared;   // word 4
    logic [3:0]                      reserved_mask;        // word 3 [63:60]
    cluster_chains_t                 static_mask_cluster;  // word 3 [59:0]
    logic [14:0]                     reserved_bound;       // word 2 [63:49]
    partition_mask_t                 macro_bound;          // word 2 [48:32]
    logic [14:0]                     reserved_capture;     // word 2 [31:17]
    partition_mask_t                 capture_enable;       // word 2 [16:0]
    logic [29:0]                     reserved_mode;        // word 1 [63:34]
    logic                            pe_force_capture;     // word 1 [33]
    logic                            single_pulse;         // word 1 [32]
    logic                            reserved_frame;       // word 1 [31]
    logic [2:0]                      mask_entries;         // word 1 [30:28], E
    logic [INIT_CYCLES_WIDTH-1:0]    init_cycles;          // word 1 [27:24], I
    shift_t                          shift_length_m1;      // word 1 [23:16], L - 1
    pattern_t                        patterns_m1;          // word 1 [15:0], N - 1
    logic [15:0]                     reserved_version;     // word 0 [63:48]
    logic [15:0]                     version;              // word 0 [47:32]
    logic [31:0]                     ident;                // word 0 [31:0]
  } image_header_t;

  // Frame of a stored-pattern session, taken from an accepted header
  typedef struct packed {
    pattern_t                      patterns_m1;
    shift_t                        shift_length_m1;
    logic [INIT_CYCLES_WIDTH-1:0]  init_cycles;
    logic [MASK_ENTRIES_WIDTH-1:0] mask_entries;
  } image_frame_t;

  // Trailer word 0
  typedef struct packed {
    signature_t golden_shared;
    signature_t golden_cluster;
  } image_goldens_t;

  // Cause of the first image error of a session, as read in IMAGE_STATUS.CAUSE
  typedef enum logic [3:0] {
    IMAGE_CAUSE_NONE      = 4'd0,
    IMAGE_CAUSE_WINDOW    = 4'd1,
    IMAGE_CAUSE_IDENT     = 4'd2,
    IMAGE_CAUSE_VERSION   = 4'd3,
    IMAGE_CAUSE_FORMAT    = 4'd4,
    IMAGE_CAUSE_SIZE      = 4'd5,
    IMAGE_CAUSE_SETTINGS  = 4'd6,
    IMAGE_CAUSE_SLVERR    = 4'd7,
    IMAGE_CAUSE_DECERR    = 4'd8,
    IMAGE_CAUSE_NUMBER    = 4'd9,
    IMAGE_CAUSE_CHECK     = 4'd10,
    IMAGE_CAUSE_CRC       = 4'd11,
    IMAGE_CAUSE_BUS_RESET = 4'd12
  } image_cause_e;

  // Image configuration, locked during a session
  typedef struct packed {
    axi_addr_t                   base;
    logic [IMAGE_SIZE_WIDTH-1:0] size;
    logic [AXI_CACHE_WIDTH-1:0]  cache;
    logic [AXI_PROT_WIDTH-1:0]   prot;
  } image_cfg_t;

  // Image error class, bit position in ERROR and lbist_soc_alarm
  localparam int unsigned ERROR_IMAGE = 5;
  localparam int unsigned STORED_ERROR_CLASSES = 6;
  localparam int unsigned STORED_SCHED_WIDTH = 8;

endpackage
