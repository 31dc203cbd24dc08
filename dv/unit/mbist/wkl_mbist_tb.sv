// Unit test for wkl_mbist against a reference of the command schedule, collar stand-ins and chains
module wkl_mbist_tb #(
    parameter int unsigned STAGES   = 2,
    parameter int unsigned SEED     = 1,
    parameter int unsigned SESSIONS = 40
);
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int RoundTrip = 2 * STAGES + 5;
  localparam int FailDelay = 2 * STAGES + 4;
  localparam int HistoryDepth = 4096;
  localparam int MaxEntries = 64;
  localparam int DropSaturation = 65535;

  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Design under test
  mbist_cfg_t regs_mbist_cfg;
  seq_mbist_t seq_mbist;
  mbist_seq_t mbist_seq;
  mbist_count_t mbist_report_count;
  regs_mbist_t regs_mbist;
  mbist_status_t mbist_regs;
  position_mask_t [NUM_PARTITIONS-1:0] lbist_mem_active;
  mem_cmd_t [NUM_PARTITIONS-1:0] lbist_mem_cmd;
  position_mask_t [NUM_PARTITIONS-1:0] mem_lbist_fail;
  mem_chain_t [NUM_PARTITIONS-1:0] lbist_mem_chain;
  logic [NUM_PARTITIONS-1:0] mem_lbist_chain;

  wkl_mbist #(
      .MBIST_STAGES(STAGES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_mbist_cfg    (regs_mbist_cfg),
      .seq_mbist         (seq_mbist),
      .mbist_seq         (mbist_seq),
      .mbist_report_count(mbist_report_count),
      .regs_mbist        (regs_mbist),
      .mbist_regs        (mbist_regs),
      .lbist_mem_active  (lbist_mem_active),
      .lbist_mem_cmd     (lbist_mem_cmd),
      .mem_lbist_fail    (mem_lbist_fail),
      .lbist_mem_chain   (lbist_mem_chain),
      .mem_lbist_chain   (mem_lbist_chain)
  );

  // Random numbers
  int unsigned seed_state = SEED * 32'h9E37_79B9 + 1;

  function automatic int unsigned random_word();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random_word() % limit;
  endfunction

  int cycle;
  int errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("FAIL wkl_mbist: %s at cycle %0d", message, cycle);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Reference command stream of one class, one slot per cycle, pauses as empty slots
  typedef struct {
    bit          valid;
    bit          write;
    bit          invert;
    int          addr;
    background_e background;
    int          element;
    int          operation;
  } slot_t;

  // The register file stores the element count and operation counts saturated
  function automatic int saturate(input int value, input int maximum);
    return (value < 1) ? 1 : (value > maximum) ? maximum : value;
  endfunction

  function automatic slot_t empty_slot();
    slot_t slot;
    slot.valid = 0;
    slot.write = 0;
    slot.invert = 0;
    slot.addr = 0;
    slot.background = BACKGROUND_SOLID;
    slot.element = 0;
    slot.operation = 0;
    return slot;
  endfunction

  function automatic void build_stream(input mbist_cfg_t cfg, input int depth,
                                       ref slot_t stream[$]);
    bit [3:0] mask;
    slot_t slot;
    stream.delete();
    mask = (cfg.backgrounds == 0) ? 4'b0001 : cfg.backgrounds;
    for (int background = 0; background < 4; background++) begin
      if (!mask[background]) continue;
      for (
          int element = 0; element < saturate(int'(cfg.march_length), MARCH_ELEMENTS); element++
      ) begin
        march_element_t fields = cfg.march[element];
        for (int step = 0; step < depth; step++) begin
          int address = fields.down ? depth - 1 - step : step;
          for (
              int operation = 0; operation < saturate(int'(fields.op_count), MARCH_OPS); operation++
          ) begin
            slot = empty_slot();
            slot.valid = 1;
            slot.write = fields.ops[operation].write;
            slot.invert = fields.ops[operation].invert;
            slot.addr = address;
            slot.background = background_e'(background);
            slot.element = element;
            slot.operation = operation;
            stream.push_back(slot);
          end
        end
        if (fields.pause) begin
          for (int pause = 0; pause < int'(cfg.pause_length); pause++) begin
            slot = empty_slot();
            stream.push_back(slot);
          end
        end
      end
    end
  endfunction

  function automatic mem_cmd_t slot_cmd(input slot_t slot, input bit pass2);
    mem_cmd_t cmd = '0;
    if (slot.valid) begin
      cmd.valid = 1'b1;
      cmd.op = slot.write ? MEM_OP_WRITE : MEM_OP_READ;
      cmd.addr = mem_addr_t'(slot.addr);
      cmd.background = slot.background;
      cmd.invert = slot.invert;
      cmd.pass2 = pass2;
    end
    return cmd;
  endfunction

  function automatic mem_cmd_t session_cmd(input mem_op_e op, input int code);
    mem_cmd_t cmd = '0;
    cmd.valid = 1'b1;
    cmd.op = op;
    cmd.addr = mem_addr_t'(code);
    return cmd;
  endfunction

  // Session plan and the reference's view of it
  slot_t stream_cluster[$];
  slot_t stream_shared[$];
  int stream_length;
  bit in_session;
  int march_edge;
  int abort_edge;
  bit abort_planned;
  bit pass1_failed;
  bit pass2_decided;
  bit pass2_run;
  int commit_edge;
  bit aborted;

  // Collar stand-ins: stuck addresses per collar and pass, a read-fail rate, query answers
  int stuck_addr[NUM_PARTITIONS][MBIST_POSITIONS];
  bit [1:0] stuck_passes[NUM_PARTITIONS][MBIST_POSITIONS];
  int storm_rate;
  int transient_rate;
  bit answer_unrepairable[NUM_PARTITIONS][MBIST_POSITIONS];
  bit [3:0] answer_kept[NUM_PARTITIONS][MBIST_POSITIONS];
  bit [3:0] answer_released[NUM_PARTITIONS][MBIST_POSITIONS];

  // Expected logging
  position_mask_t [NUM_PARTITIONS-1:0] expected_map;
  mem_fail_entry_t expected_entries[$];
  int expected_drops;
  int total_read_fails;

  position_mask_t [NUM_PARTITIONS-1:0] fail_schedule[HistoryDepth];

  // Things the traffic must have reached
  int sessions_run;
  int sessions_pass2;
  int sessions_aborted;
  int sessions_full_fifo;
  int results_seen[5];
  int chain_accesses;
  int resets_mid_session;
  int popped_during_traffic;
  mbist_result_e last_result;
  localparam int NoOffset = -1000;
  int late_offset = NoOffset;
  int aborts_after_commit;
  int aborts_in_collect;
  int final_edge_offset_completed;

  // Stand-in collar outcome for one command, as it reaches the collars
  function automatic position_mask_t collar_fail(input int partition, input mem_cmd_t cmd,
                                                 input position_mask_t active);
    position_mask_t bits = '0;
    if (!cmd.valid) return '0;
    for (int position = 0; position < MBIST_POSITIONS; position++) begin
      if (!active[position]) continue;
      if (cmd.op == MEM_OP_READ) begin
        if (stuck_passes[partition][position][cmd.pass2] &&
            (stuck_addr[partition][position] == int'(cmd.addr))) begin
          bits[position] = 1'b1;
        end
        if (storm_rate != 0 && random_below(1000) < storm_rate) bits[position] = 1'b1;
        if (transient_rate != 0 && !cmd.pass2 && random_below(100000) < transient_rate) begin
          bits[position] = 1'b1;
        end
      end else if (cmd.op == MEM_OP_QUERY) begin
        int code = int'(cmd.addr[3:0]);
        if (code == 0) bits[position] = answer_unrepairable[partition][position];
        else if (code <= 4) bits[position] = answer_kept[partition][position][code-1];
        else if (code <= 8) bits[position] = answer_released[partition][position][code-5];
      end
    end
    return bits;
  endfunction

  // Reference FIFO: no pop during a session, so the first 64 lowest-first picks stay
  function automatic void log_fails(input position_mask_t [NUM_PARTITIONS-1:0] bits,
                                    input mem_cmd_t cluster_cmd, input mem_cmd_t shared_cmd,
                                    input slot_t cluster_slot, input slot_t shared_slot);
    int fails = 0;
    bit pushed = 0;
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      mem_cmd_t cmd = (partition == SHARED_PARTITION) ? shared_cmd : cluster_cmd;
      slot_t slot = (partition == SHARED_PARTITION) ? shared_slot : cluster_slot;
      if (!(cmd.valid && cmd.op == MEM_OP_READ)) continue;
      for (int position = 0; position < MBIST_POSITIONS; position++) begin
        if (!bits[partition][position]) continue;
        fails++;
        expected_map[partition][position] = 1'b1;
        if (!cmd.pass2) pass1_failed = 1;
        if (!pushed) begin
          pushed = 1;
          if (expected_entries.size() < MaxEntries) begin
            mem_fail_entry_t entry;
            entry.partition = partition_t'(partition);
            entry.position = position_t'(position);
            entry.pass2 = cmd.pass2;
            entry.background = slot.background;
            entry.element = 3'(slot.element);
            entry.operation = 3'(slot.operation);
            entry.addr = cmd.addr;
            expected_entries.push_back(entry);
          end else begin
            expected_drops++;
          end
        end else begin
          expected_drops++;
        end
      end
    end
    total_read_fails += fails;
  endfunction

  // Expected command on both classes at edge offset e from M
  function automatic void expected_commands(input int edge_offset, output mem_cmd_t cluster_cmd,
                                            output mem_cmd_t shared_cmd, output slot_t cluster_slot,
                                            output slot_t shared_slot);
    int pass2_edge = stream_length + RoundTrip + 3;
    int pass2_end = pass2_run ? pass2_edge + stream_length : stream_length;
    int query_edge = pass2_end + RoundTrip + 3;
    int final_edge = query_edge + MBIST_QUERIES;
    cluster_cmd  = '0;
    shared_cmd   = '0;
    cluster_slot = empty_slot();
    shared_slot  = empty_slot();
    if (edge_offset < 0) return;
    if (aborted && edge_offset > abort_edge + 1) begin
      if (edge_offset == abort_edge + 2) begin
        cluster_cmd = session_cmd(MEM_OP_DISCARD, 0);
        shared_cmd  = cluster_cmd;
      end
      return;
    end
    if (edge_offset == 0) begin
      cluster_cmd = session_cmd(regs_mbist_cfg.fresh ? MEM_OP_START_FRESH : MEM_OP_START, 0);
      shared_cmd  = cluster_cmd;
    end else if (edge_offset <= stream_length) begin
      int index = edge_offset - 1;
      if (index < stream_cluster.size()) cluster_slot = stream_cluster[index];
      if (index < stream_shared.size()) shared_slot = stream_shared[index];
      cluster_cmd = slot_cmd(cluster_slot, 0);
      shared_cmd  = slot_cmd(shared_slot, 0);
    end else if (pass2_run && edge_offset == pass2_edge) begin
      cluster_cmd = session_cmd(MEM_OP_PASS2, 0);
      shared_cmd  = cluster_cmd;
    end else if (pass2_run && edge_offset > pass2_edge && edge_offset <= pass2_end) begin
      int index = edge_offset - pass2_edge - 1;
      if (index < stream_cluster.size()) cluster_slot = stream_cluster[index];
      if (index < stream_shared.size()) shared_slot = stream_shared[index];
      cluster_cmd = slot_cmd(cluster_slot, 1);
      shared_cmd  = slot_cmd(shared_slot, 1);
    end else if (edge_offset >= query_edge && edge_offset < final_edge) begin
      cluster_cmd = session_cmd(MEM_OP_QUERY, edge_offset - query_edge);
      shared_cmd  = cluster_cmd;
    end else if (edge_offset == final_edge) begin
      cluster_cmd = session_cmd(regs_mbist_cfg.repair_enable ? MEM_OP_COMMIT : MEM_OP_DISCARD, 0);
      shared_cmd  = cluster_cmd;
    end
  endfunction

  function automatic int final_edge_offset();
    int pass2_edge = stream_length + RoundTrip + 3;
    int pass2_end = pass2_run ? pass2_edge + stream_length : stream_length;
    return pass2_end + RoundTrip + 3 + MBIST_QUERIES;
  endfunction

  // Cycle checks and collar stand-ins, on the falling edge after each rising edge c
  int last_fail_edge;

  bit checks_off;

  always @(negedge clk) begin
    if (rst_n) begin
      int edge_offset;
      mem_cmd_t cluster_expected;
      mem_cmd_t shared_expected;
      slot_t cluster_slot;
      slot_t shared_slot;
      position_mask_t [NUM_PARTITIONS-1:0] bits;

      edge_offset = cycle - march_edge;

      // Commands and active levels
      if (checks_off) begin
      end else if (in_session) begin
        int final_edge;
        int release_edge;

        // The abort lands before COMMIT has left, or changes nothing
        if (abort_planned && !aborted && edge_offset == abort_edge + 1) begin
          final_edge_offset_completed = final_edge_offset() - MBIST_QUERIES;
          if (final_edge_offset() > abort_edge + 1) begin
            aborted = 1;
            commit_edge = abort_edge + 2;
          end
        end
        if (!aborted) commit_edge = final_edge_offset();
        final_edge   = commit_edge;
        release_edge = final_edge + 3 * STAGES + 14;

        expected_commands(edge_offset, cluster_expected, shared_expected, cluster_slot,
                          shared_slot);
        for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
          mem_cmd_t expected;
          position_mask_t mask;
          position_mask_t active_expected;
          expected = (partition == SHARED_PARTITION) ? shared_expected : cluster_expected;
          mask = (partition == SHARED_PARTITION) ? regs_mbist_cfg.positions_shared :
              regs_mbist_cfg.positions_cluster;
          active_expected = (edge_offset >= 0 && edge_offset < final_edge + 2 * STAGES + 5) ?
              mask : '0;
          if (lbist_mem_cmd[partition] !== expected) begin
            fail($sformatf(
                 "partition %0d command %h, expected %h at edge M + %0d",
                 partition,
                 lbist_mem_cmd[partition],
                 expected,
                 edge_offset
                 ));
          end
          if (lbist_mem_active[partition] !== active_expected) begin
            fail($sformatf(
                 "partition %0d active %h, expected %h at edge M + %0d",
                 partition,
                 lbist_mem_active[partition],
                 active_expected,
                 edge_offset
                 ));
          end
        end

        // Phase flags and done
        begin
          int query_edge;
          bit expect_collect;
          bit expect_commit;
          bit expect_march;
          query_edge = final_edge_offset() - MBIST_QUERIES;
          expect_collect = edge_offset >= query_edge && edge_offset < final_edge;
          expect_commit = edge_offset >= final_edge;
          expect_march = edge_offset >= 0 && !expect_collect && !expect_commit;
          if (mbist_seq.marching !== expect_march || mbist_seq.collecting !== expect_collect ||
              mbist_seq.committing !== expect_commit) begin
            fail($sformatf(
                 "phase flags %b%b%b, expected %b%b%b at edge M + %0d",
                 mbist_seq.marching,
                 mbist_seq.collecting,
                 mbist_seq.committing,
                 expect_march,
                 expect_collect,
                 expect_commit,
                 edge_offset
                 ));
          end
          if (mbist_seq.done !== (edge_offset == release_edge - 1)) begin
            fail($sformatf(
                 "done %b at edge M + %0d, release at M + %0d",
                 mbist_seq.done,
                 edge_offset,
                 release_edge
                 ));
          end
          if (edge_offset == release_edge - 1) begin
            check_outcome();
            in_session = 0;
          end
        end
      end else begin
        for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
          if (lbist_mem_cmd[partition] !== '0 || lbist_mem_active[partition] !== '0) begin
            fail($sformatf("partition %0d command or active level outside a session", partition));
          end
        end
        if (mbist_seq.done || mbist_seq.marching || mbist_seq.collecting ||
            mbist_seq.committing) begin
          fail("session flags outside a session");
        end
      end

      // Collar stand-ins answer the commands of this edge a round trip later
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        bits[partition] =
            collar_fail(partition, lbist_mem_cmd[partition], lbist_mem_active[partition]);
      end
      fail_schedule[(cycle+FailDelay)%HistoryDepth] = bits;
      if (in_session) begin
        log_fails(bits, lbist_mem_cmd[0], lbist_mem_cmd[SHARED_PARTITION], cluster_slot,
                  shared_slot);
      end
      for (int partition = 1; partition < NUM_CLUSTERS; partition++) begin
        if (lbist_mem_cmd[partition] !== lbist_mem_cmd[0]) begin
          fail($sformatf("cluster %0d command copy differs", partition));
        end
      end
      mem_lbist_fail <= fail_schedule[cycle%HistoryDepth];
      fail_schedule[cycle%HistoryDepth] = '0;
    end
  end

  // Outcome at done, from the answers and the reference's own fail map
  task automatic check_outcome();
    bit collar_failed[NUM_PARTITIONS];
    int repairs = 0;
    int transients = 0;
    bit any_failed = 0;
    cluster_mask_t fence = '0;
    mbist_result_e result;
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      position_mask_t mask = (partition == SHARED_PARTITION) ? regs_mbist_cfg.positions_shared :
          regs_mbist_cfg.positions_cluster;
      collar_failed[partition] = 0;
      for (int position = 0; position < MBIST_POSITIONS; position++) begin
        bit failed;
        if (!mask[position]) continue;
        failed = answer_unrepairable[partition][position] ||
            (!regs_mbist_cfg.repair_enable && answer_kept[partition][position] != 0);
        if (failed) collar_failed[partition] = 1;
        else repairs += $countones(answer_kept[partition][position]);
        transients += $countones(answer_released[partition][position]);
      end
    end
    if (aborted) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        collar_failed[partition] = (expected_map[partition] != '0);
      end
    end
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      if (collar_failed[partition]) any_failed = 1;
      if (partition < NUM_CLUSTERS) fence[partition] = collar_failed[partition];
    end
    if (aborted) result = MBIST_RESULT_ABORTED;
    else if (any_failed) result = MBIST_RESULT_FAIL;
    else if (regs_mbist_cfg.repair_enable && repairs > 0) result = MBIST_RESULT_REPAIRED;
    else result = MBIST_RESULT_PASS;
    results_seen[result]++;
    last_result = result;

    if (mbist_seq.result !== result) begin
      fail($sformatf("result %0d, expected %0d", mbist_seq.result, result));
    end
    if (mbist_seq.fence !== fence) begin
      fail($sformatf("fence %h, expected %h", mbist_seq.fence, fence));
    end
    if (mbist_seq.memory !== any_failed) begin
      fail($sformatf("memory class %b, expected %b", mbist_seq.memory, any_failed));
    end
    if (mbist_report_count.valid !== !aborted) begin
      fail("counter increments posted for an aborted session, or missing");
    end
    if (!aborted) begin
      int expected_repairs = regs_mbist_cfg.repair_enable ? repairs : 0;
      if (int'(mbist_report_count.repairs) != expected_repairs ||
          int'(mbist_report_count.transients) != transients) begin
        fail($sformatf(
             "repairs %0d transients %0d, expected %0d and %0d",
             mbist_report_count.repairs,
             mbist_report_count.transients,
             expected_repairs,
             transients
             ));
      end
    end
    begin
      bit flag_expected;
      flag_expected = pass2_run && (!aborted || stream_length + RoundTrip + 3 <= abort_edge + 1);
      if (mbist_regs.pass2 !== flag_expected) begin
        fail($sformatf("PASS2 flag %b, expected %b", mbist_regs.pass2, flag_expected));
      end
    end
  endtask

  // The pass-2 decision of the reference, taken once every pass-1 fail is known
  always @(negedge clk) begin
    if (rst_n && in_session && !pass2_decided && (cycle - march_edge) > stream_length) begin
      pass2_decided = 1;
      pass2_run = pass1_failed;
    end
  end

  // Configuration
  function automatic march_element_t random_element();
    march_element_t element = '0;
    element.op_count = 3'(1 + random_below(MARCH_OPS));
    element.down = 1'(random_below(2));
    element.pause = (random_below(4) == 0);
    for (int operation = 0; operation < MARCH_OPS; operation++) begin
      element.ops[operation].write  = 1'(random_below(2));
      element.ops[operation].invert = 1'(random_below(2));
    end
    return element;
  endfunction

  task automatic default_config();
    regs_mbist_cfg = '0;
    regs_mbist_cfg.repair_enable = 1'b1;
    regs_mbist_cfg.backgrounds = 4'b0001;
    regs_mbist_cfg.depth_cluster_m1 = 12'hFFF;
    regs_mbist_cfg.depth_shared_m1 = 12'hFFF;
    regs_mbist_cfg.positions_cluster = '1;
    regs_mbist_cfg.positions_shared = '1;
    regs_mbist_cfg.march_length = 4'(MARCH_C_MINUS_LENGTH);
    regs_mbist_cfg.march = MARCH_C_MINUS;
  endtask

  task automatic random_config();
    regs_mbist_cfg.repair_enable = random_below(4) != 0;
    regs_mbist_cfg.fresh = random_below(4) == 0;
    regs_mbist_cfg.backgrounds = 4'(random_below(16));
    regs_mbist_cfg.depth_cluster_m1 = 12'(random_below(24));
    regs_mbist_cfg.depth_shared_m1 = 12'(random_below(24));
    regs_mbist_cfg.positions_cluster = random_word() | random_word();
    regs_mbist_cfg.positions_shared = random_word() | random_word();
    if (random_below(8) == 0) regs_mbist_cfg.positions_shared = '0;
    regs_mbist_cfg.march_length = 4'(1 + random_below(MARCH_ELEMENTS));
    regs_mbist_cfg.pause_length = 20'(random_below(3) == 0 ? 0 : random_below(6));
    for (int element = 0; element < MARCH_ELEMENTS; element++) begin
      regs_mbist_cfg.march[element] = random_element();
    end

    // Now and then a value beyond the stored range, which the walk saturates itself
    if (random_below(8) == 0)
      regs_mbist_cfg.march_length = random_below(2) == 0 ? 4'd0 : 4'(9 + random_below(7));
    if (random_below(8) == 0) regs_mbist_cfg.march[0].op_count = random_below(2) == 0 ? 3'd0 : 3'd7;
  endtask

  // Fault plan: a few stuck addresses, optionally a storm that overflows the FIFO
  task automatic random_faults(input bit storm);
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      for (int position = 0; position < MBIST_POSITIONS; position++) begin
        stuck_passes[partition][position] = '0;
        stuck_addr[partition][position] = 0;
        answer_unrepairable[partition][position] = (random_below(40) == 0);
        answer_kept[partition][position] = (random_below(10) == 0) ? 4'(random_word()) : '0;
        answer_released[partition][position] = (random_below(10) == 0) ? 4'(random_word()) : '0;
      end
    end
    for (int fault = 0; fault < int'(random_below(4)); fault++) begin
      int partition = random_below(NUM_PARTITIONS);
      int position = random_below(MBIST_POSITIONS);
      stuck_addr[partition][position]   = random_below(24);
      stuck_passes[partition][position] = 2'(1 + random_below(3));
    end
    storm_rate = storm ? 1 + random_below(30) : 0;
    transient_rate = (random_below(3) == 0) ? 50 : 0;
  endtask

  task automatic clear_expectations();
    expected_map = '0;
    expected_entries.delete();
    expected_drops = 0;
    total_read_fails = 0;
    pass1_failed = 0;
    pass2_decided = 0;
    pass2_run = 0;
    aborted = 0;
  endtask

  // Session, started in the cycle that ends on edge M, with an optional discard
  task automatic run_session(input bit with_abort, input bit pop_during);
    int cluster_depth = int'(regs_mbist_cfg.depth_cluster_m1) + 1;
    int shared_depth = int'(regs_mbist_cfg.depth_shared_m1) + 1;
    int popped = 0;
    bit late_abort = with_abort && (late_offset != NoOffset || random_below(2) == 0);
    bit late_placed = 0;
    build_stream(regs_mbist_cfg, cluster_depth, stream_cluster);
    build_stream(regs_mbist_cfg, shared_depth, stream_shared);
    stream_length = (stream_cluster.size() > stream_shared.size()) ? stream_cluster.size() :
        stream_shared.size();
    clear_expectations();
    abort_planned = with_abort;
    abort_edge = !with_abort ? 0 :
        late_abort ? 32'h7FFF_FFFF : 1 + random_below(2 * stream_length + 4 * RoundTrip + 40);

    @(negedge clk);
    seq_mbist.start = 1'b1;
    march_edge = cycle + 1;
    in_session = 1;
    @(negedge clk);
    seq_mbist.start = 1'b0;
    sessions_run++;
    while (in_session) begin
      // A late abort is placed around the queries once the schedule after pass 1 is known
      if (late_abort && pass2_decided && !late_placed) begin
        late_placed = 1;
        abort_edge = final_edge_offset() - MBIST_QUERIES +
            ((late_offset != NoOffset) ? late_offset : int'(random_below(20)) - 3);
      end
      if (with_abort && cycle + 1 == march_edge + abort_edge) seq_mbist.discard = 1'b1;
      else seq_mbist.discard = 1'b0;
      regs_mbist.fifo_pop = pop_during && (random_below(8) == 0) && mbist_regs.fifo_count != 0;
      if (regs_mbist.fifo_pop) popped++;
      @(negedge clk);
    end
    seq_mbist.discard   = 1'b0;
    regs_mbist.fifo_pop = 1'b0;
    if (aborted) sessions_aborted++;
    if (with_abort && !aborted) aborts_after_commit++;
    if (aborted && abort_edge + 2 > final_edge_offset_completed) aborts_in_collect++;
    if (pass2_run) sessions_pass2++;
    popped_during_traffic += popped;
    repeat (6) @(negedge clk);
    check_log(pop_during, popped);
  endtask

  // Fail map, FIFO contents in order, and drops
  task automatic check_log(input bit popped_some, input int popped);
    if (mbist_regs.fail_map !== expected_map) begin
      fail("fail map differs from the injected fails");
    end
    if (!popped_some) begin
      int expected_saturated = (expected_drops > DropSaturation) ? DropSaturation : expected_drops;
      if (int'(mbist_regs.fifo_count) != expected_entries.size()) begin
        fail($sformatf(
             "FIFO holds %0d entries, expected %0d", mbist_regs.fifo_count, expected_entries.size()
             ));
      end
      if (int'(mbist_regs.fifo_dropped) != expected_saturated) begin
        fail($sformatf("drop count %0d, expected %0d", mbist_regs.fifo_dropped, expected_saturated
             ));
      end
      if (expected_entries.size() == MaxEntries) sessions_full_fifo++;
      foreach (expected_entries[index]) begin
        if (mbist_regs.fifo_head !== expected_entries[index]) begin
          fail($sformatf(
               "FIFO entry %0d is %h, expected %h",
               index,
               mbist_regs.fifo_head,
               expected_entries[index]
               ));
        end
        pop_one();
      end
    end else begin
      // With pops during the traffic only the totals are fixed
      int remaining = int'(mbist_regs.fifo_count);
      if (popped + remaining + int'(mbist_regs.fifo_dropped) != total_read_fails &&
          total_read_fails < DropSaturation) begin
        fail($sformatf(
             "popped %0d + held %0d + dropped %0d is not the %0d fails",
             popped,
             remaining,
             mbist_regs.fifo_dropped,
             total_read_fails
             ));
      end
      while (mbist_regs.fifo_count != 0) pop_one();
    end
    if (mbist_regs.fifo_head !== '0) fail("empty FIFO shows a head entry");
  endtask

  task automatic pop_one();
    regs_mbist.fifo_pop = 1'b1;
    @(negedge clk);
    regs_mbist.fifo_pop = 1'b0;
  endtask

  // Repair chains: per partition a plain shift register behind the stages
  localparam int MaxChain = 96;
  bit chain_bits[NUM_PARTITIONS][MaxChain];
  int chain_length[NUM_PARTITIONS];
  bit chain_image[NUM_PARTITIONS][MaxChain];
  bit chain_committed[NUM_PARTITIONS][MaxChain];
  int chain_updates[NUM_PARTITIONS];
  mem_chain_t chain_port[HistoryDepth][NUM_PARTITIONS];
  bit chain_out[HistoryDepth][NUM_PARTITIONS];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        int acting;
        mem_chain_t control;
        acting = (cycle - STAGES - 1 + HistoryDepth) % HistoryDepth;
        chain_port[cycle%HistoryDepth][partition] = lbist_mem_chain[partition];
        control = (cycle >= int'(STAGES) + 1) ? chain_port[acting][partition] : '0;
        if (control.capture) begin
          for (int index = 0; index < chain_length[partition]; index++) begin
            chain_bits[partition][index] = chain_image[partition][index];
          end
        end
        if (control.update) begin
          for (int index = 0; index < chain_length[partition]; index++) begin
            chain_committed[partition][index] = chain_bits[partition][index];
          end
          chain_updates[partition]++;
        end
        if (control.shift) begin
          for (int index = chain_length[partition] - 1; index > 0; index--) begin
            chain_bits[partition][index] = chain_bits[partition][index-1];
          end
          chain_bits[partition][0] = control.data;
        end
        chain_out[cycle%HistoryDepth][partition] = chain_bits[partition][chain_length[partition]-1];
        mem_lbist_chain[partition] <= (cycle >= int'(STAGES)) ?
            chain_out[(cycle - STAGES + HistoryDepth) % HistoryDepth][partition] : 1'b0;
      end
    end
  end

  // One chain write in the cycle that ends on edge W, with busy checked every cycle
  task automatic chain_write(input bit capture, input bit update, input bit shift,
                             input int partition, input logic [31:0] data);
    int write_edge;
    int busy_end = shift ? 2 * STAGES + 34 : STAGES + 3;
    logic [31:0] previous = mbist_regs.chain_data;
    regs_mbist.chain_capture = capture;
    regs_mbist.chain_update = update;
    regs_mbist.chain_shift = shift;
    regs_mbist.chain_partition = partition_t'(partition);
    regs_mbist.chain_data = data;
    write_edge = cycle + 1;
    @(negedge clk);
    regs_mbist = '0;
    chain_accesses++;
    for (int offset = 0; offset < busy_end + 3; offset++) begin
      bit busy_expected = (cycle - write_edge) < busy_end;
      if (mbist_regs.chain_busy !== busy_expected) begin
        fail($sformatf("chain busy %b at edge W + %0d", mbist_regs.chain_busy, cycle - write_edge));
      end
      if (shift && (cycle - write_edge) < busy_end && mbist_regs.chain_data !== previous) begin
        fail($sformatf("chain data changed at edge W + %0d", cycle - write_edge));
      end
      @(negedge clk);
    end
  endtask

  task automatic chain_test();
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      chain_length[partition] = 1 + random_below(MaxChain);
      for (int index = 0; index < MaxChain; index++) begin
        chain_image[partition][index] = 1'(random_below(2));
        chain_bits[partition][index]  = 1'(random_below(2));
      end
      chain_updates[partition] = 0;
    end
    for (int round = 0; round < 12; round++) begin
      int partition = random_below(NUM_PARTITIONS);
      int length = chain_length[partition];
      bit expected_content[MaxChain];
      logic [31:0] expected_out;
      logic [31:0] data = random_word();
      int words = 1 + random_below(4);

      // Capture, then shift some words and compare each word's out bits
      chain_write(1, 0, 0, partition, '0);
      for (int index = 0; index < length; index++)
      expected_content[index] = chain_image[partition][index];
      for (int word = 0; word < words; word++) begin
        data = random_word();
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          expected_out[bit_index] = expected_content[length-1];
          for (int index = length - 1; index > 0; index--)
          expected_content[index] = expected_content[index-1];
          expected_content[0] = data[bit_index];
        end
        chain_write(0, 0, 1, partition, data);
        if (mbist_regs.chain_data !== expected_out) begin
          fail($sformatf(
               "partition %0d chain word %h, expected %h",
               partition,
               mbist_regs.chain_data,
               expected_out
               ));
        end
      end

      // Update copies the shifted-in content
      chain_write(0, 1, 0, partition, '0);
      for (int index = 0; index < length; index++) begin
        if (chain_committed[partition][index] !== expected_content[index]) begin
          fail($sformatf("partition %0d chain bit %0d after update", partition, index));
          break;
        end
      end

      // Other partitions saw nothing
      for (int other = 0; other < NUM_PARTITIONS; other++) begin
        if (other != partition && chain_updates[other] != 0) begin
          fail($sformatf("partition %0d updated by an access to %0d", other, partition));
        end
      end
      chain_updates[partition] = 0;
    end
  endtask

  // A core reset in mid-session: every output falls at once, and the next session starts clean
  task automatic reset_mid_session();
    int cluster_depth = int'(regs_mbist_cfg.depth_cluster_m1) + 1;
    build_stream(regs_mbist_cfg, cluster_depth, stream_cluster);
    checks_off = 1;
    @(negedge clk);
    seq_mbist.start = 1'b1;
    @(negedge clk);
    seq_mbist.start = 1'b0;
    repeat (1 + random_below(40)) @(negedge clk);
    #1 rst_n = 1'b0;
    #1;
    if (lbist_mem_cmd !== '0 || lbist_mem_active !== '0 || lbist_mem_chain !== '0 ||
        mbist_regs.fifo_count !== '0 || mbist_regs.fail_map !== '0 || mbist_regs.chain_data !== '0) begin
      fail("outputs not at their reset values during a core reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    resets_mid_session++;
    repeat (2 * RoundTrip) @(negedge clk);
    checks_off = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    sessions_run = 0;
    sessions_pass2 = 0;
    sessions_aborted = 0;
    sessions_full_fifo = 0;
    results_seen = '{default: 0};
    chain_accesses = 0;
    resets_mid_session = 0;
    popped_during_traffic = 0;
    aborts_after_commit = 0;
    aborts_in_collect = 0;
    march_edge = 0;
    in_session = 0;
    checks_off = 0;
    seq_mbist = '0;
    regs_mbist = '0;
    mem_lbist_fail = '0;
    mem_lbist_chain = '0;
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) chain_length[partition] = 1;
    default_config();
    random_faults(0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // March C- over the full depth, clean, then with stuck cells and a transient
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      for (int position = 0; position < MBIST_POSITIONS; position++) begin
        answer_unrepairable[partition][position] = 0;
        answer_kept[partition][position] = 0;
        answer_released[partition][position] = 0;
        stuck_passes[partition][position] = '0;
      end
    end
    storm_rate = 0;
    transient_rate = 0;
    run_session(0, 0);
    if (pass2_run || last_result != MBIST_RESULT_PASS) fail("clean March C- did not pass alone");
    stuck_addr[3][5] = 9;
    stuck_passes[3][5] = 2'b11;
    stuck_addr[SHARED_PARTITION][0] = 4095;
    stuck_passes[SHARED_PARTITION][0] = 2'b01;
    answer_kept[3][5] = 4'b0001;
    answer_released[SHARED_PARTITION][0] = 4'b0001;
    run_session(0, 0);
    if (!pass2_run || last_result != MBIST_RESULT_REPAIRED)
      fail("March C- with faults not repaired");

    // Random tables, fault plans, aborts, storms and pops
    for (int session = 0; session < int'(SESSIONS); session++) begin
      random_config();
      random_faults(random_below(3) == 0);
      run_session(random_below(3) == 0, random_below(5) == 0);
      if (random_below(10) == 0) reset_mid_session();
    end

    // A full FIFO and every collar failing in one cycle
    random_config();
    random_faults(0);
    regs_mbist_cfg.positions_cluster = '1;
    regs_mbist_cfg.positions_shared = '1;
    storm_rate = 1000;
    run_session(0, 0);
    storm_rate = 0;

    chain_test();
    reset_mid_session();
    default_config();
    regs_mbist_cfg.depth_cluster_m1 = 12'd31;
    regs_mbist_cfg.depth_shared_m1  = 12'd7;
    random_faults(0);
    run_session(1, 0);

    // Aborts in the middle of the queries and one edge after COMMIT has left
    late_offset = 4;
    run_session(1, 0);
    late_offset = MBIST_QUERIES;
    run_session(1, 0);
    late_offset = NoOffset;

    // Coverage of the traffic itself
    if (sessions_pass2 == 0) fail("no session ran pass 2");
    if (sessions_aborted == 0) fail("no session was aborted");
    if (sessions_full_fifo == 0) fail("the FIFO never filled");
    if (results_seen[MBIST_RESULT_PASS] == 0 || results_seen[MBIST_RESULT_REPAIRED] == 0 ||
        results_seen[MBIST_RESULT_FAIL] == 0 || results_seen[MBIST_RESULT_ABORTED] == 0) begin
      fail("not every result was reached");
    end
    if (popped_during_traffic == 0) fail("no pop met the traffic");
    if (aborts_after_commit == 0) fail("no abort came after COMMIT had left");
    if (aborts_in_collect == 0) fail("no abort met the status queries");
    if (chain_accesses == 0) fail("no chain access");

    if (errors == 0) begin
      $display(
          "PASS wkl_mbist: K=%0d, %0d sessions (%0d with pass 2, %0d aborted, %0d of them in the queries, %0d aborts after COMMIT, %0d full FIFO), %0d chain accesses, %0d resets",
          STAGES, sessions_run, sessions_pass2, sessions_aborted, aborts_in_collect,
          aborts_after_commit, sessions_full_fifo, chain_accesses, resets_mid_session);
      $finish;
    end else begin
      $display("FAIL wkl_mbist: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #(HalfPeriod * 2 * 3_000_000);
    $display("FAIL wkl_mbist: time-out");
    $fatal(1);
  end

endmodule
