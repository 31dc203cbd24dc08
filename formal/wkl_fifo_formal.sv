// Formal harness for wkl_fifo
//
// One pushed word, chosen by the solver, is followed through the FIFO with a ghost
// count of the entries ahead of it. It must leave exactly when that count reaches zero
// and with its own data, which rules out a lost, duplicated or reordered word because
// the solver is free to pick any word. The pointer and storage invariants at the end
// make the properties inductive.
module wkl_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             track_start
);

  logic full;
  logic empty;
  logic [WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;

  wkl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Acceptance as specified at the ports
  logic pop_taken;
  logic push_taken;
  logic [CountWidth-1:0] count_expected;

  assign pop_taken = pop && !empty && !clear;
  assign push_taken = push && (!full || pop_taken) && !clear;
  assign count_expected = clear ? '0 : count + CountWidth'(push_taken) - CountWidth'(pop_taken);

  // Tracked word
  logic tracking_q;
  logic [WIDTH-1:0] tracked_data_q;
  logic [CountWidth-1:0] tracked_ahead_q;
  logic tracked_leaves;

  assign tracked_leaves = tracking_q && pop_taken && (tracked_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q      <= 1'b0;
      tracked_data_q  <= '0;
      tracked_ahead_q <= '0;
    end else if (clear || tracked_leaves) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_taken) begin
        tracked_ahead_q <= tracked_ahead_q - 1'b1;
      end
    end else if (track_start && push_taken) begin
      tracking_q      <= 1'b1;
      tracked_data_q  <= push_data;
      tracked_ahead_q <= count - CountWidth'(pop_taken);
    end
  end

  // Previous cycle
  logic past_valid_q;
  logic past_clear_q;
  logic [CountWidth-1:0] past_count_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q          <= 1'b0;
      past_clear_q          <= 1'b0;
      past_count_expected_q <= '0;
    end else begin
      past_valid_q          <= 1'b1;
      past_clear_q          <= clear;
      past_count_expected_q <= count_expected;
    end
  end

  // Count and flags
  always_comb begin
    if (rst_n) begin
      assert (count <= CountWidth'(DEPTH));
      assert (full == (count == CountWidth'(DEPTH)));
      assert (empty == (count == '0));
    end
  end

  always_comb begin
    if (rst_n && past_valid_q) begin
      assert (count == past_count_expected_q);
      if (past_clear_q) begin
        assert (empty);
      end
    end
  end

  // Nothing lost, duplicated or reordered
  always_comb begin
    if (rst_n && tracking_q) begin
      assert (tracked_ahead_q < count);
      if (tracked_ahead_q == '0) begin
        assert (!empty && pop_data == tracked_data_q);
      end
    end
  end

  // Invariants for induction
  logic [PointerWidth-1:0] pointer_distance;
  logic [PointerWidth-1:0] tracked_slot;

  assign pointer_distance = (u_fifo.write_pointer_q >= u_fifo.read_pointer_q) ?
      u_fifo.write_pointer_q - u_fifo.read_pointer_q :
      PointerWidth'(DEPTH - u_fifo.read_pointer_q + u_fifo.write_pointer_q);
  assign tracked_slot = (u_fifo.read_pointer_q + tracked_ahead_q >= DEPTH) ?
      PointerWidth'(u_fifo.read_pointer_q + tracked_ahead_q - DEPTH) :
      PointerWidth'(u_fifo.read_pointer_q + tracked_ahead_q);

  always_comb begin
    if (rst_n) begin
      assert (u_fifo.write_pointer_q < DEPTH && u_fifo.read_pointer_q < DEPTH);
      assert (pointer_distance == ((count == CountWidth'(DEPTH)) ? '0 : PointerWidth'(count)));
      if (tracking_q) begin
        assert (u_fifo.storage_q[tracked_slot] == tracked_data_q);
      end
    end
  end

endmodule
