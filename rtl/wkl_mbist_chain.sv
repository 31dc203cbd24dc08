// Repair-chain access of the selected partition
//
// A register write loads the request, and from the next edge the partition's control
// register carries the capture or update pulse, or 32 shifts with one data bit each. The
// chain outputs of every partition are registered on every edge, and the bit of the
// selected partition joins the result word a round trip after its shift left. One busy
// counter times the whole access, so busy, the shifts and the result all follow it.

module wkl_mbist_chain
  import wkl_pkg::*;
#(
    parameter int unsigned STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              regs_chain_capture,
    input  logic                              regs_chain_update,
    input  logic                              regs_chain_shift,
    input  partition_t                        regs_chain_partition,
    input  logic       [CHAIN_WORD_WIDTH-1:0] regs_chain_data,
    output mem_chain_t [  NUM_PARTITIONS-1:0] lbist_mem_chain,
    input  logic       [  NUM_PARTITIONS-1:0] mem_lbist_chain,
    output logic                              chain_busy,
    output logic       [CHAIN_WORD_WIDTH-1:0] chain_data
);

  // Busy from the write's edge W to W + K + 3 for a pulse and to W + 2K + 34 for a shift
  localparam int unsigned PulseBusy = STAGES + 3;
  localparam int unsigned ShiftBusy = 2 * STAGES + CHAIN_WORD_WIDTH + 2;
  localparam int unsigned CountWidth = $clog2(ShiftBusy + 1);
  localparam int unsigned BitCountWidth = $clog2(CHAIN_WORD_WIDTH + 1);

  typedef logic [CountWidth-1:0] count_t;

  logic request;
  logic [CountWidth-1:0] busy_count_q;
  logic capture_q;
  logic update_q;
  logic shifting_q;
  logic [BitCountWidth-1:0] shifts_left_q;
  logic [CHAIN_WORD_WIDTH-1:0] shift_out_q;
  partition_t partition_q;

  assign request = regs_chain_capture || regs_chain_update || regs_chain_shift;

  // Busy counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else if (request || (busy_count_q != '0)) begin
      busy_count_q <= request ? (regs_chain_shift ? count_t'(ShiftBusy) : count_t'(PulseBusy)) :
          busy_count_q - 1'b1;
    end
  end

  // Request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
      update_q  <= 1'b0;
    end else begin
      capture_q <= regs_chain_capture;
      update_q  <= regs_chain_update;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifting_q <= 1'b0;
      shifts_left_q <= '0;
    end else if (request || shifting_q) begin
      shifting_q <= request ? regs_chain_shift : (shifts_left_q != BitCountWidth'(1));
      shifts_left_q <= request ? BitCountWidth'(CHAIN_WORD_WIDTH) : shifts_left_q - 1'b1;
    end
  end

  // The request fields are written with the request, before the access reads them
  always_ff @(posedge clk) begin
    if (request) begin
      partition_q <= regs_chain_partition;
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      shift_out_q <= regs_chain_data;
    end else if (shifting_q) begin
      shift_out_q <= shift_out_q >> 1;
    end
  end

  // Control registers, one per partition
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_chain_out
    mem_chain_t chain_next;
    mem_chain_t chain_q;
    logic selected;

    assign selected = (partition_q == partition_t'(partition));

    always_comb begin
      chain_next = '0;
      if (selected) begin
        chain_next.capture = capture_q;
        chain_next.update = update_q;
        chain_next.shift = shifting_q;
        chain_next.data = shifting_q && shift_out_q[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_q <= '0;
      end else begin
        chain_q <= chain_next;
      end
    end

    assign lbist_mem_chain[partition] = chain_q;
  end

  // Returning bits
  // Out bit j is in the input register on edge W + 2K + 2 + j and joins the result word
  // on the next edge, while the busy count runs from 32 down to 1.
  logic [NUM_PARTITIONS-1:0] chain_in_q;
  logic sample;
  logic returning_q;
  logic [CHAIN_WORD_WIDTH-2:0] shift_in_q;
  logic [CHAIN_WORD_WIDTH-1:0] result_q;
  logic [CHAIN_WORD_WIDTH-1:0] shift_in_next;
  logic selected_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_in_q <= '0;
    end else begin
      chain_in_q <= mem_lbist_chain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returning_q <= 1'b0;
    end else if (request) begin
      returning_q <= regs_chain_shift;
    end
  end

  assign sample = returning_q && (busy_count_q != '0) &&
      (busy_count_q <= count_t'(CHAIN_WORD_WIDTH));
  assign selected_in = (int'(partition_q) < NUM_PARTITIONS) && chain_in_q[partition_q];
  assign shift_in_next = {selected_in, shift_in_q};

  always_ff @(posedge clk) begin
    if (sample) begin
      shift_in_q <= shift_in_next[CHAIN_WORD_WIDTH-1:1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (sample && (busy_count_q == count_t'(1))) begin
      result_q <= shift_in_next;
    end
  end

  assign chain_busy = (busy_count_q != '0);
  assign chain_data = result_q;

endmodule
