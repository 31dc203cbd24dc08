// Reset from unknown values on the synthesized netlist of either build and its collars
//
// Icarus starts every net of the netlists at X. The block's collar ports go to collar
// netlists placed as the harness places them, behind the register stages, and every
// other input is driven to a defined value. rst_por_n of the collars and rst_core_n (and
// trst_n in the hybrid build) are held low for a few cycles of running clocks and then
// released, rst_por_n first. Every output of the block must show its reset value at the
// end of reset and stay known afterwards, sampled in both phases of clk_core, and so must
// the control outputs of every collar. A partition clock counts as known when it equals
// clk_core or 0. rst_axi_n is released a few cycles after rst_core_n, and once the block
// is out of reset a bus reset alone is applied with rst_core_n held high. The AXI inputs
// stay idle throughout. A read of ID then checks the three-cycle APB access on the netlist.
`timescale 1ns / 1ps

`ifdef WKL_GLS_HYBRID
`define WKL_GLS_TOP wkl_lbist_hybrid
`define WKL_GLS_NAME "wkl_lbist_hybrid"
`else
`define WKL_GLS_TOP wkl_lbist_insys
`define WKL_GLS_NAME "wkl_lbist_insys"
`endif

module wkl_gls_reset_tb;

  import wkl_pkg::*;

  localparam string BuildName = `WKL_GLS_NAME;
  localparam int NumChains = 1024;
  localparam int NumPartitions = 17;
  localparam int NumClusters = 16;
  localparam int NumChannels = 16;
  localparam int AccWidth = 32;
  localparam int ErrorClasses = 6;
  localparam int AxiAddrWidth = 40;
  localparam int AxiLenWidth = 8;
  localparam int AxiIdWidth = 4;
  localparam int AxiCacheWidth = 4;
  localparam int AxiProtWidth = 3;
  localparam int AxiDataWidth = 64;
  localparam int MemBits = NumPartitions * 32;
  localparam int MemCmdWidth = 20;
  localparam int MemCmdBits = NumPartitions * MemCmdWidth;
  localparam int MemChainBits = NumPartitions * 4;
  localparam int Positions = 32;

  localparam realtime CoreHalfPeriod = 1.042ns;
  localparam realtime TckHalfPeriod = 10ns;
  localparam realtime TckOffset = 3.3ns;
  localparam int ResetCycles = 12;
  localparam int PorLeadCycles = 2;
  localparam int AxiLagCycles = 3;
  localparam int BusResetCycles = 6;
  localparam int AxiReleaseEdges = 3;
  localparam int CheckCycles = 64;
  localparam int MaxMessages = 20;
  localparam logic [11:0] IdOffset = 12'h000;
  localparam logic [31:0] IdValue = 32'h574B_4C01;

  // Accelerator inputs seen through the wrapper cells
  localparam logic [AccWidth-1:0] AccOutValue = 32'hA5C3_0F96;
  localparam logic [AccWidth-1:0] SocInValue = 32'h3C5A_96E1;

  logic clk_core;
  logic rst_core_n;
  logic rst_axi_n;
  logic pll_lock;
  logic soc_lbist_abort;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic [NumChains-1:0] lbist_chain_scan_in;
  logic [NumChains-1:0] chain_lbist_scan_out;
  logic [NumPartitions-1:0] lbist_part_clk;
  logic [NumPartitions-1:0] lbist_part_se;
  logic [NumPartitions-1:0] lbist_part_rst_n;
  logic [NumPartitions-1:0] lbist_part_iso;
  logic [NumPartitions-1:0] lbist_part_macro_hold;
  logic [NumPartitions-1:0] lbist_part_macro_wblock;
  logic [NumClusters-1:0] lbist_clu_pe_clk_force;
  logic lbist_acc_quiesce_req;
  logic acc_lbist_quiesce_ack;
  logic [AccWidth-1:0] acc_wrap_out;
  logic [AccWidth-1:0] wrap_soc_out;
  logic [AccWidth-1:0] soc_wrap_in;
  logic [AccWidth-1:0] wrap_acc_in;
  logic lbist_soc_busy;
  logic [NumClusters-1:0] lbist_soc_fence;
  logic lbist_soc_irq;
  logic [ErrorClasses-1:0] lbist_soc_alarm;
  logic [MemBits-1:0] lbist_mem_active;
  logic [MemCmdBits-1:0] lbist_mem_cmd;
  wire [MemBits-1:0] mem_lbist_fail;
  logic [MemChainBits-1:0] lbist_mem_chain;
  wire [NumPartitions-1:0] mem_lbist_chain;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic lbist_axi_arvalid;
  logic [AxiAddrWidth-1:0] lbist_axi_araddr;
  logic [AxiLenWidth-1:0] lbist_axi_arlen;
  logic [2:0] lbist_axi_arsize;
  logic [1:0] lbist_axi_arburst;
  logic [AxiIdWidth-1:0] lbist_axi_arid;
  logic [AxiCacheWidth-1:0] lbist_axi_arcache;
  logic [AxiProtWidth-1:0] lbist_axi_arprot;
  logic axi_lbist_arready;
  logic axi_lbist_rvalid;
  logic [AxiDataWidth-1:0] axi_lbist_rdata;
  logic [1:0] axi_lbist_rresp;
  logic axi_lbist_rlast;
  logic [AxiIdWidth-1:0] axi_lbist_rid;
  logic lbist_axi_rready;
  logic [NumChannels-1:0] tester_lbist_chan;
  logic [NumChannels-1:0] lbist_tester_chan;
  logic lbist_tester_strobe;
  logic collar_por_n;
  logic acc_collar_rd_en;
  logic acc_collar_wr_en;
  logic [NumPartitions-1:0][Positions-1:0] collar_fail;
  logic [NumPartitions-1:0][Positions-1:0] collar_chain;
  logic [NumPartitions-1:0][Positions-1:0] collar_macro_rd_en;
  logic [NumPartitions-1:0][Positions-1:0] collar_macro_wr_en;

  `WKL_GLS_TOP dut (
      .clk_core               (clk_core),
      .rst_core_n             (rst_core_n),
      .pll_lock               (pll_lock),
      .soc_lbist_abort        (soc_lbist_abort),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_pready             (apb_pready),
      .apb_prdata             (apb_prdata),
      .apb_pslverr            (apb_pslverr),
      .lbist_chain_scan_in    (lbist_chain_scan_in),
      .chain_lbist_scan_out   (chain_lbist_scan_out),
      .lbist_part_clk         (lbist_part_clk),
      .lbist_part_se          (lbist_part_se),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_hold  (lbist_part_macro_hold),
      .lbist_part_macro_wblock(lbist_part_macro_wblock),
      .lbist_clu_pe_clk_force (lbist_clu_pe_clk_force),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_soc_busy         (lbist_soc_busy),
      .lbist_soc_fence        (lbist_soc_fence),
      .lbist_soc_irq          (lbist_soc_irq),
      .lbist_mem_active       (lbist_mem_active),
      .lbist_mem_cmd          (lbist_mem_cmd),
      .mem_lbist_fail         (mem_lbist_fail),
      .lbist_mem_chain        (lbist_mem_chain),
      .mem_lbist_chain        (mem_lbist_chain),
      .rst_axi_n              (rst_axi_n),
      .lbist_axi_arvalid      (lbist_axi_arvalid),
      .lbist_axi_araddr       (lbist_axi_araddr),
      .lbist_axi_arlen        (lbist_axi_arlen),
      .lbist_axi_arsize       (lbist_axi_arsize),
      .lbist_axi_arburst      (lbist_axi_arburst),
      .lbist_axi_arid         (lbist_axi_arid),
      .lbist_axi_arcache      (lbist_axi_arcache),
      .lbist_axi_arprot       (lbist_axi_arprot),
      .axi_lbist_arready      (axi_lbist_arready),
      .axi_lbist_rvalid       (axi_lbist_rvalid),
      .axi_lbist_rdata        (axi_lbist_rdata),
      .axi_lbist_rresp        (axi_lbist_rresp),
      .axi_lbist_rlast        (axi_lbist_rlast),
      .axi_lbist_rid          (axi_lbist_rid),
      .lbist_axi_rready       (lbist_axi_rready),
`ifdef WKL_GLS_HYBRID
      .tck                    (tck),
      .trst_n                 (trst_n),
      .tms                    (tms),
      .tdi                    (tdi),
      .tdo                    (tdo),
      .tdo_en                 (tdo_en),
      .tester_lbist_chan      (tester_lbist_chan),
      .lbist_tester_chan      (lbist_tester_chan),
      .lbist_tester_strobe    (lbist_tester_strobe),
`endif
      .lbist_soc_alarm        (lbist_soc_alarm)
  );

`ifndef WKL_GLS_HYBRID
  // The in-system build has no TAP or channel outputs
  assign tdo = 1'b0;
  assign tdo_en = 1'b0;
  assign lbist_tester_chan = '0;
  assign lbist_tester_strobe = 1'b0;
`endif

  // Collar sizes per class and position as in the harness, depth 0 for none
  function automatic int unsigned collar_depth(bit shared, int position);
    if (shared) begin
      case (position)
        0: return 64;
        3: return 48;
        default: return 0;
      endcase
    end
    case (position)
      0: return 32;
      1: return 12;
      2: return 24;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned collar_width(bit shared, int position);
    if (shared) return 64;
    return position == 2 ? 32 : 16;
  endfunction

  function automatic int unsigned collar_words_per_row(bit shared, int position);
    if (shared) return position == 0 ? 4 : 8;
    case (position)
      0: return 2;
      2: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned collar_spares(bit shared, int position);
    if (shared) return position == 0 ? 2 : 3;
    case (position)
      0: return 2;
      2: return 4;
      default: return 0;
    endcase
  endfunction

  // Collars of every partition behind the block's register stages. The accelerator is
  // idle and the macros return a fixed word, so that the collar's own flops are the only
  // unknowns.
  for (genvar partition = 0; partition < NumPartitions; partition++) begin : g_partition
    localparam bit Shared = partition == NumPartitions - 1;

    logic       [Positions-1:0] active;
    mem_cmd_t                   command;
    mem_chain_t                 chain_control;
    logic       [  Positions:0] chain;
    logic       [Positions-1:0] fails;

    wkl_tb_stages #(
        .WIDTH ($bits(mem_cmd_t) + Positions + $bits(mem_chain_t)),
        .STAGES(MBIST_STAGES_DEFAULT)
    ) u_out_stages (
        .clk(lbist_part_clk[partition]),
        .rst_n(rst_core_n),
        .data_in({
          lbist_mem_cmd[partition*MemCmdWidth+:MemCmdWidth],
          lbist_mem_active[partition*Positions+:Positions],
          lbist_mem_chain[partition*4+:4]
        }),
        .data_out({command, active, chain_control})
    );

    wkl_tb_stages #(
        .WIDTH (Positions + 1),
        .STAGES(MBIST_STAGES_DEFAULT)
    ) u_back_stages (
        .clk     (lbist_part_clk[partition]),
        .rst_n   (rst_core_n),
        .data_in ({fails, chain[Positions]}),
        .data_out({mem_lbist_fail[partition*Positions+:Positions], mem_lbist_chain[partition]})
    );

    assign chain[0] = chain_control.data;

    for (genvar position = 0; position < Positions; position++) begin : g_position
      localparam int unsigned Depth = collar_depth(Shared, position);

      if (Depth == 0) begin : g_empty
        assign fails[position] = 1'b0;
        assign chain[position+1] = chain[position];
        assign collar_fail[partition][position] = 1'b0;
        assign collar_chain[partition][position] = 1'b0;
        assign collar_macro_rd_en[partition][position] = 1'b0;
        assign collar_macro_wr_en[partition][position] = 1'b0;
      end else begin : g_collar
        localparam int unsigned Width = collar_width(Shared, position);
        localparam int unsigned AddrWidth = $clog2(Depth);

        mem_chain_t                 collar_chain_control;
        logic       [    Width-1:0] acc_rd_data;
        logic       [AddrWidth-1:0] macro_rd_addr;
        logic       [AddrWidth-1:0] macro_wr_addr;
        logic       [    Width-1:0] macro_wr_data;

        assign collar_chain_control = {
          chain_control.capture, chain_control.update, chain_control.shift, chain[position]
        };
        assign collar_fail[partition][position] = fails[position];
        assign collar_chain[partition][position] = chain[position+1];

        wkl_mbist_collar #(
            .DEPTH        (Depth),
            .WIDTH        (Width),
            .SINGLE_PORT  (Shared),
            .WORDS_PER_ROW(collar_words_per_row(Shared, position)),
            .SPARES       (collar_spares(Shared, position)),
            .POSITION     (position)
        ) u_collar (
            .clk              (lbist_part_clk[partition]),
            .rst_core_n       (rst_core_n),
            .rst_por_n        (collar_por_n),
            .lbist_mem_active (active[position]),
            .lbist_mem_cmd    (command),
            .mem_lbist_fail   (fails[position]),
            .lbist_mem_chain  (collar_chain_control),
            .mem_lbist_chain  (chain[position+1]),
            .acc_mem_rd_en    (acc_collar_rd_en),
            .acc_mem_rd_addr  (AddrWidth'(position)),
            .mem_acc_rd_data  (acc_rd_data),
            .acc_mem_wr_en    (acc_collar_wr_en),
            .acc_mem_wr_addr  (AddrWidth'(partition)),
            .acc_mem_wr_data  (Width'(64'h96E1_3C5A_0F96_A5C3)),
            .mem_macro_rd_en  (collar_macro_rd_en[partition][position]),
            .mem_macro_rd_addr(macro_rd_addr),
            .macro_mem_rd_data(Width'(64'h5A3C_E196_A5C3_0F96)),
            .mem_macro_wr_en  (collar_macro_wr_en[partition][position]),
            .mem_macro_wr_addr(macro_wr_addr),
            .mem_macro_wr_data(macro_wr_data)
        );
      end
    end
  end

  int errors;
  int samples;

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxMessages) $display("FAIL gls_reset %s: %s at %0t", BuildName, message, $time);
  endtask

  // Known outputs
  task automatic check_known(input string phase);
    if ($isunknown(apb_pready)) fail({"apb_pready unknown ", phase});
    if ($isunknown(apb_prdata)) fail({"apb_prdata unknown ", phase});
    if ($isunknown(apb_pslverr)) fail({"apb_pslverr unknown ", phase});
    if ($isunknown(lbist_chain_scan_in)) fail({"lbist_chain_scan_in unknown ", phase});
    if ($isunknown(lbist_part_se)) fail({"lbist_part_se unknown ", phase});
    if ($isunknown(lbist_part_rst_n)) fail({"lbist_part_rst_n unknown ", phase});
    if ($isunknown(lbist_part_iso)) fail({"lbist_part_iso unknown ", phase});
    if ($isunknown(lbist_part_macro_hold)) fail({"lbist_part_macro_hold unknown ", phase});
    if ($isunknown(lbist_part_macro_wblock)) fail({"lbist_part_macro_wblock unknown ", phase});
    if ($isunknown(lbist_clu_pe_clk_force)) fail({"lbist_clu_pe_clk_force unknown ", phase});
    if ($isunknown(lbist_acc_quiesce_req)) fail({"lbist_acc_quiesce_req unknown ", phase});
    if ($isunknown(wrap_soc_out)) fail({"wrap_soc_out unknown ", phase});
    if ($isunknown(wrap_acc_in)) fail({"wrap_acc_in unknown ", phase});
    if ($isunknown(lbist_soc_busy)) fail({"lbist_soc_busy unknown ", phase});
    if ($isunknown(lbist_soc_fence)) fail({"lbist_soc_fence unknown ", phase});
    if ($isunknown(lbist_soc_irq)) fail({"lbist_soc_irq unknown ", phase});
    if ($isunknown(lbist_soc_alarm)) fail({"lbist_soc_alarm unknown ", phase});
    if ($isunknown(lbist_mem_active)) fail({"lbist_mem_active unknown ", phase});
    if ($isunknown(lbist_mem_cmd)) fail({"lbist_mem_cmd unknown ", phase});
    if ($isunknown(lbist_mem_chain)) fail({"lbist_mem_chain unknown ", phase});
    if ($isunknown(lbist_axi_arvalid)) fail({"lbist_axi_arvalid unknown ", phase});
    if ($isunknown(lbist_axi_araddr)) fail({"lbist_axi_araddr unknown ", phase});
    if ($isunknown(lbist_axi_arlen)) fail({"lbist_axi_arlen unknown ", phase});
    if ($isunknown(lbist_axi_arsize)) fail({"lbist_axi_arsize unknown ", phase});
    if ($isunknown(lbist_axi_arburst)) fail({"lbist_axi_arburst unknown ", phase});
    if ($isunknown(lbist_axi_arid)) fail({"lbist_axi_arid unknown ", phase});
    if ($isunknown(lbist_axi_arcache)) fail({"lbist_axi_arcache unknown ", phase});
    if ($isunknown(lbist_axi_arprot)) fail({"lbist_axi_arprot unknown ", phase});
    if ($isunknown(lbist_axi_rready)) fail({"lbist_axi_rready unknown ", phase});
    if ($isunknown(tdo)) fail({"tdo unknown ", phase});
    if ($isunknown(tdo_en)) fail({"tdo_en unknown ", phase});
    if ($isunknown(lbist_tester_chan)) fail({"lbist_tester_chan unknown ", phase});
    if ($isunknown(lbist_tester_strobe)) fail({"lbist_tester_strobe unknown ", phase});
    if ($isunknown(collar_fail)) fail({"collar mem_lbist_fail unknown ", phase});
    if ($isunknown(collar_chain)) fail({"collar mem_lbist_chain unknown ", phase});
    if ($isunknown(collar_macro_rd_en)) fail({"collar mem_macro_rd_en unknown ", phase});
    if ($isunknown(collar_macro_wr_en)) fail({"collar mem_macro_wr_en unknown ", phase});
    for (int partition = 0; partition < NumPartitions; partition++) begin
      if (lbist_part_clk[partition] !== 1'b0 && lbist_part_clk[partition] !== clk_core)
        fail($sformatf("lbist_part_clk[%0d] is %b with clk_core %b %s", partition,
                       lbist_part_clk[partition], clk_core, phase));
    end
    samples++;
  endtask

  // Valid bit of each partition's collar command, its top bit
  function automatic logic [NumPartitions-1:0] command_valid();
    for (int partition = 0; partition < NumPartitions; partition++) begin
      command_valid[partition] = lbist_mem_cmd[partition*MemCmdWidth+MemCmdWidth-1];
    end
  endfunction

  // Rising edges of clk_core since rst_axi_n rose, up to the edge that starts the drain
  // stage's first cycle out of reset
  int axi_edges;

  always @(posedge clk_core or negedge rst_axi_n) begin
    if (!rst_axi_n) axi_edges <= 0;
    else if (axi_edges < AxiReleaseEdges) axi_edges <= axi_edges + 1;
  end

  function automatic logic rready_expected();
    return rst_axi_n === 1'b1 && axi_edges >= AxiReleaseEdges;
  endfunction

  // Reset values of the interface specification, which hold until a session starts.
  // The APB outputs are checked only while rst_core_n is low.
  task automatic check_values(input string phase);
    if (apb_pready !== 1'b0) fail({"apb_pready not 0 ", phase});
    if (apb_prdata !== '0) fail({"apb_prdata not 0 ", phase});
    if (apb_pslverr !== 1'b0) fail({"apb_pslverr not 0 ", phase});
    if (lbist_chain_scan_in !== '0) fail({"lbist_chain_scan_in not 0 ", phase});
    if (lbist_part_clk !== {NumPartitions{clk_core}}) fail({"lbist_part_clk not running ", phase});
    if (lbist_part_se !== '0) fail({"lbist_part_se not 0 ", phase});
    if (lbist_part_rst_n !== '1) fail({"lbist_part_rst_n not released ", phase});
    if (lbist_part_iso !== '0) fail({"lbist_part_iso not 0 ", phase});
    if (lbist_part_macro_hold !== '0) fail({"lbist_part_macro_hold not 0 ", phase});
    if (lbist_part_macro_wblock !== '0) fail({"lbist_part_macro_wblock not 0 ", phase});
    if (lbist_clu_pe_clk_force !== '0) fail({"lbist_clu_pe_clk_force not 0 ", phase});
    if (lbist_acc_quiesce_req !== 1'b0) fail({"lbist_acc_quiesce_req not 0 ", phase});
    if (wrap_soc_out !== acc_wrap_out) fail({"wrap_soc_out not transparent ", phase});
    if (wrap_acc_in !== soc_wrap_in) fail({"wrap_acc_in not transparent ", phase});
    if (lbist_soc_busy !== 1'b0) fail({"lbist_soc_busy not 0 ", phase});
    if (lbist_soc_fence !== '0) fail({"lbist_soc_fence not 0 ", phase});
    if (lbist_soc_irq !== 1'b0) fail({"lbist_soc_irq not 0 ", phase});
    if (lbist_soc_alarm !== '0) fail({"lbist_soc_alarm not 0 ", phase});
    if (lbist_mem_active !== '0) fail({"lbist_mem_active not 0 ", phase});
    if (command_valid() !== '0) fail({"lbist_mem_cmd valid bits not 0 ", phase});
    if (lbist_mem_cmd !== '0) fail({"lbist_mem_cmd not 0 ", phase});
    if (lbist_mem_chain !== '0) fail({"lbist_mem_chain not 0 ", phase});
    if (lbist_axi_arvalid !== 1'b0) fail({"lbist_axi_arvalid not 0 ", phase});
    if (lbist_axi_araddr !== '0) fail({"lbist_axi_araddr not 0 ", phase});
    if (lbist_axi_arlen !== '0) fail({"lbist_axi_arlen not 0 ", phase});
    if (lbist_axi_arsize !== 3'd3) fail({"lbist_axi_arsize not 3 ", phase});
    if (lbist_axi_arburst !== 2'd1) fail({"lbist_axi_arburst not 1 ", phase});
    if (lbist_axi_arid !== '0) fail({"lbist_axi_arid not 0 ", phase});
    if (lbist_axi_arcache !== '0) fail({"lbist_axi_arcache not 0 ", phase});
    if (lbist_axi_arprot !== '0) fail({"lbist_axi_arprot not 0 ", phase});
    if (lbist_axi_rready !== rready_expected())
      fail($sformatf("lbist_axi_rready %b, expected %b %s", lbist_axi_rready, rready_expected(), phase));
    if (tdo !== 1'b0) fail({"tdo not 0 ", phase});
    if (tdo_en !== 1'b0) fail({"tdo_en not 0 ", phase});
    if (lbist_tester_chan !== '0) fail({"lbist_tester_chan not 0 ", phase});
    if (lbist_tester_strobe !== 1'b0) fail({"lbist_tester_strobe not 0 ", phase});
    if (collar_fail !== '0) fail({"collar mem_lbist_fail not 0 ", phase});
    if (collar_macro_rd_en !== '0) fail({"collar mem_macro_rd_en not 0 ", phase});
    if (collar_macro_wr_en !== '0) fail({"collar mem_macro_wr_en not 0 ", phase});
  endtask

  // Clocks start low and stopped
  logic clocks_on;

  initial begin
    clk_core = 1'b0;
    wait (clocks_on);
    forever #(CoreHalfPeriod) clk_core = ~clk_core;
  end

  initial begin
    tck = 1'b0;
    wait (clocks_on);
    #(TckOffset);
    forever #(TckHalfPeriod) tck = ~tck;
  end

  // Both checks in both phases of clk_core, for a number of cycles
  task automatic check_cycles(input int cycles, input string phase);
    repeat (cycles) begin
      @(posedge clk_core);
      #(CoreHalfPeriod / 2);
      check_known({phase, ", clk_core high"});
      check_values({phase, ", clk_core high"});
      @(negedge clk_core);
      #(CoreHalfPeriod / 2);
      check_known({phase, ", clk_core low"});
      check_values({phase, ", clk_core low"});
    end
  endtask

  initial begin
    errors = 0;
    samples = 0;
    clocks_on = 1'b0;

    // Inputs at defined values, APB and accelerator idle, TAP held in Test-Logic-Reset
    // by TMS
    rst_core_n = 1'b0;
    rst_axi_n = 1'b0;
    trst_n = 1'b0;
    collar_por_n = 1'b0;
    pll_lock = 1'b1;
    soc_lbist_abort = 1'b0;
    acc_collar_rd_en = 1'b0;
    acc_collar_wr_en = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    chain_lbist_scan_out = {(NumChains / 32) {32'h6D2B_79F4}};
    acc_lbist_quiesce_ack = 1'b0;
    acc_wrap_out = AccOutValue;
    soc_wrap_in = SocInValue;
    tms = 1'b1;
    tdi = 1'b0;
    tester_lbist_chan = '0;
    axi_lbist_arready = 1'b0;
    axi_lbist_rvalid = 1'b0;
    axi_lbist_rdata = '0;
    axi_lbist_rresp = '0;
    axi_lbist_rlast = 1'b0;
    axi_lbist_rid = '0;

    // Resets low with the clocks stopped, then running
    #(10ns);
    clocks_on = 1'b1;
    repeat (ResetCycles) @(posedge clk_core);
    repeat (2) @(posedge tck);

    // Reset values at the end of reset, in both clock phases
    repeat (2) begin
      @(posedge clk_core);
      #(CoreHalfPeriod / 2);
      check_known("in reset, clk_core high");
      check_values("in reset, clk_core high");
      @(negedge clk_core);
      #(CoreHalfPeriod / 2);
      check_known("in reset, clk_core low");
      check_values("in reset, clk_core low");
    end

    // Release the resets in the low phase of their clocks, the collars' power-on reset
    // first and the bus reset last. The bus reset gets its own release, because the
    // interconnect leaves reset on its own schedule.
    @(negedge tck);
    trst_n = 1'b1;
    @(negedge clk_core);
    collar_por_n = 1'b1;
    repeat (PorLeadCycles) @(negedge clk_core);
    rst_core_n = 1'b1;
    fork
      begin
        repeat (AxiLagCycles) @(negedge clk_core);
        rst_axi_n = 1'b1;
      end
    join_none

    // Known outputs and functional values after reset
    check_cycles(CheckCycles, "after reset");

    // Bus reset alone, with rst_core_n high. The read master returns to its reset values
    // and the rest of the block must not move.
    @(negedge clk_core);
    rst_axi_n = 1'b0;
    check_cycles(BusResetCycles, "in bus reset");

    @(negedge clk_core);
    rst_axi_n = 1'b1;
    check_cycles(CheckCycles / 4, "after bus reset");

    // One read of ID, which must complete in exactly three cycles
    @(negedge clk_core);
    apb_psel = 1'b1;
    apb_paddr = IdOffset;
    @(negedge clk_core);
    apb_penable = 1'b1;
    #(CoreHalfPeriod / 2);
    if (apb_pready !== 1'b0) fail("apb_pready not 0 in the wait cycle of the ID read");
    @(negedge clk_core);
    if (apb_pready !== 1'b1) fail("apb_pready not 1 in the third cycle of the ID read");
    if (apb_prdata !== IdValue) fail("apb_prdata not the ID value");
    if (apb_pslverr !== 1'b0) fail("apb_pslverr set on the ID read");
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk_core);
    if (apb_pready !== 1'b0 || apb_prdata !== '0) fail("APB response not 0 after the ID read");

    if (errors == 0) begin
      $display("PASS gls_reset %s: every block and collar output checked known and at its reset value in %0d samples",
               BuildName, samples);
      $finish;
    end else begin
      $display("FAIL gls_reset %s: %0d errors in %0d samples", BuildName, errors, samples);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(10ns + 2 * CoreHalfPeriod * (ResetCycles + PorLeadCycles + 3 * CheckCycles + BusResetCycles + 64)
      + 8 * TckHalfPeriod);
    $display("FAIL gls_reset %s: watchdog", BuildName);
    $fatal(1);
  end

endmodule
