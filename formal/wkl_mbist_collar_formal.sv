// Formal harness for wkl_mbist_collar against the reference model
//
// Commands, chain controls, functional accesses, the macro's read data and both resets
// are free, within the command spacing of the controller. The collar must match the
// model at every output, and the repair rules are asserted on the model's state.
module wkl_mbist_collar_formal
  import wkl_pkg::*;
#(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 1,
    parameter bit SINGLE_PORT = 1'b0,
    parameter int unsigned WORDS_PER_ROW = 1,
    parameter int unsigned SPARES = 2,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned SpareSlots = (SPARES > 0) ? SPARES : 1
) (
    input logic                       clk,
    input logic                       rst_core_n,
    input logic                       rst_por_n,
    input logic                       lbist_mem_active,
    input mem_cmd_t                   lbist_mem_cmd,
    input mem_chain_t                 lbist_mem_chain,
    input logic                       acc_mem_rd_en,
    input logic       [AddrWidth-1:0] acc_mem_rd_addr,
    input logic                       acc_mem_wr_en,
    input logic       [AddrWidth-1:0] acc_mem_wr_addr,
    input logic       [    WIDTH-1:0] acc_mem_wr_data,
    input logic       [    WIDTH-1:0] macro_mem_rd_data
);

  logic mem_lbist_fail, mem_lbist_chain;
  logic [WIDTH-1:0] mem_acc_rd_data, mem_macro_wr_data;
  logic mem_macro_rd_en, mem_macro_wr_en;
  logic [AddrWidth-1:0] mem_macro_rd_addr, mem_macro_wr_addr;

  wkl_mbist_collar #(
      .DEPTH        (DEPTH),
      .WIDTH        (WIDTH),
      .SINGLE_PORT  (SINGLE_PORT),
      .WORDS_PER_ROW(WORDS_PER_ROW),
      .SPARES       (SPARES)
  ) u_collar (
      .clk              (clk),
      .rst_core_n       (rst_core_n),
      .rst_por_n        (rst_por_n),
      .lbist_mem_active (lbist_mem_active),
      .lbist_mem_cmd    (lbist_mem_cmd),
      .mem_lbist_fail   (mem_lbist_fail),
      .lbist_mem_chain  (lbist_mem_chain),
      .mem_lbist_chain  (mem_lbist_chain),
      .acc_mem_rd_en    (acc_mem_rd_en),
      .acc_mem_rd_addr  (acc_mem_rd_addr),
      .mem_acc_rd_data  (mem_acc_rd_data),
      .acc_mem_wr_en    (acc_mem_wr_en),
      .acc_mem_wr_addr  (acc_mem_wr_addr),
      .acc_mem_wr_data  (acc_mem_wr_data),
      .mem_macro_rd_en  (mem_macro_rd_en),
      .mem_macro_rd_addr(mem_macro_rd_addr),
      .macro_mem_rd_data(macro_mem_rd_data),
      .mem_macro_wr_en  (mem_macro_wr_en),
      .mem_macro_wr_addr(mem_macro_wr_addr),
      .mem_macro_wr_data(mem_macro_wr_data)
  );

  logic fail_expected, fail_known, chain_expected, rd_check;
  logic [WIDTH-1:0] rd_expected, test_wr_data, first_bits;
  logic test_mode, test_wr_en, test_rd_needed;
  logic [AddrWidth-1:0] test_wr_addr, test_rd_addr;
  logic [SpareSlots-1:0] committed_valid, committed_retired, pending_valid, pending_retired;
  logic [SpareSlots-1:0][AddrWidth-1:0] committed_addr, pending_addr;
  logic [SpareSlots-1:0] starting_valid, spare_new, spare_confirmed, read_served;
  logic pass2_mark, status_fail, status_unrepairable, starting_duplicate, pending_duplicate;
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

  // Start in both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_core_n && !rst_por_n);
  end

  // Command spacing, as the controller sends them
  logic in_reset, taken, taken_rw, chain_op;
  logic [3:0] since_rw_q, since_command_q, since_chain_q;

  assign in_reset = !rst_core_n || !rst_por_n;
  assign taken = lbist_mem_active && lbist_mem_cmd.valid;
  assign taken_rw = taken && lbist_mem_cmd.op inside {MEM_OP_READ, MEM_OP_WRITE};
  assign chain_op = lbist_mem_chain.capture || lbist_mem_chain.update || lbist_mem_chain.shift;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      since_rw_q <= '1;
      since_command_q <= '1;
      since_chain_q <= '1;
    end else begin
      since_rw_q <= taken_rw ? '0 : (since_rw_q == '1 ? since_rw_q : since_rw_q + 1'b1);
      since_command_q <= taken ? '0 : (since_command_q == '1 ? since_command_q : since_command_q + 1'b1);
      since_chain_q <= chain_op ? '0 : (since_chain_q == '1 ? since_chain_q : since_chain_q + 1'b1);
    end
  end

  // A session begins with START or START_FRESH and ends when the active level falls
  logic active_q = 1'b0;
  logic session_q = 1'b0;
  logic pass2_q = 1'b0;
  logic taken_start;

  assign taken_start = taken && lbist_mem_cmd.op inside {MEM_OP_START, MEM_OP_START_FRESH};

  always_ff @(posedge clk) begin
    active_q <= lbist_mem_active;
    if (in_reset || !lbist_mem_active) session_q <= 1'b0;
    else if (taken_start) session_q <= 1'b1;
    if (in_reset || taken_start) pass2_q <= 1'b0;
    else if (taken && lbist_mem_cmd.op == MEM_OP_PASS2) pass2_q <= 1'b1;
  end

  always_comb begin
    // Fields that an op does not use are 0, and queries are the nine of the table
    if (lbist_mem_cmd.valid && !(lbist_mem_cmd.op inside {MEM_OP_READ, MEM_OP_WRITE})) begin
      assume (lbist_mem_cmd.background == BACKGROUND_SOLID && !lbist_mem_cmd.invert &&
              !lbist_mem_cmd.pass2);
      if (lbist_mem_cmd.op == MEM_OP_QUERY) begin
        assume (lbist_mem_cmd.addr < mem_addr_t'(MBIST_QUERIES));
      end else begin
        assume (lbist_mem_cmd.addr == '0);
      end
    end

    // One START per session, and every other command inside one
    if (taken_start) assume (!session_q);
    if (taken && !taken_start) assume (session_q);

    // Reads and writes carry the pass of the last START or PASS2
    if (taken_rw) assume (lbist_mem_cmd.pass2 == pass2_q);

    // A session command waits for the reads and writes before it, and a chain
    // operation for every command, one at a time
    if (taken && !taken_rw) assume (since_rw_q >= 4'd8);
    if (chain_op) begin
      assume (!lbist_mem_active && !active_q && since_command_q >= 4'd8);
      assume (32'(lbist_mem_chain.capture) + 32'(lbist_mem_chain.update) + 32'(lbist_mem_chain.shift) == 1);
    end
    if (taken) assume (since_chain_q >= 4'd4);

    // The active level falls only after the operations in flight have drained
    if (active_q && !lbist_mem_active) assume (since_command_q >= 4'd6);

    // A read served by a spare whose word was never written has no expected value
    assume (!unknown_read);

    if (SINGLE_PORT) assume (!(acc_mem_rd_en && acc_mem_wr_en));
  end

  // Outputs against the model
  always_comb begin
    if (!in_reset) begin
      if (fail_known) assert (mem_lbist_fail == fail_expected);
      if (rd_check) assert (mem_acc_rd_data == rd_expected);
      if (!test_mode) begin
        assert (mem_macro_rd_en == acc_mem_rd_en);
        if (acc_mem_rd_en) assert (mem_macro_rd_addr == acc_mem_rd_addr);
        assert (mem_macro_wr_en == acc_mem_wr_en);
        if (acc_mem_wr_en)
          assert (mem_macro_wr_addr == acc_mem_wr_addr && mem_macro_wr_data == acc_mem_wr_data);
      end else begin
        assert (mem_macro_wr_en == test_wr_en);
        if (test_wr_en)
          assert (mem_macro_wr_addr == test_wr_addr && mem_macro_wr_data == test_wr_data);
        if (test_rd_needed) assert (mem_macro_rd_en && mem_macro_rd_addr == test_rd_addr);
      end
      if (SINGLE_PORT) begin
        assert (!(mem_macro_rd_en && mem_macro_wr_en));
        if (mem_macro_rd_en || mem_macro_wr_en) assert (mem_macro_rd_addr == mem_macro_wr_addr);
      end
    end
    if (rst_por_n) assert (mem_lbist_chain == chain_expected);
  end

  // Repair rules on the model
  logic commit_q = 1'b0;
  logic update_q = 1'b0;
  logic por_q = 1'b0;
  logic [SpareSlots-1:0] committed_valid_q, committed_retired_q, kept_q;
  logic [SpareSlots-1:0][AddrWidth-1:0] committed_addr_q;

  always_ff @(posedge clk) begin
    commit_q <= commit_taken && rst_core_n && rst_por_n;
    update_q <= update_taken;
    por_q <= rst_por_n;
    committed_valid_q <= committed_valid;
    committed_retired_q <= committed_retired;
    committed_addr_q <= committed_addr;
    kept_q <= spare_new & spare_confirmed & {SpareSlots{pass2_mark}};
  end

  always_comb begin
    if (!in_reset) begin
      // No address held by two spares, unless the starting repair already had two there
      if (!starting_duplicate) assert (!pending_duplicate);

      // No spare serves a read in the pass that allocated it
      if (read_taken && !read_pass2) assert ((read_served & spare_new) == '0);

      // No commit without a clean second pass
      if (commit_taken) assert (!status_unrepairable);
      if (commit_q) assert ((committed_valid & spare_new) == kept_q);
    end

    if (started_q && rst_por_n && por_q && !update_q) begin
      // A retired spare never comes back without the power-on reset or a chain update
      assert ((committed_retired & committed_retired_q) == committed_retired_q);

      // The committed repair changes only on a commit or a chain update
      if (!commit_q) begin
        assert (committed_valid == committed_valid_q && committed_retired == committed_retired_q &&
                committed_addr == committed_addr_q);
      end
    end
  end

  // Reachability of the cases above, run in cover mode outside make formal
  always_comb begin
    if (!in_reset) begin
      cover (commit_q && (committed_valid & spare_new) != '0);
      cover (commit_q && (spare_new & ~committed_valid) != '0 && !status_unrepairable);
      cover (commit_q && (committed_retired & ~committed_retired_q) != '0);
      cover (read_taken && read_pass2 && read_failed);
      cover (read_taken && !read_pass2 && read_from_spare && read_failed);
      cover (rd_check && u_model.func_hit_q);
    end
  end

endmodule
