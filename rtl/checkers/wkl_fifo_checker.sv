// Bound checker for wkl_fifo
module wkl_fifo_checker #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    push,
    input logic [       WIDTH-1:0] push_data,
    input logic                    pop,
    input logic                    full,
    input logic                    empty,
    input logic [  CountWidth-1:0] count_q,
    input logic [PointerWidth-1:0] write_pointer_q,
    input logic [PointerWidth-1:0] read_pointer_q,
    input logic [       WIDTH-1:0] storage_q      [DEPTH],
    input logic [       WIDTH-1:0] pop_data
);

  localparam int unsigned FullCount = DEPTH;

  // Reference acceptance from the ports and the count alone
  logic expected_pop;
  logic expected_push;
  int unsigned expected_count_next;
  int unsigned pointer_distance;
  int unsigned count_modulo;

  assign expected_pop = pop && (count_q != 0) && !clear;
  assign expected_push = push && ((count_q != CountWidth'(FullCount)) || expected_pop) && !clear;
  assign expected_count_next = clear ? 0 : int'(count_q) + int'(expected_push) - int'(expected_pop);
  assign pointer_distance = (write_pointer_q >= read_pointer_q) ?
      int'(write_pointer_q) - int'(read_pointer_q) :
      int'(write_pointer_q) + DEPTH - int'(read_pointer_q);
  assign count_modulo = (int'(count_q) == FullCount) ? 0 : int'(count_q);

  // Count bounds and flags
  count_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= FullCount);

  full_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) full == (int'(count_q) == FullCount));

  empty_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count_q == 0));

  pointers_match_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_distance == count_modulo);

  // Count update, overflow and underflow
  count_update_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> int'(count_q) == $past(
      expected_count_next
  ));

  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) full && push && !pop && !clear |=> full);

  no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) empty && pop && !push |=> empty);

  clear_empties_a :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty && write_pointer_q == '0);

  // Head entry holds until popped or cleared
  head_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop && !clear |=> $stable(
      pop_data
  ));

  // Shadow queue
  // The shadow keeps its head in entry 0 and shifts on every pop, so it shares no
  // pointer arithmetic with the FIFO. It follows the acceptance rules from its own
  // count.
  logic [WIDTH-1:0] shadow_q[DEPTH];
  logic [WIDTH-1:0] shadow_next[DEPTH];
  int unsigned shadow_count_q;
  int unsigned shadow_count_next;
  logic shadow_pop;
  logic shadow_push;

  assign shadow_pop  = pop && (shadow_count_q != 0) && !clear;
  assign shadow_push = push && ((shadow_count_q != FullCount) || shadow_pop) && !clear;

  always_comb begin
    shadow_next = shadow_q;
    shadow_count_next = shadow_count_q;
    if (clear) begin
      shadow_count_next = 0;
    end else begin
      if (shadow_pop) begin
        for (int entry = 1; entry < DEPTH; entry++) begin
          shadow_next[entry-1] = shadow_q[entry];
        end
        shadow_count_next = shadow_count_next - 1;
      end
      if (shadow_push) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (entry == shadow_count_next) begin
            shadow_next[entry] = push_data;
          end
        end
        shadow_count_next = shadow_count_next + 1;
      end
    end
  end

  // Entries are written before they are read, as in the FIFO
  always_ff @(posedge clk) begin
    shadow_q <= shadow_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= 0;
    end else begin
      shadow_count_q <= shadow_count_next;
    end
  end

  // Storage slot of every shadow entry
  logic [DEPTH-1:0] slot_matches;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      int unsigned slot;
      slot = int'(read_pointer_q) + entry;
      if (slot >= DEPTH) begin
        slot = slot - DEPTH;
      end
      slot_matches[entry] = (entry >= shadow_count_q) || (storage_q[slot] == shadow_q[entry]);
    end
  end

  // Order and data against the shadow
  shadow_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) == shadow_count_q);

  head_matches_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> pop_data == shadow_q[0]);

  storage_matches_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n) slot_matches == '1);

  // Handshake inputs known out of reset
  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, push, pop}));

endmodule

bind wkl_fifo wkl_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) fifo_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .push           (push),
    .push_data      (push_data),
    .pop            (pop),
    .full           (full),
    .empty          (empty),
    .count_q        (count_q),
    .write_pointer_q(write_pointer_q),
    .read_pointer_q (read_pointer_q),
    .storage_q      (storage_q),
    .pop_data       (pop_data)
);
