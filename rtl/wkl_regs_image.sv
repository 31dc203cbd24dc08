// Stored-pattern registers of the register file
//
// We hold the image window and the bus attributes, locked with the other locked
// registers, and read the fetch unit's image status and the reporting unit's
// STORED_SCHED. The size check of the stored-pattern start rule is formed from the value
// that IMAGE_SIZE takes at the coming edge, as the other start permissions are.

module wkl_regs_image
  import wkl_pkg::*;
#(
    parameter int unsigned AXI_ADDR_WIDTH = AXI_ADDR_WIDTH_DEFAULT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  regs_image_access,
    input  logic                                  regs_image_write,
    input  logic         [    REG_ADDR_WIDTH-3:0] regs_image_word_addr,
    input  logic         [    REG_DATA_WIDTH-1:0] regs_image_write_data,
    input  logic         [    REG_DATA_WIDTH-1:0] regs_image_write_mask,
    input  logic                                  regs_image_config_lock,
    input  image_cause_e                          fetch_regs_cause,
    input  axi_addr_t                             fetch_regs_bad_addr,
    input  logic                                  fetch_regs_header_ok,
    input  logic         [  SKIP_COUNT_WIDTH-1:0] fetch_regs_skip_periods,
    input  logic                                  fetch_regs_drain,
    input  logic                                  fetch_regs_bus_reset,
    input  logic         [STORED_SCHED_WIDTH-1:0] report_regs_stored_sched,
    output logic                                  image_regs_mapped,
    output logic                                  image_regs_writable,
    output logic                                  image_regs_locked,
    output logic         [    REG_DATA_WIDTH-1:0] image_regs_read_data,
    output logic                                  image_regs_size_ok_next,
    output image_cfg_t                            regs_image_cfg,
    output logic                                  regs_report_stored_sched_write,
    output logic         [STORED_SCHED_WIDTH-1:0] regs_report_stored_sched
);

  localparam int unsigned WordAddrWidth = REG_ADDR_WIDTH - 2;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [REG_DATA_WIDTH-1:0] word_t;

  // Word addresses of the register map
  localparam word_addr_t AddrBaseLo = word_addr_t'(12'h4C0 >> 2);
  localparam word_addr_t AddrBaseHi = word_addr_t'(12'h4C4 >> 2);
  localparam word_addr_t AddrSize = word_addr_t'(12'h4C8 >> 2);
  localparam word_addr_t AddrCfg = word_addr_t'(12'h4CC >> 2);
  localparam word_addr_t AddrStatus = word_addr_t'(12'h4D0 >> 2);
  localparam word_addr_t AddrBadAddrLo = word_addr_t'(12'h4D4 >> 2);
  localparam word_addr_t AddrBadAddrHi = word_addr_t'(12'h4D8 >> 2);
  localparam word_addr_t AddrSkipPeriods = word_addr_t'(12'h4DC >> 2);
  localparam word_addr_t AddrStoredSched = word_addr_t'(12'h4E0 >> 2);

  // Bits of the address above 31, none at an address width of 32
  localparam int unsigned HighBits = AXI_ADDR_WIDTH - REG_DATA_WIDTH;
  localparam word_t BaseLoBits = 32'hFFFF_FFF8;
  localparam word_t BaseHiBits = (HighBits == 0) ? '0 : word_t'((64'd1 << HighBits) - 64'd1);
  localparam word_t SizeBits = 32'hFFFF_FFF8;
  localparam word_t CfgBits = 32'h0000_007F;
  localparam int unsigned CachePos = 0;
  localparam int unsigned ProtPos = 4;
  localparam word_t HeaderBytes = word_t'(IMAGE_HEADER_BYTES);

  word_addr_t word_addr;
  word_t write_data;
  word_t write_mask;
  logic write_valid;
  logic locked_write;

  assign word_addr = regs_image_word_addr;
  assign write_data = regs_image_write_data;
  assign write_mask = regs_image_write_mask;
  assign write_valid = regs_image_access && regs_image_write;
  assign locked_write = write_valid && !regs_image_config_lock;

  // Decode
  always_comb begin
    image_regs_mapped   = 1'b1;
    image_regs_writable = 1'b0;
    image_regs_locked   = 1'b0;
    unique case (word_addr)
      AddrBaseLo, AddrBaseHi, AddrSize, AddrCfg: begin
        image_regs_writable = 1'b1;
        image_regs_locked   = 1'b1;
      end
      AddrStoredSched: begin
        image_regs_writable = 1'b1;
      end
      AddrStatus, AddrBadAddrLo, AddrBadAddrHi, AddrSkipPeriods: begin
      end
      default: begin
        image_regs_mapped = 1'b0;
      end
    endcase
  end

  // Locked words
  word_t base_lo_q;
  word_t base_hi_q;
  word_t size_q;
  word_t cfg_q;
  logic  size_write;
  word_t size_merged;

  assign size_write  = locked_write && (word_addr == AddrSize);
  assign size_merged = merge_bytes(size_q, write_data, write_mask) & SizeBits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_lo_q <= '0;
      base_hi_q <= '0;
      size_q    <= '0;
      cfg_q     <= '0;
    end else if (locked_write) begin
      if (word_addr == AddrBaseLo) begin
        base_lo_q <= merge_bytes(base_lo_q, write_data, write_mask) & BaseLoBits;
      end
      if (word_addr == AddrBaseHi) begin
        base_hi_q <= merge_bytes(base_hi_q, write_data, write_mask) & BaseHiBits;
      end
      if (size_write) begin
        size_q <= size_merged;
      end
      if (word_addr == AddrCfg) begin
        cfg_q <= merge_bytes(cfg_q, write_data, write_mask) & CfgBits;
      end
    end
  end

  // A window smaller than the header refuses a stored-pattern start
  assign image_regs_size_ok_next = (size_write ? size_merged : size_q) >= HeaderBytes;

  always_comb begin
    regs_image_cfg       = '0;
    regs_image_cfg.base  = axi_addr_t'({base_hi_q, base_lo_q});
    regs_image_cfg.size  = size_q;
    regs_image_cfg.cache = cfg_q[CachePos+:AXI_CACHE_WIDTH];
    regs_image_cfg.prot  = cfg_q[ProtPos+:AXI_PROT_WIDTH];
  end

  // STORED_SCHED lives in the reporting unit
  assign regs_report_stored_sched_write = write_valid && (word_addr == AddrStoredSched);
  assign regs_report_stored_sched = STORED_SCHED_WIDTH'(merge_bytes(
      word_t'(report_regs_stored_sched), write_data, write_mask
  ));

  // Read data
  word_t status_word;
  logic [2*REG_DATA_WIDTH-1:0] bad_addr;

  assign status_word = {
    21'd0, fetch_regs_header_ok, fetch_regs_bus_reset, fetch_regs_drain, 4'd0, fetch_regs_cause
  };
  assign bad_addr = (2 * REG_DATA_WIDTH)'(fetch_regs_bad_addr[AXI_ADDR_WIDTH-1:0]);

  always_comb begin
    unique case (word_addr)
      AddrBaseLo:      image_regs_read_data = base_lo_q;
      AddrBaseHi:      image_regs_read_data = base_hi_q;
      AddrSize:        image_regs_read_data = size_q;
      AddrCfg:         image_regs_read_data = cfg_q;
      AddrStatus:      image_regs_read_data = status_word;
      AddrBadAddrLo:   image_regs_read_data = bad_addr[REG_DATA_WIDTH-1:0];
      AddrBadAddrHi:   image_regs_read_data = bad_addr[2*REG_DATA_WIDTH-1:REG_DATA_WIDTH];
      AddrSkipPeriods: image_regs_read_data = fetch_regs_skip_periods;
      AddrStoredSched: image_regs_read_data = word_t'(report_regs_stored_sched);
      default:         image_regs_read_data = '0;
    endcase
  end

  // Address bits above the parameter's width are never stored or read
  logic unused_bad_addr;
  assign unused_bad_addr = ^fetch_regs_bad_addr;

endmodule
