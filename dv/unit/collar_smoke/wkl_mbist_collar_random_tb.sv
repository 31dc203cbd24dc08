// Random sessions on wkl_mbist_collar against a transaction-level model of the collar rules
//
// Each session draws stuck bits, a one-read corruption, a march table, the backgrounds,
// a class depth beyond the collar's and a fresh analysis. Every fail bit and query answer
// is compared with the model, and the committed repair is saved and restored through the
// chain around a power-on reset.
module wkl_mbist_collar_random_tb
  import wkl_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int SESSIONS = 200
);

  localparam int Depth = 12;
  localparam int Width = 6;
  localparam int WordsPerRow = 4;
  localparam int Spares = 3;
  localparam bit SinglePort = 1'b0;
  localparam int AddrWidth = $clog2(Depth);
  localparam int SegmentLength = 2 + Width + Spares * (AddrWidth + 2);
  localparam int FailDelay = 3;

  typedef logic [Width-1:0] word_t;

  `include "wkl_mbist_collar_tb_common.svh"

  // Faults, shared by the macro and the model
  int stuck_bit[Depth];  // -1 for none
  logic stuck_value[Depth];
  int corrupt_addr;
  int corrupt_read;  // read number at corrupt_addr that is inverted

  // A stuck bit in a spare word: spare 0 bit 2 at 1, or spare 1 bit 0 at 0
  int spare_fault;  // -1 for none

  function automatic word_t spare_read(int slot, word_t word);
    if (spare_fault == 0 && slot == 0) word[2] = 1'b1;
    if (spare_fault == 1 && slot == 1) word[0] = 1'b0;
    return word;
  endfunction

  function automatic word_t apply_faults(int addr, word_t word, int read_number);
    if (stuck_bit[addr] >= 0) begin
      word[stuck_bit[addr]] = stuck_value[addr];
    end
    if (addr == corrupt_addr && read_number == corrupt_read) begin
      word = ~word;
    end
    return word;
  endfunction

  // Behavioural macro
  // Reads are counted from read_base, which each session sets to the running count.
  word_t macro_words[Depth];
  int macro_reads[Depth] = '{default: 0};
  int read_base[Depth] = '{default: 0};

  always @(posedge clk) begin
    if (mem_macro_wr_en) begin
      macro_words[mem_macro_wr_addr] <= mem_macro_wr_data;
    end
    if (mem_macro_rd_en) begin
      macro_mem_rd_data <= apply_faults(
          int'(mem_macro_rd_addr),
          macro_words[mem_macro_rd_addr],
          macro_reads[mem_macro_rd_addr] - read_base[mem_macro_rd_addr]
      );
      macro_reads[mem_macro_rd_addr] <= macro_reads[mem_macro_rd_addr] + 1;
    end
  end

  // Model of the collar rules
  typedef struct {
    logic valid;
    logic retired;
    int   addr;
  } entry_t;

  entry_t committed[Spares];
  entry_t pending[Spares];
  logic start_valid[Spares];
  logic is_new[Spares];
  logic confirmed[Spares];
  word_t spare[Spares];
  word_t model_words[Depth];
  int model_reads[Depth];
  logic pass2_mark;
  logic fail_seen;
  logic unrepairable;
  word_t first_bits;

  function automatic int applied_spare(int addr, logic pass2);
    for (int k = 0; k < Spares; k++) begin
      if ((pass2 ? pending[k].valid : start_valid[k]) && pending[k].addr == addr) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int free_spare();
    for (int k = 0; k < Spares; k++) begin
      if (!pending[k].valid && !pending[k].retired) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic logic kept(int k);
    return is_new[k] && confirmed[k] && pass2_mark;
  endfunction

  function automatic logic released(int k);
    return is_new[k] && !confirmed[k] && pass2_mark;
  endfunction

  // Returns the expected fail bit of a command
  function automatic logic model_command(mem_cmd_t command);
    int addr;
    int served;
    int free;
    logic held;
    word_t expected;
    word_t macro_word;
    word_t returned;
    logic fail;
    addr = int'(command.addr);
    unique case (command.op)
      MEM_OP_WRITE: begin
        if (addr < Depth) begin
          expected = background_data(int'(command.background), addr, command.invert);
          model_words[addr] = expected;
          served = applied_spare(addr, command.pass2);
          if (served >= 0) spare[served] = expected;
        end
        return 1'b0;
      end
      MEM_OP_READ: begin
        if (addr >= Depth) return 1'b0;
        expected   = background_data(int'(command.background), addr, command.invert);
        macro_word = apply_faults(addr, model_words[addr], model_reads[addr]);
        model_reads[addr]++;
        served = applied_spare(addr, command.pass2);
        returned = (served >= 0) ? spare_read(served, spare[served]) : macro_word;
        fail = returned != expected;
        if (fail && !fail_seen) begin
          fail_seen  = 1'b1;
          first_bits = returned ^ expected;
        end
        if (command.pass2) begin
          if (fail) unrepairable = 1'b1;
          for (int k = 0; k < Spares; k++) begin
            if (pending[k].valid && pending[k].addr == addr && is_new[k] && macro_word != expected)
              confirmed[k] = 1'b1;
          end
        end else if (fail) begin
          free = free_spare();
          held = 1'b0;
          for (int k = 0; k < Spares; k++) begin
            if (pending[k].valid && pending[k].addr == addr) held = 1'b1;
          end
          if (served >= 0 && pending[served].valid) begin
            if (free >= 0) begin
              pending[free] = '{valid: 1'b1, retired: 1'b0, addr: addr};
              is_new[free] = 1'b1;
              pending[served].valid = 1'b0;
              pending[served].retired = 1'b1;
            end
          end else if (!held && free >= 0) begin
            pending[free] = '{valid: 1'b1, retired: 1'b0, addr: addr};
            is_new[free]  = 1'b1;
          end
        end
        return fail;
      end
      MEM_OP_START, MEM_OP_START_FRESH: begin
        for (int k = 0; k < Spares; k++) begin
          pending[k] = committed[k];
          if (command.op == MEM_OP_START_FRESH) pending[k].valid = 1'b0;
          start_valid[k] = pending[k].valid;
          is_new[k] = 1'b0;
          confirmed[k] = 1'b0;
        end
        pass2_mark = 1'b0;
        fail_seen = 1'b0;
        unrepairable = 1'b0;
        first_bits = '0;
        return 1'b0;
      end
      MEM_OP_PASS2: begin
        pass2_mark = 1'b1;
        return 1'b0;
      end
      MEM_OP_QUERY: begin
        if (addr == 0) return unrepairable;
        if (addr >= 1 && addr <= Spares) return kept(addr - 1);
        if (addr >= 5 && addr < 5 + Spares) return released(addr - 5);
        return 1'b0;
      end
      MEM_OP_COMMIT: begin
        if (!unrepairable) begin
          for (int k = 0; k < Spares; k++) begin
            committed[k] = pending[k];
            if (is_new[k] && !kept(k)) committed[k].valid = 1'b0;
          end
        end
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Monitor
  // The model runs in command order at the edge the collar registers the command, and
  // the fail bit three edges later is compared with its prediction.
  int edge_count = 0;
  logic expected_fail[int];
  logic checked[int];
  int errors = 0;
  int fails_seen = 0;
  int pass2_sessions = 0;
  int repairs = 0;
  int transients = 0;
  int retired = 0;

  always @(posedge clk) begin
    if (lbist_mem_active && lbist_mem_cmd.valid) begin
      expected_fail[edge_count] = model_command(lbist_mem_cmd);
      checked[edge_count] = 1'b1;
    end
    edge_count = edge_count + 1;
  end

  always @(negedge clk) begin
    int index;
    index = edge_count - 1 - FailDelay;
    if (checked.exists(index)) begin
      if (mem_lbist_fail !== expected_fail[index]) begin
        $display("ERROR edge %0d: fail bit %b, model %b", index, mem_lbist_fail,
                 expected_fail[index]);
        errors++;
      end
      fails_seen += int'(mem_lbist_fail);
      checked.delete(index);
      expected_fail.delete(index);
    end else if (mem_lbist_fail && edge_count > FailDelay) begin
      $display("ERROR edge %0d: fail bit without a command", index);
      errors++;
    end
  end

  march_element_t table_elements[MARCH_ELEMENTS];
  int table_length;
  logic [MBIST_BACKGROUNDS-1:0] backgrounds;
  int class_depth;

  // Element 0 writes every word, and every read expects what the last write left, so
  // that only faults make reads fail.
  task automatic draw_table();
    logic state;
    table_length = 2 + $urandom_range(0, MARCH_ELEMENTS - 2);
    state = 1'($urandom_range(0, 1));
    for (int element = 0; element < table_length; element++) begin
      table_elements[element] = '0;
      table_elements[element].down = 1'($urandom_range(0, 1));
      if (element == 0) begin
        table_elements[element].op_count = 1;
        table_elements[element].ops[0]   = '{invert: state, write: 1'b1};
      end else begin
        table_elements[element].op_count = MARCH_OP_COUNT_WIDTH'($urandom_range(1, MARCH_OPS));
        for (int op = 0; op < int'(table_elements[element].op_count); op++) begin
          if ($urandom_range(0, 1) == 1) begin
            state = 1'($urandom_range(0, 1));
            table_elements[element].ops[op] = '{invert: state, write: 1'b1};
          end else begin
            table_elements[element].ops[op] = '{invert: state, write: 1'b0};
          end
        end
      end
    end
    backgrounds = MBIST_BACKGROUNDS'($urandom_range(1, 15));
    class_depth = Depth + $urandom_range(0, 3);
  endtask

  task automatic march_pass(logic pass2);
    int addr;
    for (int background = 0; background < MBIST_BACKGROUNDS; background++) begin
      if (backgrounds[background]) begin
        for (int element = 0; element < table_length; element++) begin
          for (int step = 0; step < class_depth; step++) begin
            addr = table_elements[element].down ? class_depth - 1 - step : step;
            for (int op = 0; op < int'(table_elements[element].op_count); op++) begin
              send(table_elements[element].ops[op].write ? MEM_OP_WRITE : MEM_OP_READ, addr,
                   background, table_elements[element].ops[op].invert, pass2);
            end
          end
        end
      end
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic run_session(logic fresh, logic commit);
    int fails_before;
    @(negedge clk);
    lbist_mem_active <= 1'b1;
    send(fresh ? MEM_OP_START_FRESH : MEM_OP_START, 0, 0, 1'b0, 1'b0);
    fails_before = fails_seen;
    march_pass(1'b0);
    if (fails_seen != fails_before) begin
      pass2_sessions++;
      send(MEM_OP_PASS2, 0, 0, 1'b0, 1'b0);
      march_pass(1'b1);
    end
    for (int k = 0; k < Spares; k++) begin
      retired += int'(pending[k].retired && !committed[k].retired && !unrepairable && commit);
      repairs += int'(kept(k) && !unrepairable);
      transients += int'(released(k));
    end
    for (int query = 0; query < MBIST_QUERIES; query++) begin
      send(MEM_OP_QUERY, query, 0, 1'b0, 1'b0);
    end
    send(commit ? MEM_OP_COMMIT : MEM_OP_DISCARD, 0, 0, 1'b0, 1'b0);
    repeat (6) @(posedge clk);
    @(negedge clk);
    lbist_mem_active <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic draw_faults();
    int count;
    int addr;
    for (int addr_index = 0; addr_index < Depth; addr_index++) begin
      stuck_bit[addr_index] = -1;
    end
    count = ($urandom_range(0, 1) == 1) ? $urandom_range(1, Spares + 1) : 0;
    for (int fault = 0; fault < count; fault++) begin
      addr = $urandom_range(0, Depth - 1);
      stuck_bit[addr] = $urandom_range(0, Width - 1);
      stuck_value[addr] = 1'($urandom_range(0, 1));
    end
    corrupt_addr = ($urandom_range(0, 1) == 1) ? $urandom_range(0, Depth - 1) : -1;
    corrupt_read = $urandom_range(0, 6);
    spare_fault  = $urandom_range(0, 3) - 2;
    release dut.spare_word_q[0][2];
    release dut.spare_word_q[1][0];
    if (spare_fault == 0) force dut.spare_word_q[0][2] = 1'b1;
    if (spare_fault == 1) force dut.spare_word_q[1][0] = 1'b0;
    for (int addr_index = 0; addr_index < Depth; addr_index++) begin
      model_reads[addr_index] = 0;
    end
    @(negedge clk);
    for (int addr_index = 0; addr_index < Depth; addr_index++) begin
      read_base[addr_index] = macro_reads[addr_index];
    end
  endtask

  // Shift a whole segment out and the same bits back in, then update
  task automatic save_and_restore();
    logic [SegmentLength-1:0] saved;
    @(negedge clk);
    lbist_mem_chain <= '{capture: 1'b1, update: 1'b0, shift: 1'b0, data: 1'b0};
    @(negedge clk);
    for (int shift = 0; shift < SegmentLength; shift++) begin
      saved[shift] = mem_lbist_chain;
      lbist_mem_chain <= '{capture: 1'b0, update: 1'b0, shift: 1'b1, data: 1'b0};
      @(negedge clk);
    end
    lbist_mem_chain <= '0;
    rst_por_n <= 1'b0;
    @(negedge clk);
    rst_por_n <= 1'b1;
    @(negedge clk);
    for (int shift = 0; shift < SegmentLength; shift++) begin
      lbist_mem_chain <= '{capture: 1'b0, update: 1'b0, shift: 1'b1, data: saved[shift]};
      @(negedge clk);
    end
    lbist_mem_chain <= '{capture: 1'b0, update: 1'b1, shift: 1'b0, data: 1'b0};
    @(negedge clk);
    lbist_mem_chain <= '0;
  endtask

  initial begin
    void'($urandom(SEED));
    for (int k = 0; k < Spares; k++) begin
      committed[k] = '{valid: 1'b0, retired: 1'b0, addr: 0};
    end
    repeat (3) @(posedge clk);
    rst_por_n  <= 1'b1;
    rst_core_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int session = 0; session < SESSIONS; session++) begin
      draw_faults();
      draw_table();
      run_session(1'($urandom_range(0, 5) == 0), 1'($urandom_range(0, 7) != 0));
      if ($urandom_range(0, 7) == 0) begin
        save_and_restore();
      end
    end

    $display(
        "%0d sessions, %0d with pass 2, %0d fail bits, %0d repairs, %0d transients, %0d retired",
        SESSIONS, pass2_sessions, fails_seen, repairs, transients, retired);
    if (errors == 0 && pass2_sessions > 0 && repairs > 0 && transients > 0 && retired > 0) begin
      $display("PASS unit_collar_random");
    end else begin
      $display("FAIL unit_collar_random: %0d errors", errors);
    end
    $finish;
  end

endmodule
