// Behavioural macros behind real collars in every partition
//
// Cluster positions 0, 1 and 2 hold the filter, ifmap and psum register files, and
// shared positions 0 and 3 hold two global-buffer banks. Words are 16 bits as in the
// accelerator, with 32-bit partial sums as in the reference cluster and 64-bit buffer
// banks, and the depths (32, 12, 24, 64 and 48) are kept small so that sessions stay
// short. Every collar path has MBIST_STAGES register stages on its partition clock. The
// cluster macros run behind a model of the PE data-gating clock gate, which a test can
// hold closed. One functional access per cycle reaches the collar that the harness
// selects, behind the partition's write block.
module wkl_tb_memories
  import wkl_pkg::*;
#(
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                                                  clk_core,
    input  logic                                                  rst_core_n,
    input  logic       [ NUM_PARTITIONS-1:0]                      part_clk,
    input  logic       [ NUM_PARTITIONS-1:0]                      part_macro_wblock,
    input  logic       [   NUM_CLUSTERS-1:0]                      pe_clk_force,
    input  logic       [ NUM_PARTITIONS-1:0]                      collar_por_n,
    input  logic       [   NUM_CLUSTERS-1:0]                      pe_gate_closed,
    // Collar paths at the block
    input  logic       [ NUM_PARTITIONS-1:0][MBIST_POSITIONS-1:0] lbist_mem_active,
    input  mem_cmd_t   [ NUM_PARTITIONS-1:0]                      lbist_mem_cmd,
    output logic       [ NUM_PARTITIONS-1:0][MBIST_POSITIONS-1:0] mem_lbist_fail,
    input  mem_chain_t [ NUM_PARTITIONS-1:0]                      lbist_mem_chain,
    output logic       [ NUM_PARTITIONS-1:0]                      mem_lbist_chain,
    // Functional access
    input  logic                                                  func_valid,
    input  logic                                                  func_write,
    input  partition_t                                            func_partition,
    input  position_t                                             func_position,
    input  mem_addr_t                                             func_addr,
    input  logic       [MBIST_MAX_WIDTH-1:0]                      func_write_data,
    output logic       [MBIST_MAX_WIDTH-1:0]                      func_read_data
);

  // Collar sizes per class and position, depth 0 for none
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

  // Stuck spare bits set from C++. The collar has no fault hook of its own, so the hooked
  // bits of each spare word are forced on the collar's spare storage. Only three bits per
  // word are hooked (one that moves with the partition and the spare, and the lowest and
  // highest bits) to keep the harness build short, since Verilator gives every forced bit
  // code of its own. The fault list is read again whenever its version changes, which is
  // looked up once per cycle.
  import "DPI-C" function void wkl_spare_hook(
    input int id,
    input int spare,
    input int slot,
    input int bit_index
  );
  import "DPI-C" function int wkl_spare_fault_version();
  import "DPI-C" function int wkl_spare_stuck(
    input int id,
    input int spare,
    input int slot,
    input int version
  );

  int spare_fault_version;

  always_ff @(posedge clk_core) spare_fault_version <= wkl_spare_fault_version();

  // Selected collar of a functional read, for the data one cycle later
  partition_t read_partition_q;
  position_t  read_position_q;

  always_ff @(posedge clk_core) begin
    if (func_valid && !func_write) begin
      read_partition_q <= func_partition;
      read_position_q  <= func_position;
    end
  end

  logic [NUM_PARTITIONS-1:0][MBIST_POSITIONS-1:0][MBIST_MAX_WIDTH-1:0] read_data;

  assign func_read_data = read_data[read_partition_q][read_position_q];

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    localparam bit Shared = partition == NUM_PARTITIONS - 1;

    logic       [MBIST_POSITIONS-1:0] active;
    mem_cmd_t                         command;
    logic       [MBIST_POSITIONS-1:0] fail;
    mem_chain_t                       chain_control;
    logic       [  MBIST_POSITIONS:0] chain;
    logic                             macro_clock_on;

    // Stages out and back
    wkl_tb_stages #(
        .WIDTH ($bits(mem_cmd_t) + MBIST_POSITIONS + $bits(mem_chain_t)),
        .STAGES(MBIST_STAGES)
    ) u_out_stages (
        .clk(part_clk[partition]),
        .rst_n(rst_core_n),
        .data_in({
          lbist_mem_cmd[partition], lbist_mem_active[partition], lbist_mem_chain[partition]
        }),
        .data_out({command, active, chain_control})
    );

    wkl_tb_stages #(
        .WIDTH (MBIST_POSITIONS + 1),
        .STAGES(MBIST_STAGES)
    ) u_back_stages (
        .clk     (part_clk[partition]),
        .rst_n   (rst_core_n),
        .data_in ({fail, chain[MBIST_POSITIONS]}),
        .data_out({mem_lbist_fail[partition], mem_lbist_chain[partition]})
    );

    // PE data-gating clock gate of the cluster macros, modelled as an enable on the macro
    // ports that is sampled as the gate's latch would sample it, so that the harness
    // keeps one clock per partition
    if (Shared) begin : g_shared_clock
      assign macro_clock_on = 1'b1;
    end else begin : g_pe_gate
      assign macro_clock_on = !pe_gate_closed[partition] || pe_clk_force[partition];
    end

    assign chain[0] = chain_control.data;

    for (genvar position = 0; position < MBIST_POSITIONS; position++) begin : g_position
      localparam int unsigned Depth = collar_depth(Shared, position);

      if (Depth == 0) begin : g_empty
        assign fail[position] = 1'b0;
        assign chain[position+1] = chain[position];
        assign read_data[partition][position] = '0;
      end else begin : g_collar
        localparam int unsigned Width = collar_width(Shared, position);
        localparam int unsigned AddrWidth = $clog2(Depth);
        localparam int MacroId = partition * MBIST_POSITIONS + position;
        localparam int unsigned Spares = collar_spares(Shared, position);

        mem_chain_t                 collar_chain;
        logic                       selected;
        logic                       acc_rd_en;
        logic                       acc_wr_en;
        logic       [    Width-1:0] acc_rd_data;
        logic                       macro_rd_en;
        logic       [AddrWidth-1:0] macro_rd_addr;
        logic       [    Width-1:0] macro_rd_data;
        logic                       macro_wr_en;
        logic       [AddrWidth-1:0] macro_wr_addr;
        logic       [    Width-1:0] macro_wr_data;

        assign collar_chain = {
          chain_control.capture, chain_control.update, chain_control.shift, chain[position]
        };
        assign selected = func_valid && func_partition == partition && func_position == position;
        assign acc_rd_en = selected && !func_write;
        assign acc_wr_en = selected && func_write && !part_macro_wblock[partition];
        assign read_data[partition][position] = MBIST_MAX_WIDTH'(acc_rd_data);

        wkl_mbist_collar #(
            .DEPTH        (Depth),
            .WIDTH        (Width),
            .SINGLE_PORT  (Shared),
            .WORDS_PER_ROW(collar_words_per_row(Shared, position)),
            .SPARES       (Spares),
            .POSITION     (position)
        ) u_collar (
            .clk              (part_clk[partition]),
            .rst_core_n       (rst_core_n),
            .rst_por_n        (collar_por_n[partition]),
            .lbist_mem_active (active[position]),
            .lbist_mem_cmd    (command),
            .mem_lbist_fail   (fail[position]),
            .lbist_mem_chain  (collar_chain),
            .mem_lbist_chain  (chain[position+1]),
            .acc_mem_rd_en    (acc_rd_en),
            .acc_mem_rd_addr  (func_addr[AddrWidth-1:0]),
            .mem_acc_rd_data  (acc_rd_data),
            .acc_mem_wr_en    (acc_wr_en),
            .acc_mem_wr_addr  (func_addr[AddrWidth-1:0]),
            .acc_mem_wr_data  (func_write_data[Width-1:0]),
            .mem_macro_rd_en  (macro_rd_en),
            .mem_macro_rd_addr(macro_rd_addr),
            .macro_mem_rd_data(macro_rd_data),
            .mem_macro_wr_en  (macro_wr_en),
            .mem_macro_wr_addr(macro_wr_addr),
            .mem_macro_wr_data(macro_wr_data)
        );

        // Spare stuck-at hooks. Slot 0 is the bit that moves with the partition and the
        // spare, slots 1 and 2 the lowest and highest bits when slot 0 is not on them.
        // A collar netlist (make gls) has no spare array to force, so it gets no hooks
        // and no spare fault can be set on it.
`ifndef WKL_GLS_COLLARS
        for (genvar spare = 0; spare < Spares; spare++) begin : g_spare
          localparam int MovingBit = (partition + 3 * spare) % Width;

          for (genvar slot = 0; slot < 3; slot++) begin : g_slot
            localparam int HookBit = slot == 0 ? MovingBit : slot == 1 ? 0 : Width - 1;

            if (slot == 0 || HookBit != MovingBit) begin : g_hook
              logic [1:0] stuck;

              initial wkl_spare_hook(MacroId, spare, slot, HookBit);

              assign stuck = 2'(wkl_spare_stuck(MacroId, spare, slot, spare_fault_version));

              always @(stuck) begin
                if (!stuck[1]) release u_collar.spare_word_q[spare][HookBit];
                else force u_collar.spare_word_q[spare][HookBit] = stuck[0];
              end
            end
          end
        end
`endif

        if (Shared) begin : g_bank
          wkl_tb_sram_1p #(
              .DEPTH   (Depth),
              .WIDTH   (Width),
              .MACRO_ID(MacroId)
          ) u_macro (
              .clk         (part_clk[partition]),
              .enable      (macro_clock_on && (macro_rd_en || macro_wr_en)),
              .write_enable(macro_wr_en),
              .address     (macro_wr_addr),
              .write_data  (macro_wr_data),
              .read_data   (macro_rd_data)
          );
        end else begin : g_regfile
          wkl_tb_regfile_1r1w #(
              .DEPTH   (Depth),
              .WIDTH   (Width),
              .MACRO_ID(MacroId)
          ) u_macro (
              .clk          (part_clk[partition]),
              .read_enable  (macro_clock_on && macro_rd_en),
              .read_address (macro_rd_addr),
              .read_data    (macro_rd_data),
              .write_enable (macro_clock_on && macro_wr_en),
              .write_address(macro_wr_addr),
              .write_data   (macro_wr_data)
          );
        end
      end
    end
  end

endmodule
