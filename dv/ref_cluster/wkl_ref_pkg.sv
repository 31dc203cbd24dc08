// Reference PE cluster widths, packet formats and configuration words

package wkl_ref_pkg;

  // Cluster structure
  localparam int unsigned NUM_PES = 6;
  localparam int unsigned PE_INDEX_WIDTH = $clog2(NUM_PES);
  localparam int unsigned CLUSTER_CHAINS = 60;
  localparam int unsigned PE_CHAINS = 9;
  localparam int unsigned MAC_CHAINS = 4;
  localparam int unsigned TOP_CHAINS = CLUSTER_CHAINS - NUM_PES * PE_CHAINS;

  // Datapath
  localparam int unsigned DATA_WIDTH = 16;
  localparam int unsigned PRODUCT_WIDTH = 2 * DATA_WIDTH;
  localparam int unsigned PSUM_WIDTH = 32;
  localparam int unsigned ID_WIDTH = 5;
  localparam int unsigned OUTPUT_INDEX_WIDTH = 6;

  // Register-file macros, all of one depth
  localparam int unsigned MACRO_DEPTH = 16;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned FILTER_DEPTH = MACRO_DEPTH;
  localparam int unsigned IFMAP_DEPTH = MACRO_DEPTH;
  localparam int unsigned PSUM_DEPTH = MACRO_DEPTH;
  localparam int unsigned TAP_WIDTH = $clog2(FILTER_DEPTH);
  localparam int unsigned IFMAP_INDEX_WIDTH = $clog2(IFMAP_DEPTH);
  localparam int unsigned IFMAP_COUNT_WIDTH = $clog2(IFMAP_DEPTH + 1);
  localparam int unsigned PSUM_ADDR_WIDTH = $clog2(PSUM_DEPTH);
  localparam int unsigned PSUM_COUNT_WIDTH = $clog2(PSUM_DEPTH + 1);

  // Input network packet
  typedef enum logic [1:0] {
    KIND_FILTER = 2'd0,
    KIND_IFMAP  = 2'd1,
    KIND_RSVD   = 2'd2,
    KIND_CONFIG = 2'd3
  } packet_kind_e;

  typedef struct packed {
    logic                  valid;
    packet_kind_e          kind;
    logic [ID_WIDTH-1:0]   tag;
    logic [DATA_WIDTH-1:0] data;
  } packet_t;

  localparam int unsigned SHR_IN_WIDTH = $bits(packet_t);

  // A configuration packet names its target in the tag
  localparam int unsigned CONFIG_TARGET_WIDTH = ID_WIDTH - PE_INDEX_WIDTH;
  localparam logic [CONFIG_TARGET_WIDTH-1:0] CONFIG_TARGET_PE = '0;
  localparam logic [CONFIG_TARGET_WIDTH-1:0] CONFIG_TARGET_CLUSTER = CONFIG_TARGET_WIDTH'(1);

  typedef struct packed {
    logic                 enable;
    logic                 accumulate;
    logic [TAP_WIDTH-1:0] taps_minus_one;
    logic [ID_WIDTH-1:0]  ifmap_id;
    logic [ID_WIDTH-1:0]  filter_id;
  } pe_cfg_t;

  typedef struct packed {
    logic                      relu;
    logic [PE_INDEX_WIDTH-1:0] top_pe;
  } cluster_cfg_t;

  // Partial sums between PEs and at the cluster output
  typedef struct packed {
    logic                  valid;
    logic [PSUM_WIDTH-1:0] value;
  } psum_t;

  typedef struct packed {
    logic                          valid;
    logic                          overflow;
    logic [OUTPUT_INDEX_WIDTH-1:0] index;
    logic [PSUM_WIDTH-1:0]         value;
  } cluster_out_t;

  localparam int unsigned CLU_OUT_WIDTH = $bits(cluster_out_t);

endpackage
