// Synchronous first-word fall-through FIFO in flops
//
// pop_data shows the head entry whenever empty is low. A push while full and
// a pop while empty are ignored, and the caller counts any dropped push. A
// push and a pop in the same cycle both take effect whenever the FIFO is
// neither empty nor full. When full, both still take effect and the pushed
// word goes into the slot that the pop frees. When empty, the pop is ignored
// and the push takes effect. A clear empties the FIFO at the next edge and wins
// over a push or pop in the same cycle.
module wkl_fifo #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  push,
    input  logic [     WIDTH-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     WIDTH-1:0] pop_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push_accept;
  logic pop_accept;

  // Status
  assign full = (count_q == FullCount);
  assign empty = (count_q == '0);
  assign count = count_q;

  assign pop_accept = pop && !empty && !clear;
  assign push_accept = push && (!full || pop_accept) && !clear;

  // Storage
  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage_q[write_pointer_q] <= push_data;
    end
  end

  // Head register
  // The head entry is kept in its own register, so that pop_data leaves a flop
  // and the status read path through the register file meets the clock at
  // layout. A pop loads the entry after the popped one, and a push into an
  // empty FIFO, or into one that a pop empties, loads the pushed word.
  logic [WIDTH-1:0] head_q;
  logic [PointerWidth-1:0] read_pointer_after_pop;
  logic head_load;

  assign read_pointer_after_pop = (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
  assign head_load = pop_accept || (push_accept && empty);

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= (push_accept && (empty || count_q == CountWidth'(1))) ? push_data
          : storage_q[read_pointer_after_pop];
    end
  end

  assign pop_data = head_q;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (clear || push_accept) begin
      write_pointer_q <= (clear || write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (clear || pop_accept) begin
      read_pointer_q <= clear ? '0 : read_pointer_after_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear || (push_accept != pop_accept)) begin
      count_q <= clear ? '0 : push_accept ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
