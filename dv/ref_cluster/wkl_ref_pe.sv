// Row-stationary processing element
//
// The PE keeps one filter row, a sliding ifmap window and the partial sums from
// the PE below in three register-file macros. Packets whose tag matches the PE's
// filter or ifmap ID are written into the files. Once a whole filter row and
// enough pixels are present, the PE issues one tap per cycle, and each finished
// sum is added to the next psum from the PE below and passed up. One output is
// in flight at a time.

module wkl_ref_pe
  import wkl_ref_pkg::*;
#(
    parameter int unsigned PE_INDEX = 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    scan_en,
    input  logic    [PE_CHAINS-1:0] scan_in,
    output logic    [PE_CHAINS-1:0] scan_out,
    input  logic                    pe_clk_force,
    input  logic                    macro_hold,
    input  logic                    macro_wblock,
    input  packet_t                 clu_pe_packet,
    input  psum_t                   below_pe_psum,
    output logic                    pe_below_ready,
    input  logic                    above_pe_ready,
    output psum_t                   pe_above_psum,
    output logic                    pe_clu_overflow
);

  localparam logic [ID_WIDTH-1:0] ConfigTag = {CONFIG_TARGET_PE, PE_INDEX_WIDTH'(PE_INDEX)};
  localparam int unsigned Links = 5;

  // Chains of the PE
  typedef enum int unsigned {
    ChainBypass  = 0,
    ChainLoad    = 1,
    ChainIssue   = 2,
    ChainOperand = 3,
    ChainProduct = 4,
    ChainSum     = 5,
    ChainPsum    = 6,
    ChainHead    = 7,
    ChainOut     = 8
  } pe_chain_e;

  typedef struct packed {
    logic [TAP_WIDTH-1:0]         filter_pointer;
    logic                         filter_loaded;
    logic [IFMAP_INDEX_WIDTH-1:0] ifmap_pointer;
    logic [IFMAP_COUNT_WIDTH-1:0] ifmap_count;
    logic [IFMAP_INDEX_WIDTH-1:0] window_base;
    logic                         overflow;
  } load_state_t;

  typedef struct packed {
    logic                 running;
    logic [TAP_WIDTH-1:0] tap;
    logic                 in_flight;
  } issue_state_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } fetch_t;

  typedef struct packed {
    logic [PSUM_ADDR_WIDTH-1:0]  write_pointer;
    logic [PSUM_ADDR_WIDTH-1:0]  read_pointer;
    logic [PSUM_COUNT_WIDTH-1:0] count;
    logic                        read_pending;
    logic                        head_valid;
  } psum_state_t;

  pe_cfg_t cfg_q;
  logic cfg_write;
  load_state_t load_q;
  load_state_t load_next;
  logic filter_write;
  logic filter_last;
  logic ifmap_hit;
  logic ifmap_full;
  logic ifmap_write;
  logic consume;
  logic [DATA_WIDTH-1:0] ifmap_pixel;
  issue_state_t issue_q;
  issue_state_t issue_next;
  logic start;
  logic issue_last;
  fetch_t fetch;
  fetch_t fetch_q;
  logic [DATA_WIDTH-1:0] filter_weight;
  logic result_valid;
  logic [PSUM_WIDTH-1:0] result_value;
  logic combine;
  psum_state_t psum_q;
  psum_state_t psum_next;
  logic below_write;
  logic head_fill;
  logic [PSUM_WIDTH-1:0] psum_read_data;
  logic [PSUM_WIDTH-1:0] head_q;
  psum_t psum_out;
  psum_t psum_out_q;
  logic [Links-1:0] link;
  logic [MAC_CHAINS-1:0] mac_scan_in;
  logic [MAC_CHAINS-1:0] mac_scan_out;

  // Packet decode
  assign cfg_write = clu_pe_packet.valid && (clu_pe_packet.kind == KIND_CONFIG)
      && (clu_pe_packet.tag == ConfigTag);
  assign filter_write = clu_pe_packet.valid && (clu_pe_packet.kind == KIND_FILTER)
      && cfg_q.enable && (clu_pe_packet.tag == cfg_q.filter_id);
  assign ifmap_hit = clu_pe_packet.valid && (clu_pe_packet.kind == KIND_IFMAP)
      && cfg_q.enable && (clu_pe_packet.tag == cfg_q.ifmap_id);
  assign ifmap_full = load_q.ifmap_count == IFMAP_COUNT_WIDTH'(IFMAP_DEPTH);
  assign ifmap_write = ifmap_hit && !ifmap_full;

  wkl_ref_scan_reg #(
      .WIDTH($bits(pe_cfg_t))
  ) cfg_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainLoad]),
      .enable  (cfg_write),
      .d       (clu_pe_packet.data),
      .q       (cfg_q),
      .scan_out(link[0])
  );

  // Filter and ifmap loading
  // A configuration write empties both files.
  assign filter_last = load_q.filter_pointer == cfg_q.taps_minus_one;

  always_comb begin
    load_next = load_q;
    if (filter_write) begin
      load_next.filter_pointer = filter_last ? '0 : load_q.filter_pointer + 1'b1;
      load_next.filter_loaded  = load_q.filter_loaded || filter_last;
    end
    if (ifmap_write) begin
      load_next.ifmap_pointer = load_q.ifmap_pointer + 1'b1;
    end
    if (consume) begin
      load_next.window_base = load_q.window_base + 1'b1;
    end
    if (ifmap_write && !consume) begin
      load_next.ifmap_count = load_q.ifmap_count + 1'b1;
    end else if (consume && !ifmap_write) begin
      load_next.ifmap_count = load_q.ifmap_count - 1'b1;
    end
    if (ifmap_hit && ifmap_full) begin
      load_next.overflow = 1'b1;
    end
    if (cfg_write) begin
      load_next = '0;
    end
  end

  wkl_ref_scan_reg #(
      .WIDTH($bits(load_state_t))
  ) load_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (link[0]),
      .enable  (1'b1),
      .d       (load_next),
      .q       (load_q),
      .scan_out(scan_out[ChainLoad])
  );

  // Ifmap window
  wkl_ref_bounded_rf #(
      .WIDTH(DATA_WIDTH)
  ) ifmap_rf (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_en     (scan_en),
      .scan_in     (link[3]),
      .scan_out    (scan_out[ChainBypass]),
      .macro_hold  (macro_hold),
      .macro_wblock(macro_wblock),
      .write_enable(ifmap_write),
      .write_addr  (load_q.ifmap_pointer),
      .write_data  (clu_pe_packet.data),
      .read_enable (issue_q.running),
      .read_addr   (load_q.window_base + IFMAP_INDEX_WIDTH'(issue_q.tap)),
      .read_data   (ifmap_pixel)
  );

  // Tap issue
  assign start = !issue_q.running && !issue_q.in_flight && cfg_q.enable && load_q.filter_loaded
      && (load_q.ifmap_count > IFMAP_COUNT_WIDTH'(cfg_q.taps_minus_one));
  assign issue_last = issue_q.running && (issue_q.tap == cfg_q.taps_minus_one);
  assign consume = issue_last;

  always_comb begin
    issue_next = issue_q;
    if (start) begin
      issue_next.running = 1'b1;
      issue_next.in_flight = 1'b1;
      issue_next.tap = '0;
    end else if (issue_q.running) begin
      issue_next.running = !issue_last;
      issue_next.tap = issue_q.tap + 1'b1;
    end
    if (combine) begin
      issue_next.in_flight = 1'b0;
    end
    if (cfg_write) begin
      issue_next = '0;
    end
  end

  wkl_ref_scan_reg #(
      .WIDTH($bits(issue_state_t))
  ) issue_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainIssue]),
      .enable  (1'b1),
      .d       (issue_next),
      .q       (issue_q),
      .scan_out(link[1])
  );

  assign fetch = '{valid: issue_q.running, first: issue_q.tap == '0, last: issue_last};

  wkl_ref_scan_reg #(
      .WIDTH($bits(fetch_t))
  ) fetch_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (link[1]),
      .enable  (1'b1),
      .d       (fetch),
      .q       (fetch_q),
      .scan_out(link[2])
  );

  // Filter row
  wkl_ref_bounded_rf #(
      .WIDTH(DATA_WIDTH)
  ) filter_rf (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_en     (scan_en),
      .scan_in     (scan_in[ChainBypass]),
      .scan_out    (link[3]),
      .macro_hold  (macro_hold),
      .macro_wblock(macro_wblock),
      .write_enable(filter_write),
      .write_addr  (load_q.filter_pointer),
      .write_data  (clu_pe_packet.data),
      .read_enable (issue_q.running),
      .read_addr   (issue_q.tap),
      .read_data   (filter_weight)
  );

  // MAC
  assign mac_scan_in = {scan_in[ChainSum], scan_in[ChainProduct], scan_in[ChainOperand], link[2]};
  assign {scan_out[ChainSum], scan_out[ChainProduct], scan_out[ChainOperand], scan_out[ChainIssue]} =
      mac_scan_out;

  wkl_ref_pe_mac mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .scan_en      (scan_en),
      .pe_clk_force (pe_clk_force),
      .scan_in      (mac_scan_in),
      .scan_out     (mac_scan_out),
      .fetch_valid  (fetch_q.valid),
      .fetch_first  (fetch_q.first),
      .fetch_last   (fetch_q.last),
      .filter_weight(filter_weight),
      .ifmap_pixel  (ifmap_pixel),
      .result_taken (combine),
      .result_valid (result_valid),
      .result_value (result_value)
  );

  // Partial sums from the PE below
  assign pe_below_ready = psum_q.count != PSUM_COUNT_WIDTH'(PSUM_DEPTH);
  assign below_write = below_pe_psum.valid && pe_below_ready;
  assign head_fill = !psum_q.head_valid && !psum_q.read_pending && (psum_q.count != '0);

  always_comb begin
    psum_next = psum_q;
    psum_next.read_pending = head_fill;
    if (below_write) begin
      psum_next.write_pointer = psum_q.write_pointer + 1'b1;
    end
    if (head_fill) begin
      psum_next.read_pointer = psum_q.read_pointer + 1'b1;
    end
    if (below_write && !head_fill) begin
      psum_next.count = psum_q.count + 1'b1;
    end else if (head_fill && !below_write) begin
      psum_next.count = psum_q.count - 1'b1;
    end
    if (psum_q.read_pending) begin
      psum_next.head_valid = 1'b1;
    end else if (combine && cfg_q.accumulate) begin
      psum_next.head_valid = 1'b0;
    end
  end

  wkl_ref_scan_reg #(
      .WIDTH($bits(psum_state_t))
  ) psum_state_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainPsum]),
      .enable  (1'b1),
      .d       (psum_next),
      .q       (psum_q),
      .scan_out(link[4])
  );

  wkl_ref_bounded_rf #(
      .WIDTH(PSUM_WIDTH)
  ) psum_rf (
      .clk         (clk),
      .rst_n       (rst_n),
      .scan_en     (scan_en),
      .scan_in     (link[4]),
      .scan_out    (scan_out[ChainPsum]),
      .macro_hold  (macro_hold),
      .macro_wblock(macro_wblock),
      .write_enable(below_write),
      .write_addr  (psum_q.write_pointer),
      .write_data  (below_pe_psum.value),
      .read_enable (head_fill),
      .read_addr   (psum_q.read_pointer),
      .read_data   (psum_read_data)
  );

  wkl_ref_scan_reg #(
      .WIDTH(PSUM_WIDTH)
  ) head_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainHead]),
      .enable  (psum_q.read_pending),
      .d       (psum_read_data),
      .q       (head_q),
      .scan_out(scan_out[ChainHead])
  );

  // Sum out to the PE above
  assign combine = result_valid && (!cfg_q.accumulate || psum_q.head_valid)
      && (!psum_out_q.valid || above_pe_ready);
  assign psum_out = '{valid: combine, value: result_value + (cfg_q.accumulate ? head_q : '0)};

  wkl_ref_scan_reg #(
      .WIDTH($bits(psum_t))
  ) psum_out_reg (
      .clk     (clk),
      .rst_n   (rst_n),
      .scan_en (scan_en),
      .scan_in (scan_in[ChainOut]),
      .enable  (combine || (psum_out_q.valid && above_pe_ready)),
      .d       (psum_out),
      .q       (psum_out_q),
      .scan_out(scan_out[ChainOut])
  );

  assign pe_above_psum   = psum_out_q;
  assign pe_clu_overflow = load_q.overflow;

endmodule
