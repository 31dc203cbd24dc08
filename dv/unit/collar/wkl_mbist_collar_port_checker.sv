// Port-level checker for wkl_mbist_collar against the reference model
//
// It sees only the collar's ports. The collar's outputs must match the model, and the
// repair rules are asserted on the model's state, which the outputs then stand for.
module wkl_mbist_collar_port_checker
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned WORDS_PER_ROW = 1,
    parameter int unsigned SPARES = MBIST_DEFAULT_SPARES,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned SpareSlots = (SPARES > 0) ? SPARES : 1
) (
    input logic                       clk,
    input logic                       rst_core_n,
    input logic                       rst_por_n,
    input logic                       lbist_mem_active,
    input mem_cmd_t                   lbist_mem_cmd,
    input logic                       mem_lbist_fail,
    input mem_chain_t                 lbist_mem_chain,
    input logic                       mem_lbist_chain,
    input logic                       acc_mem_rd_en,
    input logic       [AddrWidth-1:0] acc_mem_rd_addr,
    input logic       [    WIDTH-1:0] mem_acc_rd_data,
    input logic                       acc_mem_wr_en,
    input logic       [AddrWidth-1:0] acc_mem_wr_addr,
    input logic       [    WIDTH-1:0] acc_mem_wr_data,
    input logic                       mem_macro_rd_en,
    input logic       [AddrWidth-1:0] mem_macro_rd_addr,
    input logic       [    WIDTH-1:0] macro_mem_rd_data,
    input logic                       mem_macro_wr_en,
    input logic       [AddrWidth-1:0] mem_macro_wr_addr,
    input logic       [    WIDTH-1:0] mem_macro_wr_data
);

  logic fail_expected, fail_known, chain_expected, rd_check;
  logic [WIDTH-1:0] rd_expected;
  logic test_mode, test_wr_en, test_rd_needed;
  logic [AddrWidth-1:0] test_wr_addr, test_rd_addr;
  logic [WIDTH-1:0] test_wr_data;
  logic [SpareSlots-1:0] committed_valid, committed_retired, pending_valid, pending_retired;
  logic [SpareSlots-1:0][AddrWidth-1:0] committed_addr, pending_addr;
  logic [SpareSlots-1:0] starting_valid, spare_new, spare_confirmed, read_served;
  logic pass2_mark, status_fail, status_unrepairable, starting_duplicate, pending_duplicate;
  logic [WIDTH-1:0] first_bits;
  logic [2+WIDTH+SPARES*(AddrWidth+2)-1:0] segment;
  logic read_taken, read_failed, read_pass2, read_from_spare, commit_taken, update_taken;
  logic unknown_read;

  wkl_mbist_collar_ref #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .SINGLE_PORT  (SINGLE_PORT),
      .WORDS_PER_ROW(WORDS_PER_ROW),
      .SPARES       (SPARES)
  ) u_model (
      .*
  );

  logic any_reset;
  assign any_reset = !rst_core_n || !rst_por_n;

  // Outputs against the model
  fail_bit_a :
  assert property (@(posedge clk) disable iff (any_reset) fail_known |-> mem_lbist_fail == fail_expected);

  chain_out_a :
  assert property (@(posedge clk) disable iff (!rst_por_n) mem_lbist_chain == chain_expected);

  functional_read_data_a :
  assert property (@(posedge clk) disable iff (any_reset) rd_check |-> mem_acc_rd_data == rd_expected);

  functional_read_through_a :
  assert property (@(posedge clk) disable iff (any_reset)
      !test_mode |-> mem_macro_rd_en == acc_mem_rd_en &&
      (!acc_mem_rd_en || mem_macro_rd_addr == acc_mem_rd_addr));

  functional_write_through_a :
  assert property (@(posedge clk) disable iff (any_reset)
      !test_mode |-> mem_macro_wr_en == acc_mem_wr_en &&
      (!acc_mem_wr_en || (mem_macro_wr_addr == acc_mem_wr_addr && mem_macro_wr_data == acc_mem_wr_data)));

  test_write_a :
  assert property (@(posedge clk) disable iff (any_reset)
      test_mode |-> mem_macro_wr_en == test_wr_en &&
      (!test_wr_en || (mem_macro_wr_addr == test_wr_addr && mem_macro_wr_data == test_wr_data)));

  test_read_a :
  assert property (@(posedge clk) disable iff (any_reset)
      test_mode && test_rd_needed |-> mem_macro_rd_en && mem_macro_rd_addr == test_rd_addr);

  if (SINGLE_PORT) begin : g_single_port
    one_macro_port_a :
    assert property (@(posedge clk) disable iff (any_reset)
        !(mem_macro_rd_en && mem_macro_wr_en) &&
        (!(mem_macro_rd_en || mem_macro_wr_en) || mem_macro_rd_addr == mem_macro_wr_addr));
  end

  // Repair rules on the model
  // No address held by two spares, unless the starting repair already had two there
  no_address_on_two_spares_a :
  assert property (@(posedge clk) disable iff (any_reset) !starting_duplicate |-> !pending_duplicate);

  // No spare serves a read in the pass that allocated it
  new_spare_not_serving_pass1_a :
  assert property (@(posedge clk) disable iff (any_reset)
      read_taken && !read_pass2 |-> !(|(read_served & spare_new)) || !read_from_spare);

  // No commit without a clean second pass: a commit after a failing pass 2 changes
  // nothing, and a spare new in this session is committed only when pass 2 confirmed it
  commit_needs_clean_pass2_a :
  assert property (@(posedge clk) disable iff (any_reset) commit_taken |-> !status_unrepairable);

  commit_new_spare_confirmed_a :
  assert property (@(posedge clk) disable iff (any_reset)
      commit_taken |=> (committed_valid & spare_new) == (spare_new & spare_confirmed & {SpareSlots{pass2_mark}}));

  // A retired spare never comes back without the power-on reset or a chain update
  retired_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_por_n) !$past(
      update_taken
  ) && $past(
      rst_por_n
  ) |-> (committed_retired & $past(
      committed_retired
  )) == $past(
      committed_retired
  ));

  // Committed repair changes only on a commit or a chain update
  committed_changes_a :
  assert property (@(posedge clk) disable iff (!rst_por_n) $past(
      rst_por_n
  ) && !$past(
      commit_taken
  ) && !$past(
      update_taken
  ) |-> $stable(
      committed_valid
  ) && $stable(
      committed_retired
  ) && $stable(
      committed_addr
  ));

endmodule

bind wkl_mbist_collar wkl_mbist_collar_port_checker #(
    .DEPTH        (DEPTH),
    .WIDTH        (WIDTH),
    .SINGLE_PORT  (SINGLE_PORT),
    .WORDS_PER_ROW(WORDS_PER_ROW),
    .SPARES       (SPARES)
) u_port_checker (.*);
