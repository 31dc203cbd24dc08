// Bound checker for wkl_mbist_collar
module wkl_mbist_collar_checker
  import wkl_pkg::*;
#(
    parameter int unsigned SPARES = MBIST_DEFAULT_SPARES,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned ADDR_WIDTH = MBIST_ADDR_WIDTH,
    localparam int unsigned Slots = (SPARES > 0) ? SPARES : 1,
    localparam int unsigned EntryWidth = ADDR_WIDTH + 2
) (
    input logic                        clk,
    input logic                        rst_por_n,
    input logic                        session_rst_n,
    input logic                        lbist_mem_active,
    input logic                        mem_lbist_fail,
    input logic                        chain_update,
    input logic                        acc_mem_rd_en,
    input logic                        acc_mem_wr_en,
    input logic                        mem_macro_rd_en,
    input logic                        mem_macro_wr_en,
    input logic                        active_q,
    input logic                        command_valid_q,
    input logic                        test_read,
    input logic                        test_write,
    input logic                        start_command,
    input logic                        pass2_command,
    input logic                        query_command,
    input logic                        commit_command,
    input logic                        command_pass2,
    input logic                        read_hit,
    input logic [           Slots-1:0] match_rd,
    input logic [Slots*EntryWidth-1:0] pending,
    input logic [Slots*EntryWidth-1:0] committed,
    input logic [           Slots-1:0] start_valid_q,
    input logic [           Slots-1:0] new_q,
    input logic [           Slots-1:0] confirmed_q,
    input logic                        tag_2_read,
    input logic                        tag_3_read,
    input logic                        lost_q
);

  // Repair entries, laid out as address, retired and valid from the top
  logic [Slots-1:0] pending_valid;
  logic [Slots-1:0] pending_retired;
  logic [Slots-1:0] committed_valid;
  logic [Slots-1:0] committed_retired;
  logic [ADDR_WIDTH-1:0] pending_addr[Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      pending_valid[slot] = pending[slot*EntryWidth];
      pending_retired[slot] = pending[slot*EntryWidth+1];
      pending_addr[slot] = pending[slot*EntryWidth+2+:ADDR_WIDTH];
      committed_valid[slot] = committed[slot*EntryWidth];
      committed_retired[slot] = committed[slot*EntryWidth+1];
    end
  end

  // One test operation per cycle, and test operations only with the active level
  one_operation_per_cycle_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      (active_q || SINGLE_PORT) |-> !(mem_macro_rd_en && mem_macro_wr_en));

  command_needs_active_a :
  assert property (@(posedge clk) disable iff (!session_rst_n) command_valid_q |-> active_q);

  test_access_needs_active_a :
  assert property (@(posedge clk) disable iff (!session_rst_n) (test_read || test_write) |-> $past(
      lbist_mem_active
  ));

  functional_pass_through_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      !active_q |-> mem_macro_rd_en == acc_mem_rd_en && mem_macro_wr_en == acc_mem_wr_en);

  // Session commands never meet a read in the compare pipeline
  session_command_spacing_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      (start_command || pass2_command || query_command || commit_command)
      |-> !tag_2_read && !tag_3_read);

  // Shadow of the session from the commands and the fail bit alone
  // A pass-2 read's fail bit appears three cycles after its command stage.
  logic pass2_seen_q;
  logic pass2_failed_q;
  logic [2:0] pass2_read_q;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      pass2_seen_q   <= 1'b0;
      pass2_failed_q <= 1'b0;
      pass2_read_q   <= '0;
    end else begin
      pass2_read_q <= {pass2_read_q[1:0], test_read && command_pass2};
      if (start_command) begin
        pass2_seen_q   <= 1'b0;
        pass2_failed_q <= 1'b0;
      end else begin
        if (pass2_command) begin
          pass2_seen_q <= 1'b1;
        end
        if (pass2_read_q[2] && mem_lbist_fail) begin
          pass2_failed_q <= 1'b1;
        end
      end
    end
  end

  // No commit without a clean second pass
  // A commit after a failing pass 2 changes nothing, and one that adds a spare that
  // was allocated in this session needs a pass 2.
  commit_after_pass2_fail_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      commit_command && pass2_failed_q && !chain_update
      |=> $stable(
      committed
  ));

  commit_new_spare_needs_pass2_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      commit_command && !pass2_seen_q && !chain_update
      |=> (committed_valid & $past(
      new_q
  )) == '0);

  // A clean commit keeps exactly the new spares that pass 2 confirmed
  commit_keeps_confirmed_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      commit_command && pass2_seen_q && !pass2_failed_q && !chain_update
      |=> (committed_valid & $past(
      new_q
  )) == $past(
      new_q & confirmed_q
  ));

  committed_changes_only_on_commit_or_update_a :
  assert property (@(posedge clk) disable iff (!rst_por_n)
      !(commit_command && session_rst_n) && !chain_update |=> $stable(
      committed
  ));

  commit_and_update_apart_a :
  assert property (@(posedge clk) disable iff (!session_rst_n) !(commit_command && chain_update));

  // No address held by two spares
  logic pending_duplicate;

  always_comb begin
    pending_duplicate = 1'b0;
    for (int first = 0; first < Slots; first++) begin
      for (int second = first + 1; second < Slots; second++) begin
        if (pending_valid[first] && pending_valid[second]
            && pending_addr[first] == pending_addr[second]) begin
          pending_duplicate = 1'b1;
        end
      end
    end
  end

  // A chain update can load any repair, two spares at one address or a retired spare
  // in service included. The session's own rules keep a repair clean that START
  // loaded clean, so the checks restart in the cycle after every START.
  logic pending_clean;
  logic start_loaded_q;
  logic clean_loaded_q;

  assign pending_clean = !pending_duplicate && (pending_retired & pending_valid) == '0;

  always_ff @(posedge clk or negedge session_rst_n) begin
    if (!session_rst_n) begin
      start_loaded_q <= 1'b0;
      clean_loaded_q <= 1'b1;
    end else begin
      start_loaded_q <= start_command;
      if (start_loaded_q) begin
        clean_loaded_q <= pending_clean;
      end
    end
  end

  no_address_on_two_spares_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      !start_loaded_q && clean_loaded_q |-> !pending_duplicate);

  // No spare serves a read in the pass that allocated it
  new_spare_not_starting_a :
  assert property (@(posedge clk) disable iff (!session_rst_n) (start_valid_q & new_q) == '0);

  new_spare_not_serving_pass1_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      test_read && !command_pass2 && read_hit |-> (match_rd & new_q) == '0);

  // A retired spare is never in service
  retired_not_pending_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      !start_loaded_q && clean_loaded_q |-> (pending_retired & pending_valid) == '0);

  // Retired bits come back only with the power-on reset or a chain update
  committed_retired_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_por_n)
      !chain_update |=> (committed_retired & $past(
      committed_retired
  )) == $past(
      committed_retired
  ));

  // A collar that sits out after its power-on reset touches no macro word and no repair
  lost_no_test_access_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      lost_q && active_q |-> !mem_macro_rd_en && !mem_macro_wr_en);

  lost_no_commit_a :
  assert property (@(posedge clk) disable iff (!rst_por_n) lost_q && !chain_update |=> $stable(
      committed
  ));

  pending_keeps_committed_retired_a :
  assert property (@(posedge clk) disable iff (!session_rst_n)
      start_command |=> (pending_retired & $past(
      committed_retired
  )) == $past(
      committed_retired
  ));

endmodule

bind wkl_mbist_collar wkl_mbist_collar_checker #(
    .SPARES     (SPARES),
    .SINGLE_PORT(SINGLE_PORT),
    .ADDR_WIDTH (AddrWidth)
) mbist_collar_checker (
    .clk             (clk),
    .rst_por_n       (rst_por_n),
    .session_rst_n   (session_rst_n),
    .lbist_mem_active(lbist_mem_active),
    .mem_lbist_fail  (mem_lbist_fail),
    .chain_update    (lbist_mem_chain.update),
    .acc_mem_rd_en   (acc_mem_rd_en),
    .acc_mem_wr_en   (acc_mem_wr_en),
    .mem_macro_rd_en (mem_macro_rd_en),
    .mem_macro_wr_en (mem_macro_wr_en),
    .active_q        (active_q),
    .command_valid_q (command_valid_q),
    .test_read       (test_read),
    .test_write      (test_write),
    .start_command   (start_command),
    .pass2_command   (pass2_command),
    .query_command   (query_command),
    .commit_command  (commit_command),
    .command_pass2   (command_q.pass2),
    .read_hit        (read_hit),
    .match_rd        (match_rd),
    .pending         (pending_q),
    .committed       (committed_q),
    .start_valid_q   (start_valid_q),
    .new_q           (new_q),
    .confirmed_q     (confirmed_q),
    .tag_2_read      (read_2_q),
    .tag_3_read      (read_3_q),
    .lost_q          (lost_q)
);
