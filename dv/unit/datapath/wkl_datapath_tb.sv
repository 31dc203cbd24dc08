// Unit test for the stimulus and response datapath against a model written from the
// interface specification's formulas and constant tables
module wkl_datapath_tb
  import wkl_pkg::*;
  import wkl_tables_pkg::PRPG_NEXT_MASK;
  import wkl_tables_pkg::PRPG_INJECT_STAGE;
  import wkl_tables_pkg::PS_CLUSTER_MASK;
  import wkl_tables_pkg::PS_SHARED_MASK;
  import wkl_tables_pkg::COMPACTOR_CLUSTER_COLUMN;
  import wkl_tables_pkg::COMPACTOR_SHARED_COLUMN;
  import wkl_tables_pkg::MISR_POLY;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned SESSIONS = 40
);

  localparam int HalfPeriod = 5;
  localparam int ClusterCopies = NUM_CLUSTERS;
  localparam int ChanFirst = 7;
  localparam int ChanLast = 10;
  localparam int WatchdogCycles = 400000;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  // Stimulus side
  logic seq_prpg_load;
  prpg_t seq_prpg_seed;
  logic occ_prpg_advance;
  logic decomp_prpg_clear;
  compact_t decomp_prpg_inject;
  logic decomp_compressed_mode;
  logic seq_session_clear;
  prpg_t prpg_state;
  logic [NUM_CHAINS-1:0] lbist_chain_scan_in;

  wkl_prpg u_prpg (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_prpg_load     (seq_prpg_load),
      .seq_prpg_seed     (seq_prpg_seed),
      .occ_prpg_advance  (occ_prpg_advance),
      .decomp_prpg_clear (decomp_prpg_clear),
      .decomp_prpg_inject(decomp_prpg_inject),
      .prpg_state        (prpg_state)
  );

  wkl_phase_shifter u_phase_shifter (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (cfg),
      .seq_session_clear     (seq_session_clear),
      .occ_prpg_advance      (occ_prpg_advance),
      .decomp_compressed_mode(decomp_compressed_mode),
      .prpg_state            (prpg_state),
      .lbist_chain_scan_in   (lbist_chain_scan_in)
  );

  // Response side, every partition and the output channels
  tag_t seq_resp_tag;
  stream_masks_t decomp_xctl_stream;
  cluster_chains_t xctl_cluster_mask;
  shared_chains_t xctl_shared_mask;
  cluster_chains_t [ClusterCopies-1:0] cluster_scan_out;
  shared_chains_t shared_scan_out;
  compact_t [ClusterCopies:0] compactor_word;
  tag_t [ClusterCopies:0] compactor_tag;
  signature_t [ClusterCopies:0] misr_signature;
  tag_t [ClusterCopies:0] misr_tag;
  logic [NUM_CHANNELS-1:0] lbist_tester_chan;

  wkl_xctl u_xctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cfg          (cfg),
      .seq_resp_tag      (seq_resp_tag),
      .decomp_xctl_stream(decomp_xctl_stream),
      .seq_xctl_stored   (1'b0),
      .xctl_cluster_mask (xctl_cluster_mask),
      .xctl_shared_mask  (xctl_shared_mask)
  );

  wkl_tester_io u_tester_io (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg         (cfg),
      .compactor_tag    (compactor_tag[ClusterCopies]),
      .compactor_word   (compactor_word),
      .lbist_tester_chan(lbist_tester_chan)
  );

  for (genvar partition = 0; partition <= ClusterCopies; partition++) begin : g_partition
    localparam bit IsShared = (partition == ClusterCopies);

    if (IsShared) begin : g_shared
      wkl_compactor #(
          .SHARED(1'b1),
          .CHAINS(SHARED_CHAINS)
      ) u_compactor (
          .clk           (clk),
          .rst_n         (rst_n),
          .seq_resp_tag  (seq_resp_tag),
          .part_scan_out (shared_scan_out),
          .xctl_mask     (xctl_shared_mask),
          .compactor_word(compactor_word[partition]),
          .compactor_tag (compactor_tag[partition])
      );
    end else begin : g_cluster
      wkl_compactor #(
          .SHARED(1'b0),
          .CHAINS(CLUSTER_CHAINS)
      ) u_compactor (
          .clk           (clk),
          .rst_n         (rst_n),
          .seq_resp_tag  (seq_resp_tag),
          .part_scan_out (cluster_scan_out[partition]),
          .xctl_mask     (xctl_cluster_mask),
          .compactor_word(compactor_word[partition]),
          .compactor_tag (compactor_tag[partition])
      );
    end

    wkl_misr u_misr (
        .clk              (clk),
        .rst_n            (rst_n),
        .seq_session_clear(seq_session_clear),
        .compactor_word   (compactor_word[partition]),
        .compactor_tag    (compactor_tag[partition]),
        .misr_signature   (misr_signature[partition]),
        .misr_tag         (misr_tag[partition])
    );
  end

  // Model state
  prpg_t model_x;
  cluster_chains_t model_hold_cluster;
  shared_chains_t model_hold_shared;
  cluster_chains_t model_scan_in_cluster;
  shared_chains_t model_scan_in_shared;
  logic model_copy_pending;
  cluster_chains_t model_mask_cluster;
  shared_chains_t model_mask_shared;
  logic model_mask_pending;
  cluster_chains_t model_next_mask_cluster;
  shared_chains_t model_next_mask_shared;
  signature_t [ClusterCopies:0] model_misr;

  // Words due at a given cycle
  compact_t [ClusterCopies:0] due_word[int];
  tag_t due_tag[int];
  logic [NUM_CHANNELS-1:0] due_chan[int];

  int cycle;
  int errors;
  int checks;
  int words_checked;
  int compared_words;
  int all_masked_words;
  int low_toggle_holds;
  int resets;
  int injected_advances;
  int channel_words;
  int stream_masked_bits;

  // Reference formulas

  // x' = A x, taken column by column: state bit j flips every next-state bit whose
  // row names j
  function automatic prpg_t model_advance(input prpg_t x, input compact_t inject);
    prpg_t next = '0;
    for (int j = 0; j < PRPG_WIDTH; j++) begin
      if (x[j]) begin
        for (int i = 0; i < PRPG_WIDTH; i++) begin
          if (PRPG_NEXT_MASK[i][j]) next[i] = !next[i];
        end
      end
    end
    for (int c = 0; c < COMPACT_WIDTH; c++) begin
      if (inject[c]) next[PRPG_INJECT_STAGE[c]] = !next[PRPG_INJECT_STAGE[c]];
    end
    return next;
  endfunction

  function automatic bit odd(input logic [63:0] value);
    return ($countones(value) % 2) == 1;
  endfunction

  function automatic bit model_toggle(input prpg_t x, input low_toggle_e rate);
    case (rate)
      TOGGLE_OFF: return 1'b1;
      TOGGLE_HALF: return x[63];
      TOGGLE_QUARTER: return x[63] && x[62];
      default: return x[63] && x[62] && x[61];
    endcase
  endfunction

  function automatic bit window_masks(input window_t entry, input bit shared_class, input int chain,
                                      input int shift);
    return entry.valid && (entry.shared_class == shared_class) && (int'(entry.chain) == chain)
        && (int'(entry.first) <= shift) && (shift <= int'(entry.last));
  endfunction

  // Stream entries count in compressed sessions only, with the layout of a window
  function automatic cluster_chains_t model_cluster_mask(input int shift,
                                                         input stream_masks_t stream);
    cluster_chains_t mask;
    for (int k = 0; k < CLUSTER_CHAINS; k++) begin
      mask[k] = cfg.static_mask_cluster[k];
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (window_masks(cfg.windows[w], 1'b0, k, shift)) mask[k] = 1'b1;
      end
      for (int e = 0; e < MASK_ENTRIES_MAX; e++) begin
        if (cfg.compressed && window_masks(stream[e], 1'b0, k, shift)) mask[k] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic shared_chains_t model_shared_mask(input int shift,
                                                       input stream_masks_t stream);
    shared_chains_t mask;
    for (int k = 0; k < SHARED_CHAINS; k++) begin
      mask[k] = cfg.static_mask_shared[k];
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        if (window_masks(cfg.windows[w], 1'b1, k, shift)) mask[k] = 1'b1;
      end
      for (int e = 0; e < MASK_ENTRIES_MAX; e++) begin
        if (cfg.compressed && window_masks(stream[e], 1'b1, k, shift)) mask[k] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Bits masked by the stream alone, to show that the stream was exercised
  function automatic int stream_only_bits(input int shift, input stream_masks_t stream);
    stream_masks_t none = '0;
    return $countones(
        model_cluster_mask(shift, stream) & ~model_cluster_mask(shift, none)
    ) + $countones(
        model_shared_mask(shift, stream) & ~model_shared_mask(shift, none)
    );
  endfunction

  // Channel j is the XOR of bit j of the shared word and of every enabled cluster
  function automatic logic [NUM_CHANNELS-1:0] model_channels(
      input compact_t [ClusterCopies:0] words);
    logic [NUM_CHANNELS-1:0] chan = words[ClusterCopies];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cfg.chan_cluster_enable[c]) chan ^= words[c];
    end
    return chan;
  endfunction

  // Bit j is the parity of the unmasked chains whose column sets j
  function automatic compact_t model_compact(input logic [63:0] scan, input logic [63:0] mask,
                                             input bit shared);
    compact_t word;
    int chains = shared ? SHARED_CHAINS : CLUSTER_CHAINS;
    for (int j = 0; j < COMPACT_WIDTH; j++) begin
      int ones = 0;
      for (int k = 0; k < chains; k++) begin
        compact_t column = shared ? COMPACTOR_SHARED_COLUMN[k] : COMPACTOR_CLUSTER_COLUMN[k];
        if (column[j] && scan[k] && !mask[k]) ones++;
      end
      word[j] = ones[0];
    end
    return word;
  endfunction

  function automatic signature_t model_misr_step(input signature_t m, input compact_t d);
    signature_t next;
    for (int i = 0; i < MISR_WIDTH; i++) begin
      next[i] = (i > 0 ? m[i-1] : 1'b0) ^ (m[MISR_WIDTH-1] & MISR_POLY[i])
          ^ (i < COMPACT_WIDTH ? d[i] : 1'b0);
    end
    return next;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_datapath cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    model_x = '0;
    model_hold_cluster = '0;
    model_hold_shared = '0;
    model_scan_in_cluster = '0;
    model_scan_in_shared = '0;
    model_copy_pending = 1'b0;
    model_mask_cluster = '0;
    model_mask_shared = '0;
    model_mask_pending = 1'b0;
    model_misr = '0;
    due_word.delete();
    due_tag.delete();
    due_chan.delete();
  endtask

  // Output checks, at the falling edge, for the state after the last rising edge
  task automatic check_outputs();
    checks++;
    if (prpg_state !== model_x) begin
      fail($sformatf("prpg_state %h, expected %h", prpg_state, model_x));
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (lbist_chain_scan_in[c*CLUSTER_CHAINS+:CLUSTER_CHAINS] !== model_scan_in_cluster) begin
        fail($sformatf(
             "cluster %0d scan-in %h, expected %h",
             c,
             lbist_chain_scan_in[c*CLUSTER_CHAINS+:CLUSTER_CHAINS],
             model_scan_in_cluster
             ));
      end
    end
    if (lbist_chain_scan_in[SHARED_CHAIN_BASE+:SHARED_CHAINS] !== model_scan_in_shared) begin
      fail($sformatf(
           "shared scan-in %h, expected %h",
           lbist_chain_scan_in[SHARED_CHAIN_BASE+:SHARED_CHAINS],
           model_scan_in_shared
           ));
    end
    if (xctl_cluster_mask !== model_mask_cluster || xctl_shared_mask !== model_mask_shared) begin
      fail($sformatf(
           "masks %h %h, expected %h %h",
           xctl_cluster_mask,
           xctl_shared_mask,
           model_mask_cluster,
           model_mask_shared
           ));
    end
    for (int p = 0; p <= ClusterCopies; p++) begin
      if (misr_signature[p] !== model_misr[p]) begin
        fail($sformatf(
             "partition %0d signature %h, expected %h", p, misr_signature[p], model_misr[p]));
      end
      if (due_tag.exists(cycle)) begin
        if (compactor_tag[p] !== due_tag[cycle]) begin
          fail($sformatf(
               "partition %0d word tag %h, expected %h", p, compactor_tag[p], due_tag[cycle]));
        end
        if (compactor_word[p] !== due_word[cycle][p]) begin
          fail($sformatf(
               "partition %0d word %h, expected %h", p, compactor_word[p], due_word[cycle][p]));
        end
      end else if (compactor_tag[p].valid !== 1'b0) begin
        fail($sformatf("partition %0d word valid without a tag", p));
      end
      if (due_tag.exists(cycle - 1)) begin
        if (misr_tag[p] !== due_tag[cycle-1]) begin
          fail($sformatf("partition %0d MISR tag %h, expected %h", p, misr_tag[p], due_tag[cycle-1]
               ));
        end
      end else if (misr_tag[p].valid !== 1'b0) begin
        fail($sformatf("partition %0d MISR tag valid without a word", p));
      end
    end
    if (due_chan.exists(cycle)) begin
      if (lbist_tester_chan !== due_chan[cycle]) begin
        fail($sformatf("channels %h, expected %h", lbist_tester_chan, due_chan[cycle]));
      end
    end else if (lbist_tester_chan !== '0) begin
      fail($sformatf("channels %h outside a channel word", lbist_tester_chan));
    end
    if (due_tag.exists(cycle)) begin
      words_checked++;
      if (due_tag[cycle].compare) compared_words++;
    end
  endtask

  // Model of the rising edge that ends this cycle, from the inputs now driven
  task automatic model_edge();
    if (!rst_n) begin
      model_reset();
      return;
    end

    // Stimulus registers, copy before the hold bits move
    if (model_copy_pending) begin
      model_scan_in_cluster = model_hold_cluster;
      model_scan_in_shared  = model_hold_shared;
    end
    model_copy_pending = occ_prpg_advance;
    if (seq_session_clear) begin
      model_hold_cluster = '0;
      model_hold_shared  = '0;
    end else if (occ_prpg_advance) begin
      if (decomp_compressed_mode || model_toggle(model_x, cfg.low_toggle)) begin
        for (int k = 0; k < CLUSTER_CHAINS; k++)
        model_hold_cluster[k] = odd(model_x & PS_CLUSTER_MASK[k]);
        for (int k = 0; k < SHARED_CHAINS; k++)
        model_hold_shared[k] = odd(model_x & PS_SHARED_MASK[k]);
      end else begin
        low_toggle_holds++;
      end
    end
    if (seq_prpg_load) model_x = seq_prpg_seed;
    else if (decomp_prpg_clear) model_x = '0;
    else if (occ_prpg_advance) model_x = model_advance(model_x, decomp_prpg_inject);

    // Masks
    if (model_mask_pending) begin
      model_mask_cluster = model_next_mask_cluster;
      model_mask_shared  = model_next_mask_shared;
    end
    model_mask_pending = seq_resp_tag.valid;
    if (seq_resp_tag.valid) begin
      int shift = int'(seq_resp_tag.shift);
      cluster_chains_t mask_cluster = model_cluster_mask(shift, decomp_xctl_stream);
      shared_chains_t mask_shared = model_shared_mask(shift, decomp_xctl_stream);
      model_next_mask_cluster = mask_cluster;
      model_next_mask_shared  = mask_shared;
      for (int p = 0; p < ClusterCopies; p++) begin
        due_word[cycle+3][p] = model_compact(64'(cluster_scan_out[p]), 64'(mask_cluster), 1'b0);
      end
      due_word[cycle+3][ClusterCopies] = model_compact(shared_scan_out, mask_shared, 1'b1);
      due_tag[cycle+3] = seq_resp_tag;
      if (&mask_cluster && &mask_shared) all_masked_words++;
      if (cfg.compressed) stream_masked_bits += stream_only_bits(shift, decomp_xctl_stream);
      if (cfg.compressed && seq_resp_tag.observe) begin
        channel_words++;
        for (int k = ChanFirst; k <= ChanLast; k++) begin
          due_chan[cycle+k] = model_channels(due_word[cycle+3]);
        end
      end
    end

    // MISRs
    for (int p = 0; p <= ClusterCopies; p++) begin
      if (seq_session_clear) model_misr[p] = '0;
      else if (due_tag.exists(cycle) && due_tag[cycle].compare) begin
        model_misr[p] = model_misr_step(model_misr[p], due_word[cycle][p]);
      end
    end
    if (due_tag.exists(cycle - 2)) begin
      due_tag.delete(cycle - 2);
      due_word.delete(cycle - 2);
    end
    if (due_chan.exists(cycle - 2)) due_chan.delete(cycle - 2);
  endtask

  // Stimulus choices
  task automatic random_config(input int session);
    int density = $urandom_range(0, 3);
    cfg = '0;
    cfg.low_toggle = low_toggle_e'($urandom_range(0, 3));
    for (int k = 0; k < CLUSTER_CHAINS; k++) begin
      cfg.static_mask_cluster[k] = (density == 3) || (density == 1 && $urandom_range(0, 9) == 0);
    end
    for (int k = 0; k < SHARED_CHAINS; k++) begin
      cfg.static_mask_shared[k] = (density == 3) || (density == 1 && $urandom_range(0, 9) == 0);
    end
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      cfg.windows[w].valid = $urandom_range(0, 3) != 0;
      cfg.windows[w].shared_class = 1'($urandom_range(0, 1));
      cfg.windows[w].chain = 6'($urandom_range(0, 63));
      cfg.windows[w].first = shift_t'($urandom_range(0, 40));
      cfg.windows[w].last = shift_t'($urandom_range(0, 48));
    end
    // One session masks every chain through the windows alone
    if (session == 3) begin
      cfg.static_mask_cluster = '1;
      cfg.static_mask_shared  = '1;
    end
    cfg.compressed   = (session % 4 == 2);
    cfg.mask_entries = MASK_ENTRIES_WIDTH'($urandom_range(0, MASK_ENTRIES_MAX));
    case ($urandom_range(
        0, 3
    ))
      0: cfg.chan_cluster_enable = '1;
      1: cfg.chan_cluster_enable = '0;
      default: cfg.chan_cluster_enable = cluster_mask_t'($urandom);
    endcase
  endtask

  // A new frame's entries, only the first MASK_ENTRIES of them valid, as the
  // decompressor hands them over
  task automatic random_stream();
    for (int e = 0; e < MASK_ENTRIES_MAX; e++) begin
      decomp_xctl_stream[e] = window_t'($urandom);
      decomp_xctl_stream[e].first = shift_t'($urandom_range(0, 40));
      decomp_xctl_stream[e].last = shift_t'($urandom_range(0, 48));
      decomp_xctl_stream[e].valid = (e < int'(cfg.mask_entries)) && $urandom_range(0, 5) != 0;
    end
  endtask

  task automatic idle_inputs();
    seq_prpg_load = 1'b0;
    occ_prpg_advance = 1'b0;
    decomp_prpg_clear = 1'b0;
    decomp_prpg_inject = '0;
    seq_session_clear = 1'b0;
    seq_resp_tag = '0;
  endtask

  task automatic step();
    model_edge();
    @(posedge clk);
    @(negedge clk);
    cycle++;
    check_outputs();
    idle_inputs();
  endtask

  always #HalfPeriod clk = !clk;

  initial begin : watchdog
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_datapath: cycle watchdog");
    $fatal(1);
  end

  initial begin : stimulus
    int   periods;
    int   reset_at;
    int   next_tag;
    int   shift_count;
    logic compressed;
    void'($urandom(SEED));
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    cfg = '0;
    decomp_compressed_mode = 1'b0;
    decomp_xctl_stream = '0;
    cluster_scan_out = '0;
    shared_scan_out = '0;
    idle_inputs();
    model_reset();
    repeat (3) @(negedge clk);
    check_outputs();
    rst_n = 1'b1;

    for (int session = 0; session < SESSIONS; session++) begin
      // Configuration is only changed with nothing in flight
      repeat (6) step();
      decomp_xctl_stream = '0;
      random_config(session);
      compressed = cfg.compressed;
      decomp_compressed_mode = compressed;
      if (compressed) random_stream();
      step();

      // SEED
      seq_session_clear = 1'b1;
      seq_prpg_load = 1'b1;
      seq_prpg_seed = {$urandom, $urandom};
      step();

      periods = $urandom_range(60, 260);
      reset_at = (session % 5 == 4) ? $urandom_range(8, periods * SHIFT_PERIOD - 8) : -1;
      next_tag = $urandom_range(0, 3);
      shift_count = 0;
      for (int t = 0; t < periods * SHIFT_PERIOD; t++) begin
        // Stimulus, one advance per shift period, loads and clears in between
        if (t % SHIFT_PERIOD == 0) begin
          occ_prpg_advance = 1'b1;
          if (compressed) begin
            decomp_prpg_inject = compact_t'($urandom);
            if (decomp_prpg_inject != '0) injected_advances++;
            // A clear wins over an advance in the same cycle
            if ($urandom_range(0, 60) == 0) decomp_prpg_clear = 1'b1;
          end
        end else if (t % SHIFT_PERIOD == 2 && $urandom_range(0, 60) == 0) begin
          seq_prpg_load = 1'b1;
          seq_prpg_seed = {$urandom, $urandom};
        end else if (compressed && t % SHIFT_PERIOD == 1 && $urandom_range(0, 40) == 0) begin
          decomp_prpg_clear = 1'b1;
        end

        // Response tags, at least a shift period apart
        if (t == next_tag) begin
          seq_resp_tag.valid = 1'b1;
          seq_resp_tag.observe = $urandom_range(0, 7) != 0;
          seq_resp_tag.compare = seq_resp_tag.observe && !compressed;
          seq_resp_tag.shift = shift_t'(shift_count);
          seq_resp_tag.pattern = pattern_t'($urandom);
          seq_resp_tag.last_shift = 1'($urandom_range(0, 1));
          seq_resp_tag.interval_end = 1'($urandom_range(0, 1));
          shift_count = (shift_count + 1) % 56;
          next_tag = t + SHIFT_PERIOD + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0);
        end else if (compressed && t == next_tag - SHIFT_PERIOD + 1 && $urandom_range(
                0, 15
            ) == 0) begin
          // A new frame starts right after a tag, while its masks are still decoded
          random_stream();
        end

        // Scan-out is sampled only in the tag cycle, so it changes every cycle
        for (int p = 0; p < ClusterCopies; p++)
        cluster_scan_out[p] = cluster_chains_t'({$urandom, $urandom});
        shared_scan_out = {$urandom, $urandom};

        // Reset in mid-traffic, then a tag and an advance in the first cycle after it
        if (t == reset_at) begin
          resets++;
          reset_at = -1;
          rst_n = 1'b0;
          idle_inputs();
          repeat (3) step();
          rst_n = 1'b1;
          occ_prpg_advance = 1'b1;
          seq_resp_tag.valid = 1'b1;
          seq_resp_tag.observe = 1'b1;
          seq_resp_tag.compare = !compressed;
          seq_resp_tag.shift = '0;
          next_tag = t + SHIFT_PERIOD;
          t = t - (t % SHIFT_PERIOD);
        end

        // A clear now and then in mid-traffic
        if (t % 97 == 51 && $urandom_range(0, 3) == 0) seq_session_clear = 1'b1;

        step();
      end
    end
    repeat (8) step();

    $display("wkl_datapath: %0d cycles, %0d words (%0d compared, %0d fully masked),", cycle,
             words_checked, compared_words, all_masked_words);
    $display("  %0d low-toggle holds, %0d advances with injection, %0d resets", low_toggle_holds,
             injected_advances, resets);
    $display("  %0d channel words, %0d bits masked by the stream alone", channel_words,
             stream_masked_bits);
    if (compared_words < 1000 || all_masked_words == 0 || low_toggle_holds == 0 ||
        injected_advances == 0 || resets == 0 || channel_words < 1000 ||
        stream_masked_bits == 0) begin
      fail("a stimulus class was not exercised");
    end
    if (errors == 0) begin
      $display("PASS wkl_datapath: %0d cycles checked", checks);
    end else begin
      $display("FAIL wkl_datapath: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
