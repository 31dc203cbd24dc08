// Unit test for wkl_cmp against its own model of the compare, drop and vote rules
module wkl_cmp_tb #(
    parameter int unsigned SEED = 1
);
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Sessions = 160;
  localparam int SaturationWords = 4600;
  localparam int WatchdogCycles = 600000;

  // Entry k of a word that enters in cycle t is pushed in cycle t + 2 + k
  localparam int PushLatency = 2;
  localparam int PushSlots = 4;
  localparam int VoteBound = 40;
  localparam int SnapshotWaitBound = 64;
  localparam int StatusSettle = 4;
  localparam int DropSaturation = 65535;

  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Design under test
  cfg_t regs_cfg;
  logic seq_session_clear;
  compact_t [NUM_CLUSTERS-1:0] compactor_word;
  tag_t compactor_tag;
  snapshot_t seq_cmp_snapshot;
  vote_t cmp_seq_vote;
  cluster_mask_t cmp_seq_failed;
  logic cmp_seq_busy;
  logic cmp_seq_vote_busy;
  logic regs_cmp_fifo_pop;
  cmp_status_t cmp_regs_status;

  wkl_cmp dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg         (regs_cfg),
      .seq_session_clear(seq_session_clear),
      .compactor_word   (compactor_word),
      .compactor_tag    (compactor_tag),
      .seq_cmp_snapshot (seq_cmp_snapshot),
      .cmp_seq_vote     (cmp_seq_vote),
      .cmp_seq_failed   (cmp_seq_failed),
      .cmp_seq_busy     (cmp_seq_busy),
      .cmp_seq_vote_busy(cmp_seq_vote_busy),
      .regs_cmp_fifo_pop(regs_cmp_fifo_pop),
      .cmp_regs_status  (cmp_regs_status)
  );

  // Random numbers
  int unsigned seed_state;

  function automatic int unsigned random_word();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return random_word() % limit;
  endfunction

  // Model state
  fail_entry_t model_fifo[$];
  int schedule_cycle[$];
  fail_entry_t schedule_entry[$];
  int unsigned model_dropped;
  bit model_overflow;
  bit model_no_majority;
  first_fail_t model_first_fail[NUM_CLUSTERS];
  vote_fail_t model_vote_fail[NUM_CLUSTERS];
  bit vote_outstanding;
  vote_t expected_vote;
  cluster_mask_t expected_differ;
  int vote_sent_cycle;
  bit snapshot_pending;
  int snapshot_pending_cycle;
  snapshot_t snapshot_next;

  int cycle;
  int last_event_cycle;
  int last_word_cycle;
  int errors;

  // Things the traffic must have reached
  int words_compared;
  int majority_words;
  int tie_words;
  int too_few_words;
  int slot_drops;
  int full_drops;
  int full_push_pops;
  int unpushed_first_fails;
  int votes_majority;
  int votes_none;
  int vote_fails_set;
  int mid_clears;
  int resets;
  int saturations;
  int settled_checks;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_cmp: %s at cycle %0d", message, cycle);
  endtask

  function automatic int popcount(input cluster_mask_t bits);
    int total = 0;
    for (int index = 0; index < NUM_CLUSTERS; index++) total += int'(bits[index]);
    return total;
  endfunction

  function automatic cluster_mask_t model_failed();
    cluster_mask_t mask = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      mask[c] = model_first_fail[c].valid || model_vote_fail[c].valid;
    end
    return mask;
  endfunction

  task automatic model_clear();
    model_fifo.delete();
    schedule_cycle.delete();
    schedule_entry.delete();
    model_dropped = 0;
    model_overflow = 1'b0;
    model_no_majority = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      model_first_fail[c] = '0;
      model_vote_fail[c]  = '0;
    end
    vote_outstanding = 1'b0;
    last_event_cycle = cycle;
    last_word_cycle  = -100;
  endtask

  task automatic model_drop(input int count);
    model_dropped = (model_dropped + count > DropSaturation) ? DropSaturation :
        model_dropped + count;
    if (model_dropped == DropSaturation) saturations++;
    model_overflow   = 1'b1;
    last_event_cycle = cycle;
  endtask

  function automatic fail_entry_t make_entry(input bit no_majority, input int cluster,
                                             input compact_t mismatch, input shift_t shift,
                                             input pattern_t pattern);
    fail_entry_t entry;
    entry.no_majority = no_majority;
    entry.cluster = cluster_t'(cluster);
    entry.mismatch = mismatch;
    entry.shift = shift;
    entry.pattern = pattern;
    return entry;
  endfunction

  task automatic schedule_push(input int push_cycle, input fail_entry_t entry);
    schedule_cycle.push_back(push_cycle);
    schedule_entry.push_back(entry);
  endtask

  // Cycle compare rules, applied to a word that enters in this cycle
  task automatic model_word(input compact_t [NUM_CLUSTERS-1:0] words, input cluster_mask_t enable,
                            input pattern_t pattern, input shift_t shift);
    int enabled;
    int count;
    int slot;
    compact_t tie;
    compact_t majority;
    compact_t mismatch;
    fail_entry_t entry;

    enabled = popcount(enable);
    tie = '0;
    majority = '0;
    for (int position = 0; position < COMPACT_WIDTH; position++) begin
      count = 0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (enable[c] && words[c][position]) count++;
      end
      if (2 * count == enabled) tie[position] = 1'b1;
      if (2 * count > enabled) majority[position] = 1'b1;
    end

    words_compared++;
    last_event_cycle = cycle;
    last_word_cycle  = cycle;
    if (enabled < 3 || tie != '0) begin
      if (enabled < 3) too_few_words++;
      else tie_words++;
      entry = make_entry(1'b1, 0, (enabled < 3) ? '1 : tie, shift, pattern);
      schedule_push(cycle + PushLatency, entry);
      model_no_majority = 1'b1;
      return;
    end

    majority_words++;
    slot = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      mismatch = words[c] ^ majority;
      if (enable[c] && mismatch != '0) begin
        if (slot < PushSlots) begin
          entry = make_entry(1'b0, c, mismatch, shift, pattern);
          schedule_push(cycle + PushLatency + slot, entry);
        end else begin
          model_drop(1);
          slot_drops++;
          if (!model_first_fail[c].valid) unpushed_first_fails++;
        end
        if (!model_first_fail[c].valid) begin
          model_first_fail[c].valid   = 1'b1;
          model_first_fail[c].pattern = pattern;
          model_first_fail[c].shift   = shift;
        end
        slot++;
      end
    end
  endtask

  // Interval vote by counting every enabled cluster's copies
  task automatic model_snapshot(input snapshot_t snapshot, input cluster_mask_t enable);
    int enabled;
    int copies;
    bit found;
    signature_t majority;

    enabled = popcount(enable);
    found = 1'b0;
    majority = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!enable[c]) continue;
      copies = 0;
      for (int other = 0; other < NUM_CLUSTERS; other++) begin
        if (enable[other] && snapshot.cluster_signature[other] == snapshot.cluster_signature[c]) begin
          copies++;
        end
      end
      if (enabled >= 3 && 2 * copies > enabled) begin
        found = 1'b1;
        majority = snapshot.cluster_signature[c];
      end
    end
    expected_vote.valid = 1'b1;
    expected_vote.interval = snapshot.interval;
    expected_vote.no_majority = !found;
    expected_vote.majority = majority;
    expected_differ = '0;
    if (found) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        expected_differ[c] = enable[c] && (snapshot.cluster_signature[c] != majority);
      end
    end
    vote_outstanding = 1'b1;
    vote_sent_cycle  = cycle;
  endtask

  // Checks of the state after the previous clock edge
  task automatic check_outputs();
    fail_entry_t expected_head;
    cluster_mask_t expected_failed;
    bit pushes_ahead;

    if (int'(cmp_regs_status.count) != model_fifo.size()) begin
      fail($sformatf("count %0d, model %0d", cmp_regs_status.count, model_fifo.size()));
    end
    expected_head = (model_fifo.size() != 0) ? model_fifo[0] : '0;
    if (cmp_regs_status.head !== expected_head) begin
      fail($sformatf("head %h, model %h", cmp_regs_status.head, expected_head));
    end

    // Vote result
    if (cmp_seq_vote.valid) begin
      if (!vote_outstanding) begin
        fail("vote result without a snapshot");
      end else begin
        if (cmp_seq_vote !== expected_vote) begin
          fail($sformatf("vote %h, model %h", cmp_seq_vote, expected_vote));
        end
        if (expected_vote.no_majority) votes_none++;
        else votes_majority++;
        if (expected_vote.no_majority) model_no_majority = 1'b1;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (expected_differ[c] && !model_vote_fail[c].valid) begin
            model_vote_fail[c].valid = 1'b1;
            model_vote_fail[c].interval = expected_vote.interval;
            vote_fails_set++;
          end
        end
        vote_outstanding = 1'b0;
        last_event_cycle = cycle;
      end
    end else if (vote_outstanding && (cycle - vote_sent_cycle > VoteBound)) begin
      fail("no vote result");
      vote_outstanding = 1'b0;
    end

    // Busy covers words in flight, entries still to push and a running vote
    pushes_ahead = 1'b0;
    for (int index = 0; index < schedule_cycle.size(); index++) begin
      if (schedule_cycle[index] > cycle) pushes_ahead = 1'b1;
    end
    if (!cmp_seq_busy && (pushes_ahead || (cycle - last_word_cycle <= 2) ||
                          (vote_outstanding && !cmp_seq_vote.valid))) begin
      fail("busy low with work in flight");
    end

    // Once busy is low the failed mask is final
    expected_failed = model_failed();
    if (!cmp_seq_busy && !cmp_seq_vote.valid && cmp_seq_failed !== expected_failed) begin
      fail($sformatf("failed %h, model %h", cmp_seq_failed, expected_failed));
    end

    // Counters and flags, once no event is in flight
    if (cycle - last_event_cycle >= StatusSettle) begin
      settled_checks++;
      if (int'(cmp_regs_status.dropped) != model_dropped) begin
        fail($sformatf("dropped %0d, model %0d", cmp_regs_status.dropped, model_dropped));
      end
      if (cmp_regs_status.overflow !== model_overflow) fail("overflow flag");
      if (cmp_regs_status.no_majority !== model_no_majority) fail("no-majority flag");
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (cmp_regs_status.first_fail[c] !== model_first_fail[c]) begin
          fail($sformatf(
               "first fail %0d: %h, model %h", c, cmp_regs_status.first_fail[c], model_first_fail[c]
               ));
        end
        if (cmp_regs_status.vote_fail[c] !== model_vote_fail[c]) begin
          fail($sformatf(
               "vote fail %0d: %h, model %h", c, cmp_regs_status.vote_fail[c], model_vote_fail[c]));
        end
      end
    end
  endtask

  // Background traffic
  int pop_percent;
  cluster_mask_t session_enable;
  bit release_pending;

  // One core cycle: check, drive the inputs for this cycle, and move the model
  task automatic step(input bit word_valid, input bit word_compare,
                      input compact_t [NUM_CLUSTERS-1:0] words, input pattern_t pattern,
                      input shift_t shift, input bit clear);
    bit push_now;
    bit popped;
    bit was_full;
    fail_entry_t pushed;

    @(negedge clk);
    if (release_pending) begin
      rst_n = 1'b1;
      release_pending = 1'b0;
    end
    check_outputs();

    regs_cfg.compare_enable = session_enable;
    seq_session_clear = clear;
    regs_cmp_fifo_pop = (random_below(100) < pop_percent);
    compactor_word = words;
    compactor_tag = '0;
    compactor_tag.valid = word_valid;
    compactor_tag.compare = word_compare;
    compactor_tag.pattern = pattern;
    compactor_tag.shift = shift;
    compactor_tag.last_shift = random_below(2) == 0;
    compactor_tag.interval_end = random_below(2) == 0;

    // Snapshots go out only while the vote is free, as the sequencer does
    seq_cmp_snapshot = '0;
    if (snapshot_pending && !cmp_seq_vote_busy && !clear) begin
      seq_cmp_snapshot = snapshot_next;
      snapshot_pending = 1'b0;
    end else if (snapshot_pending && (cycle - snapshot_pending_cycle > SnapshotWaitBound)) begin
      fail("snapshot held back by busy");
      snapshot_pending = 1'b0;
    end

    if (clear) begin
      model_clear();
      snapshot_pending = 1'b0;
    end else begin
      push_now = (schedule_cycle.size() != 0) && (schedule_cycle[0] == cycle);
      if (push_now) begin
        void'(schedule_cycle.pop_front());
        pushed = schedule_entry.pop_front();
      end
      if (schedule_cycle.size() != 0 && schedule_cycle[0] <= cycle) begin
        fail("model scheduled two pushes in one cycle");
      end
      was_full = (model_fifo.size() == FAIL_FIFO_DEPTH);
      popped   = regs_cmp_fifo_pop && (model_fifo.size() != 0);
      if (popped) void'(model_fifo.pop_front());
      if (push_now) begin
        last_event_cycle = cycle;
        if (model_fifo.size() < FAIL_FIFO_DEPTH) begin
          model_fifo.push_back(pushed);
          if (was_full) full_push_pops++;
        end else begin
          model_drop(1);
          full_drops++;
        end
      end
      if (word_valid && word_compare) model_word(words, session_enable, pattern, shift);
      if (seq_cmp_snapshot.valid) model_snapshot(seq_cmp_snapshot, session_enable);
    end
    cycle++;
  endtask

  task automatic idle(input int cycles);
    for (int index = 0; index < cycles; index++) step(1'b0, 1'b0, '0, '0, '0, 1'b0);
  endtask

  // Word generation
  typedef enum int {
    WORDS_EQUAL,
    WORDS_FEW_FLIPS,
    WORDS_MANY_FLIPS,
    WORDS_RANDOM,
    WORDS_ALL_FAIL
  } word_mode_e;

  function automatic compact_t [NUM_CLUSTERS-1:0] make_words(input word_mode_e mode);
    compact_t [NUM_CLUSTERS-1:0] words;
    compact_t base;
    int flips;
    base = compact_t'(random_word());
    for (int c = 0; c < NUM_CLUSTERS; c++) words[c] = base;
    case (mode)
      WORDS_FEW_FLIPS: flips = 1 + int'(random_below(3));
      WORDS_MANY_FLIPS: flips = 4 + int'(random_below(5));
      default: flips = 0;
    endcase
    for (int index = 0; index < flips; index++) begin
      words[random_below(NUM_CLUSTERS)] ^= compact_t'(1) << random_below(COMPACT_WIDTH);
    end
    if (mode == WORDS_RANDOM) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) words[c] = compact_t'(random_word());
    end
    // Every cluster flips its own position, so all fail while every position has a majority
    if (mode == WORDS_ALL_FAIL) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) words[c] = base ^ (compact_t'(1) << c);
    end
    return words;
  endfunction

  function automatic cluster_mask_t make_enable();
    cluster_mask_t enable;
    int size;
    case (random_below(
        10
    ))
      0, 1, 2, 3: enable = '1;
      4, 5: enable = cluster_mask_t'(random_word());
      6: begin
        // Fewer than three clusters
        enable = '0;
        size   = int'(random_below(3));
        for (int index = 0; index < size; index++) enable[random_below(NUM_CLUSTERS)] = 1'b1;
      end
      default: begin
        // An even count, so that ties can happen
        enable = '0;
        size   = 2 * (2 + int'(random_below(7)));
        while (popcount(enable) < size) enable[random_below(NUM_CLUSTERS)] = 1'b1;
      end
    endcase
    return enable;
  endfunction

  function automatic snapshot_t make_snapshot(input interval_t interval);
    snapshot_t snapshot;
    signature_t pool[3];
    int split;
    for (int index = 0; index < 3; index++) pool[index] = signature_t'(random_word());
    snapshot = '0;
    snapshot.valid = 1'b1;
    snapshot.interval = interval;
    split = int'(random_below(NUM_CLUSTERS + 1));
    case (random_below(
        5
    ))
      0: for (int c = 0; c < NUM_CLUSTERS; c++) snapshot.cluster_signature[c] = pool[0];
      1: begin
        for (int c = 0; c < NUM_CLUSTERS; c++) snapshot.cluster_signature[c] = pool[0];
        for (int index = 0; index < 3; index++) begin
          snapshot.cluster_signature[random_below(NUM_CLUSTERS)] = pool[1+random_below(2)];
        end
      end
      2: begin
        // Two camps of random size, often a tie
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          snapshot.cluster_signature[c] = (c < split) ? pool[0] : pool[1];
        end
      end
      3:
      for (int c = 0; c < NUM_CLUSTERS; c++) snapshot.cluster_signature[c] = pool[random_below(3)];
      default: begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          snapshot.cluster_signature[c] = signature_t'(random_word());
        end
      end
    endcase
    return snapshot;
  endfunction

  // One session: clear, then passes of words with capture gaps, snapshots at interval ends
  task automatic run_session(input int session);
    int passes;
    int length;
    int settle;
    int spacing;
    int mid_clear_pass;
    word_mode_e mode;
    pattern_t pattern;
    interval_t interval;

    session_enable = make_enable();
    case (random_below(
        4
    ))
      0: pop_percent = 0;
      1: pop_percent = 5;
      2: pop_percent = 30;
      default: pop_percent = 90;
    endcase
    step(1'b0, 1'b0, '0, '0, '0, 1'b1);
    idle(2);

    passes = 2 + int'(random_below(6));
    mid_clear_pass = (random_below(10) == 0) ? 1 + int'(random_below(passes - 1)) : -1;
    pattern = pattern_t'(random_word());
    interval = interval_t'(random_word());
    for (int pass = 0; pass < passes; pass++) begin
      length = 1 + int'(random_below(12));
      settle = 1 + int'(random_below(20));
      mode   = word_mode_e'(random_below(5));
      for (int shift = 0; shift < length; shift++) begin
        spacing = (random_below(4) == 0) ? 4 + int'(random_below(3)) : 4;
        step(1'b1, pass != 0, make_words(mode), pattern, shift_t'(shift), 1'b0);
        if (pass == mid_clear_pass && shift == length / 2) begin
          step(1'b0, 1'b0, '0, '0, '0, 1'b1);
          mid_clears++;
          spacing--;
        end
        if (shift != length - 1) idle(spacing - 1);
      end

      // Interval end on the last word of some passes
      // Only the last interval of a session may follow a vote closely
      if (pass != 0 && !snapshot_pending &&
          (pass == passes - 1 || (!vote_outstanding && random_below(
              2
          ) == 0))) begin
        snapshot_next = make_snapshot(interval);
        snapshot_pending = 1'b1;
        snapshot_pending_cycle = cycle;
        interval++;
      end
      if (pass != 0) pattern++;

      // Capture window: the next word comes 3 + 2S cycles after the last one
      idle(2 + 2 * settle);
    end

    // Drain
    pop_percent = (session % 3 == 0) ? 0 : 50;
    idle(60);
  endtask

  // The drop counter saturates at 16 bits. The few pops meet pushes on a full FIFO.
  task automatic run_saturation();
    session_enable = '1;
    pop_percent = 0;
    step(1'b0, 1'b0, '0, '0, '0, 1'b1);
    pop_percent = 10;
    for (int word = 0; word < SaturationWords; word++) begin
      step(1'b1, 1'b1, make_words(WORDS_ALL_FAIL), pattern_t'(word), shift_t'(word), 1'b0);
      idle(3);
    end
    idle(20);
    if (model_dropped != DropSaturation) fail("saturation run did not saturate");
    pop_percent = 100;
    idle(80);
  endtask

  // Core reset in mid-traffic, then a word in the first cycle after it
  task automatic run_reset();
    session_enable = '1;
    pop_percent = 20;
    for (int word = 0; word < 6; word++) begin
      step(1'b1, 1'b1, make_words(WORDS_MANY_FLIPS), pattern_t'(word), shift_t'(word), 1'b0);
      idle(3);
    end
    step(1'b1, 1'b1, make_words(WORDS_MANY_FLIPS), '0, '0, 1'b0);
    snapshot_next = make_snapshot('0);
    snapshot_pending = 1'b1;
    snapshot_pending_cycle = cycle;
    idle(1 + int'(random_below(3)));
    @(negedge clk);
    #2 rst_n = 1'b0;
    model_clear();
    snapshot_pending = 1'b0;
    resets++;
    @(negedge clk);
    release_pending = 1'b1;
    step(1'b1, 1'b1, make_words(WORDS_ALL_FAIL), 16'h1234, 8'h56, 1'b0);
    idle(60);
  endtask

  initial begin
    seed_state = (SEED == 0) ? 32'h1 : SEED;
    errors = 0;
    cycle = 0;
    last_event_cycle = 0;
    last_word_cycle = -100;
    snapshot_pending = 1'b0;
    vote_outstanding = 1'b0;
    release_pending = 1'b0;
    regs_cfg = '0;
    seq_session_clear = 1'b0;
    compactor_word = '0;
    compactor_tag = '0;
    seq_cmp_snapshot = '0;
    regs_cmp_fifo_pop = 1'b0;
    session_enable = '1;
    pop_percent = 0;
    model_clear();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int session = 0; session < Sessions; session++) begin
      run_session(session);
      if (session == Sessions / 2) run_reset();
    end
    run_saturation();

    if (majority_words == 0 || tie_words == 0 || too_few_words == 0 || slot_drops == 0 ||
        full_drops == 0 || full_push_pops == 0 || unpushed_first_fails == 0 ||
        votes_majority == 0 || votes_none == 0 || vote_fails_set == 0 || mid_clears == 0 ||
        resets == 0 || saturations == 0) begin
      fail($sformatf(
           "traffic missed a case: %0d majority, %0d tie, %0d too few, %0d slot drops, %0d full drops, %0d full push-pop, %0d unpushed first fails, %0d votes, %0d no-majority votes, %0d vote fails, %0d clears, %0d resets, %0d saturations",
           majority_words,
           tie_words,
           too_few_words,
           slot_drops,
           full_drops,
           full_push_pops,
           unpushed_first_fails,
           votes_majority,
           votes_none,
           vote_fails_set,
           mid_clears,
           resets,
           saturations
           ));
    end

    if (errors == 0) begin
      $display(
          "PASS wkl_cmp: %0d words (%0d tie, %0d too few), %0d slot drops, %0d full drops, %0d full push-pop, %0d votes (%0d no majority), %0d settled checks",
          words_compared, tie_words, too_few_words, slot_drops, full_drops, full_push_pops,
          votes_majority + votes_none, votes_none, settled_checks);
      $finish;
    end else begin
      $display("FAIL wkl_cmp: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_cmp: watchdog");
    $fatal(1);
  end

endmodule
