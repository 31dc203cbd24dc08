// Unit test for wkl_decomp with the clock controller, ring generator and phase shifter
//
// A behavioural sequencer and a tester process run compressed sessions with random frame
// settings, some cut by an abort and some by a core reset. Every edge is recorded, and
// each session is compared with the timeline, stimulus and mask stream that the interface
// specification gives from the start word's edge Z.
module wkl_decomp_tb
  import wkl_pkg::*;
  import wkl_tables_pkg::PRPG_NEXT_MASK;
  import wkl_tables_pkg::PRPG_INJECT_STAGE;
  import wkl_tables_pkg::PS_CLUSTER_MASK;
  import wkl_tables_pkg::PS_SHARED_MASK;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned SESSIONS = 200
);

  localparam int HalfPeriod = 5;
  localparam int MaxEdges = 1 << 19;
  localparam int WatchdogCycles = MaxEdges - 16;
  localparam int CheckCycles = 3;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  // Sequencer outputs, registered on the core clock
  typedef enum {
    TB_IDLE,
    TB_SWITCH,
    TB_SEED,
    TB_SYNC,
    TB_LOOP,
    TB_CHECK,
    TB_RESTORE
  } tb_state_e;

  tb_state_e tb_state;
  phase_e seq_phase;
  seq_occ_t seq_occ;
  logic test_mode_q;
  logic run_q;
  logic last_pass_q;
  logic session_clear_q;
  int pass_starts;
  int check_count;
  logic start_request;
  logic abort_request;
  int passes_now;

  // Units
  occ_seq_t occ_seq;
  logic occ_prpg_advance;
  logic occ_shifter_hold;
  sample_t occ_sample;
  occ_decomp_t occ_decomp;
  decomp_occ_t decomp_occ;
  logic decomp_synced;
  logic decomp_prpg_clear;
  compact_t decomp_prpg_inject;
  stream_masks_t decomp_xctl_stream;
  logic [NUM_CHANNELS-1:0] tester_lbist_chan;
  logic lbist_tester_strobe;
  logic [NUM_PARTITIONS-1:0] lbist_part_clk;
  logic [NUM_PARTITIONS-1:0] lbist_part_se;
  logic [NUM_PARTITIONS-1:0] lbist_part_macro_hold;
  logic [NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force;
  prpg_t prpg_state;
  logic [NUM_CHAINS-1:0] lbist_chain_scan_in;

  assign seq_occ = '{test_mode: test_mode_q, run: run_q, last_pass: last_pass_q && run_q};

  wkl_occ u_occ (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (cfg),
      .seq_occ               (seq_occ),
      .occ_seq               (occ_seq),
      .occ_prpg_advance      (occ_prpg_advance),
      .occ_shifter_hold      (occ_shifter_hold),
      .occ_sample            (occ_sample),
      .decomp_synced         (decomp_synced),
      .decomp_occ            (decomp_occ),
      .occ_decomp            (occ_decomp),
      .seq_occ_stored        (1'b0),
      .fetch_occ_filled      (1'b0),
      .fetch_occ_record_ok   (1'b0),
      .decomp_occ_available  (1'b0),
      .occ_decomp_request    (),
      .occ_fetch_skip        (),
      .occ_seq_frame_begin   (),
      .occ_seq_period_taken  (),
      .lbist_part_clk        (lbist_part_clk),
      .lbist_part_se         (lbist_part_se),
      .lbist_part_macro_hold (lbist_part_macro_hold),
      .lbist_clu_pe_clk_force(lbist_clu_pe_clk_force),
      .quiesce_occ_pe_force  (1'b0)
  );

  wkl_decomp u_decomp (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_cfg           (cfg),
      .seq_phase          (seq_phase),
      .tester_lbist_chan  (tester_lbist_chan),
      .lbist_tester_strobe(lbist_tester_strobe),
      .decomp_synced      (decomp_synced),
      .occ_decomp         (occ_decomp),
      .decomp_occ         (decomp_occ),
      .decomp_prpg_clear  (decomp_prpg_clear),
      .decomp_prpg_inject (decomp_prpg_inject),
      .decomp_xctl_stream (decomp_xctl_stream),
      .seq_decomp_stored     (1'b0),
      .occ_decomp_request    (1'b0),
      .decomp_occ_available  (),
      .decomp_fetch_request  (),
      .fetch_decomp_available(1'b0),
      .fetch_decomp_word     ('0)
  );

  wkl_prpg u_prpg (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_prpg_load     (1'b0),
      .seq_prpg_seed     ('0),
      .occ_prpg_advance  (occ_prpg_advance),
      .decomp_prpg_clear (decomp_prpg_clear),
      .decomp_prpg_inject(decomp_prpg_inject),
      .prpg_state        (prpg_state)
  );

  wkl_phase_shifter u_phase_shifter (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (cfg),
      .seq_session_clear     (session_clear_q),
      .occ_prpg_advance      (occ_shifter_hold),
      .decomp_compressed_mode(cfg.compressed),
      .prpg_state            (prpg_state),
      .lbist_chain_scan_in   (lbist_chain_scan_in)
  );

  // Behavioural sequencer, following the phases of the interface specification
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_state        <= TB_IDLE;
      seq_phase       <= PHASE_IDLE;
      test_mode_q     <= 1'b0;
      run_q           <= 1'b0;
      last_pass_q     <= 1'b0;
      session_clear_q <= 1'b0;
      pass_starts     <= 0;
      check_count     <= 0;
    end else begin
      session_clear_q <= 1'b0;
      if (abort_request && (tb_state inside {TB_SWITCH, TB_SEED, TB_SYNC, TB_LOOP, TB_CHECK})) begin
        tb_state    <= TB_RESTORE;
        seq_phase   <= PHASE_RESTORE;
        test_mode_q <= 1'b0;
        run_q       <= 1'b0;
      end else begin
        unique case (tb_state)
          TB_IDLE: begin
            if (start_request) begin
              tb_state    <= TB_SWITCH;
              seq_phase   <= PHASE_SWITCH;
              test_mode_q <= 1'b1;
              last_pass_q <= 1'b0;
              pass_starts <= 0;
            end
          end
          TB_SWITCH: begin
            if (occ_seq.ready) begin
              tb_state        <= TB_SEED;
              seq_phase       <= PHASE_SEED;
              session_clear_q <= 1'b1;
            end
          end
          TB_SEED: begin
            tb_state  <= TB_SYNC;
            seq_phase <= PHASE_SYNC;
          end
          TB_SYNC: begin
            if (decomp_synced) begin
              tb_state  <= TB_LOOP;
              seq_phase <= PHASE_SHIFT;
              run_q     <= 1'b1;
            end
          end
          TB_LOOP: begin
            if (occ_seq.pass_start) begin
              pass_starts <= pass_starts + 1;
              if (pass_starts == passes_now) last_pass_q <= 1'b1;
            end
            if (occ_seq.done && last_pass_q) begin
              tb_state    <= TB_CHECK;
              seq_phase   <= PHASE_CHECK;
              run_q       <= 1'b0;
              check_count <= 0;
            end else begin
              seq_phase <= occ_seq.capture ? PHASE_CAPTURE : PHASE_SHIFT;
            end
          end
          TB_CHECK: begin
            check_count <= check_count + 1;
            if (check_count == CheckCycles) begin
              tb_state    <= TB_RESTORE;
              seq_phase   <= PHASE_RESTORE;
              test_mode_q <= 1'b0;
            end
          end
          TB_RESTORE: begin
            if (occ_seq.functional) begin
              tb_state  <= TB_IDLE;
              seq_phase <= PHASE_IDLE;
            end
          end
          default: tb_state <= TB_IDLE;
        endcase
      end
    end
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Port trace
  // Entry E holds what is seen just after core edge E: pulse is high when the partition
  // clock rose on E, and the other fields hold the values of the cycle that E starts.
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0] pulse;
    logic [NUM_PARTITIONS-1:0] se;
    logic [NUM_PARTITIONS-1:0] hold;
    logic [NUM_CLUSTERS-1:0]   pe_force;
    phase_e                    phase;
    logic                      strobe;
    logic                      synced;
    logic                      advance;
    compact_t                  inject;
    logic                      clear;
    logic                      sample_valid;
    shift_t                    sample_shift;
    logic                      done;
    logic                      functional;
    stream_masks_t             stream;
    cluster_chains_t           scan_in_cluster;
    shared_chains_t            scan_in_shared;
  } observed_t;

  observed_t trace[MaxEdges];
  int edge_now;
  int errors;
  logic in_reset;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_decomp: %s (edge %0d)", message, edge_now);
  endtask

  initial
    forever begin
      observed_t observed;
      @(posedge clk);
      edge_now++;
      #1;
      observed.pulse = lbist_part_clk;
      observed.se = lbist_part_se;
      observed.hold = lbist_part_macro_hold;
      observed.pe_force = lbist_clu_pe_clk_force;
      observed.phase = seq_phase;
      observed.strobe = lbist_tester_strobe;
      observed.synced = decomp_synced;
      observed.advance = occ_prpg_advance;
      observed.inject = decomp_prpg_inject;
      observed.clear = decomp_prpg_clear;
      observed.sample_valid = occ_sample.valid;
      observed.sample_shift = occ_sample.shift;
      observed.done = occ_seq.done;
      observed.functional = occ_seq.functional;
      observed.stream = decomp_xctl_stream;
      observed.scan_in_cluster = lbist_chain_scan_in[0+:CLUSTER_CHAINS];
      observed.scan_in_shared = lbist_chain_scan_in[SHARED_CHAIN_BASE+:SHARED_CHAINS];
      if (edge_now < MaxEdges) trace[edge_now] = observed;
      for (int cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin
        if (lbist_chain_scan_in[cluster*CLUSTER_CHAINS+:CLUSTER_CHAINS] != observed.scan_in_cluster)
          fail($sformatf("cluster %0d scan-in differs from cluster 0", cluster));
      end
      if (in_reset && (lbist_tester_strobe || decomp_synced || decomp_prpg_clear ||
                       decomp_prpg_inject != '0 || decomp_xctl_stream != '0 ||
                       lbist_part_se != '0 || lbist_part_clk != '1))
        fail("outputs not at their reset values in reset");
    end

  // Tester
  // The tester puts word m on the pins so that edge A + 4m registers it, where A is the
  // edge that registers the start word. It either holds each word for its whole period
  // or shows junk at the other three edges, so that a strobe one edge late or early
  // takes a wrong word.
  logic [NUM_CHANNELS-1:0] words[$];
  int grid_anchor;
  bit junk_mode;
  bit early_start;

  function automatic logic [NUM_CHANNELS-1:0] junk();
    logic [NUM_CHANNELS-1:0] value;
    do value = NUM_CHANNELS'($urandom); while (value == CHANNEL_START_WORD);
    return value;
  endfunction

  initial
    forever begin
      int next_edge;
      int offset;
      @(posedge clk);
      #2;
      next_edge = edge_now + 1;
      if (grid_anchor >= 0 && next_edge >= grid_anchor) begin
        offset = next_edge - grid_anchor;
        if ((offset / SHIFT_PERIOD < words.size()) && (!junk_mode || offset % SHIFT_PERIOD == 0))
          tester_lbist_chan = words[offset/SHIFT_PERIOD];
        else tester_lbist_chan = junk();
      end else if (early_start) begin
        tester_lbist_chan = CHANNEL_START_WORD;
      end else begin
        tester_lbist_chan = junk();
      end
    end

  // Session settings and the frame layout of the specification
  typedef struct {
    int settle;
    bit single_pulse;
    bit pe_force_capture;
    int shift_length;
    int patterns;
    int mask_entries;
    int init_cycles;
    logic [NUM_PARTITIONS-1:0] capture_enable;
    logic [NUM_PARTITIONS-1:0] macro_bound;
  } session_cfg_t;

  typedef enum {
    PERIOD_NONE,
    PERIOD_CAPTURE,
    PERIOD_MASK,
    PERIOD_INIT,
    PERIOD_SHIFT
  } period_kind_e;

  typedef struct {
    period_kind_e kind;
    int pass;
    int index;
    bit take;
  } period_t;

  period_t periods[$];

  function automatic session_cfg_t random_cfg(input int index);
    session_cfg_t c;
    int pick;
    pick = $urandom_range(0, 9);
    c.settle = (pick == 0) ? 1 : (pick == 1) ? SETTLE_MAX : $urandom_range(1, SETTLE_MAX);
    c.single_pulse = ($urandom_range(0, 3) == 0);
    c.pe_force_capture = $urandom_range(0, 1) != 0;
    pick = $urandom_range(0, 9);
    c.shift_length = (pick == 0) ? 1 : (pick == 1) ? 2 : $urandom_range(1, 12);
    c.patterns = $urandom_range(1, 4);
    c.mask_entries = $urandom_range(0, MASK_ENTRIES_MAX);
    pick = $urandom_range(0, 3);
    c.init_cycles = (pick == 0) ?
        INIT_CYCLES_MIN : (pick == 1) ? 15 : $urandom_range(INIT_CYCLES_MIN, 15);
    pick = $urandom_range(0, 3);
    c.capture_enable = (pick == 0) ? '1 : (pick == 1) ? '0 : NUM_PARTITIONS'($urandom());
    c.macro_bound = ($urandom_range(0, 1) != 0) ? '1 : NUM_PARTITIONS'($urandom());
    if (index == 0) begin
      // The example of the specification: N = 2, L = 16, E = 1, I = 4, S = 8
      c.settle = 8;
      c.single_pulse = 1'b0;
      c.shift_length = 16;
      c.patterns = 2;
      c.mask_entries = 1;
      c.init_cycles = 4;
    end else if (index == 1) begin
      c.settle = SETTLE_MAX;
      c.shift_length = 64;
      c.patterns = 3;
      c.mask_entries = MASK_ENTRIES_MAX;
      c.init_cycles = 15;
    end
    return c;
  endfunction

  // Period m of the shift period with the given index in the given pass
  function automatic int shift_period_of(input int pass, input int index);
    for (int m = 1; m < periods.size(); m++)
    if (periods[m].kind == PERIOD_SHIFT && periods[m].pass == pass && periods[m].index == index)
      return m;
    return -1;
  endfunction

  function automatic int capture_periods(input int settle);
    return (2 * settle - 1 + SHIFT_PERIOD - 1) / SHIFT_PERIOD;
  endfunction

  function automatic int session_periods(input session_cfg_t c);
    return (c.patterns + 1) *
        (capture_periods(c.settle) + 2 * c.mask_entries + c.init_cycles + c.shift_length);
  endfunction

  task automatic build_periods(input session_cfg_t c);
    periods.delete();
    periods.push_back('{kind: PERIOD_NONE, pass: -1, index: 0, take: 0});
    for (int pass = 0; pass <= c.patterns; pass++) begin
      if (pass > 0)
        for (int i = 0; i < capture_periods(c.settle); i++)
        periods.push_back('{kind: PERIOD_CAPTURE, pass: pass, index: i, take: 0});
      for (int i = 0; i < 2 * c.mask_entries; i++)
      periods.push_back('{kind: PERIOD_MASK, pass: pass, index: i, take: 1});
      if (pass < c.patterns)
        for (int i = 0; i < c.init_cycles; i++)
        periods.push_back('{kind: PERIOD_INIT, pass: pass, index: i, take: 1});
      for (int i = 0; i < c.shift_length; i++)
      periods.push_back('{kind: PERIOD_SHIFT, pass: pass, index: i, take: pass < c.patterns});
    end
  endtask

  // Ring generator and phase shifter equations
  function automatic prpg_t ring_step(input prpg_t x, input compact_t word);
    prpg_t next;
    for (int stage = 0; stage < PRPG_WIDTH; stage++) next[stage] = ^(x & PRPG_NEXT_MASK[stage]);
    for (int channel = 0; channel < COMPACT_WIDTH; channel++)
    next[PRPG_INJECT_STAGE[channel]] ^= word[channel];
    return next;
  endfunction

  function automatic cluster_chains_t shift_cluster(input prpg_t x);
    cluster_chains_t bits;
    for (int chain = 0; chain < CLUSTER_CHAINS; chain++)
    bits[chain] = ^(x & PS_CLUSTER_MASK[chain]);
    return bits;
  endfunction

  function automatic shared_chains_t shift_shared(input prpg_t x);
    shared_chains_t bits;
    for (int chain = 0; chain < SHARED_CHAINS; chain++) bits[chain] = ^(x & PS_SHARED_MASK[chain]);
    return bits;
  endfunction

  // Session record
  typedef struct {
    int test_on;  // edge after which the session is in SWITCH
    int z;        // edge Z, -1 when the start word was never registered in SYNC
    int stop;     // edge after which the session is out of the pattern loop
    bit aborted;
    bit reset;
    int finish;   // last edge of the record
    int pulse_offset;  // directed abort: a shift pulse falls on edge stop + pulse_offset
  } session_rec_t;

  int sessions_checked;
  int aborts;
  int resets;
  int strobes_checked;
  int pulses_checked;
  int tags_checked;
  int late_tags_checked;

  // Timeline check from Z
  task automatic check_session(input session_cfg_t c, input session_rec_t r);
    int z;
    int span;
    int last;
    int error_base;
    int settle;
    int expected_strobes;
    int strobes;
    logic [NUM_PARTITIONS-1:0] expected_pulse[];
    bit expected_se[];
    bit expected_window[];
    bit expected_strobe[];
    bit expected_advance[];
    compact_t expected_inject[];
    bit expected_sample[];
    int expected_shift[];
    bit scan_in_edge[];
    cluster_chains_t expected_cluster[];
    shared_chains_t expected_shared[];
    bit mask_edge[];
    int mask_word_index[];
    int advance_edges[$];
    int clear_edges[$];
    int first_pulse_of_pass[];
    int first_advance_of_pass[];
    int last_advance_of_pass[];
    prpg_t x;
    int model_pass;
    int launch_edges[$];
    int rise_edges[$];

    error_base = errors;
    z = r.z;
    settle = c.settle;
    last = r.aborted ? r.stop : r.finish;

    // The start word must sync exactly at Z + 1
    for (int e = r.test_on; e <= r.finish; e++) begin
      if (trace[e].synced && (z < 0 || e != z + 1))
        fail($sformatf("decomp_synced after edge %0d", e));
    end
    if (z < 0) begin
      for (int e = r.test_on; e <= r.finish; e++) begin
        if (trace[e].strobe || trace[e].advance || trace[e].clear || trace[e].stream != '0)
          fail($sformatf("decompressor activity after edge %0d without a start word", e));
      end
      return;
    end
    if (!trace[z+1].synced && r.stop > z + 1) fail($sformatf("no decomp_synced for Z %0d", z));
    for (int e = r.test_on; e <= z; e++) begin
      if (trace[e].strobe || trace[e].advance || trace[e].clear || trace[e].stream != '0)
        fail($sformatf("decompressor activity after edge %0d before Z", e));
    end

    span = SHIFT_PERIOD * periods.size() + 8 * SETTLE_MAX + 16;
    expected_pulse = new[span];
    expected_se = new[span];
    expected_window = new[span];
    expected_strobe = new[span];
    expected_advance = new[span];
    expected_inject = new[span];
    expected_sample = new[span];
    expected_shift = new[span];
    scan_in_edge = new[span];
    expected_cluster = new[span];
    expected_shared = new[span];
    mask_edge = new[span];
    mask_word_index = new[span];
    first_pulse_of_pass = new[c.patterns + 1];
    first_advance_of_pass = new[c.patterns + 1];
    last_advance_of_pass = new[c.patterns + 1];
    for (int i = 0; i < span; i++) begin
      expected_pulse[i] = '0;
      expected_se[i] = 1'b1;
      expected_window[i] = 1'b0;
      expected_strobe[i] = 1'b0;
      expected_advance[i] = 1'b0;
      expected_inject[i] = '0;
      expected_sample[i] = 1'b0;
      expected_shift[i] = 0;
      scan_in_edge[i] = 1'b0;
      mask_edge[i] = 1'b0;
    end
    for (int pass = 0; pass <= c.patterns; pass++) begin
      first_pulse_of_pass[pass]   = -1;
      first_advance_of_pass[pass] = -1;
      last_advance_of_pass[pass]  = -1;
    end

    // Events of every period m, relative to Z
    // The ring starts every pass cleared, and it takes only the words of passes 0 to N - 1.
    x = '0;
    model_pass = -1;
    for (int m = 1; m < periods.size(); m++) begin
      period_t period;
      int pulse;
      period = periods[m];
      pulse  = SHIFT_PERIOD * m + 3;
      if (period.pass != model_pass) begin
        x = '0;
        model_pass = period.pass;
      end
      if (period.take) expected_strobe[SHIFT_PERIOD*m] = 1'b1;
      if (period.kind == PERIOD_MASK) begin
        mask_edge[SHIFT_PERIOD*m+1] = 1'b1;
        mask_word_index[SHIFT_PERIOD*m+1] = m;
      end
      if (period.kind == PERIOD_SHIFT) begin
        if (period.index == 0) first_pulse_of_pass[period.pass] = pulse;
        expected_pulse[pulse] = '1;
        expected_sample[pulse-2] = 1'b1;
        expected_shift[pulse-2] = period.index;
        scan_in_edge[pulse-2] = 1'b1;
        expected_cluster[pulse-2] = shift_cluster(x);
        expected_shared[pulse-2] = shift_shared(x);
        if (period.index == c.shift_length - 1) begin
          if (period.pass < c.patterns) begin
            int rise;
            rise = c.single_pulse ? pulse + 2 + settle : pulse + 3 + settle;
            for (int e = pulse + 1; e < rise; e++) begin
              expected_se[e] = 1'b0;
              expected_window[e] = 1'b1;
            end
            expected_pulse[pulse+1+settle] |= c.capture_enable;
            if (!c.single_pulse) expected_pulse[pulse+2+settle] |= c.capture_enable;
            launch_edges.push_back(z + pulse + 1 + settle);
            rise_edges.push_back(z + rise);
          end else begin
            for (int e = pulse + 1; e < span; e++) expected_se[e] = 1'b0;
          end
        end
      end
      if (period.take && period.kind != PERIOD_MASK) begin
        expected_advance[SHIFT_PERIOD*m+2] = 1'b1;
        expected_inject[SHIFT_PERIOD*m+2] = words[m];
        x = ring_step(x, words[m]);
      end
    end

    // Edge by edge from Z
    expected_strobes = 0;
    strobes = 0;
    for (int e = z; e <= r.finish && e - z < span; e++) begin
      int i;
      bit in_pulses;
      bit in_controls;
      bit in_outputs;
      i = e - z;
      in_outputs = (e <= last);
      in_controls = r.aborted ? (e <= r.stop + 2) : (e <= r.stop);
      in_pulses = r.aborted ? (e <= r.stop + 3) : (e <= r.stop);
      if (in_outputs) begin
        if (expected_strobe[i]) expected_strobes++;
        if (trace[e].strobe) strobes++;
        if (trace[e].strobe != expected_strobe[i])
          fail($sformatf("strobe %0b after edge Z + %0d", trace[e].strobe, i));
        if (trace[e].advance != expected_advance[i] || trace[e].inject != expected_inject[i])
          fail($sformatf(
               "ring advance %0b inject %h after edge Z + %0d, expected %0b %h",
               trace[e].advance,
               trace[e].inject,
               i,
               expected_advance[i],
               expected_inject[i]
               ));
      end
      if (in_outputs || (r.aborted && e == r.stop + 1)) begin
        if (trace[e].sample_valid != expected_sample[i])
          fail($sformatf("sample valid %0b after edge Z + %0d", trace[e].sample_valid, i));
        else if (trace[e].sample_valid && int'(trace[e].sample_shift) != expected_shift[i])
          fail($sformatf("sample shift %0d after edge Z + %0d", trace[e].sample_shift, i));
      end
      if (in_pulses && e > z) begin
        pulses_checked++;
        if (trace[e].pulse != expected_pulse[i])
          fail($sformatf(
               "pulses %05h at edge Z + %0d, expected %05h", trace[e].pulse, i, expected_pulse[i]));
      end
      if (in_controls) begin
        logic [NUM_PARTITIONS-1:0] hold;
        logic [  NUM_CLUSTERS-1:0] pe_force;
        hold = expected_window[i] ? c.macro_bound : '0;
        pe_force = (expected_se[i] || (c.pe_force_capture && expected_window[i])) ? '1 : '0;
        if (trace[e].se != {NUM_PARTITIONS{expected_se[i]}})
          fail($sformatf("scan enable %05h after edge Z + %0d", trace[e].se, i));
        if (trace[e].hold != hold)
          fail($sformatf("macro hold %05h after edge Z + %0d", trace[e].hold, i));
        if (trace[e].pe_force != pe_force)
          fail($sformatf("PE clock force %04h after edge Z + %0d", trace[e].pe_force, i));
      end
      if (in_outputs && scan_in_edge[i]) begin
        if (trace[e].scan_in_cluster != expected_cluster[i] ||
            trace[e].scan_in_shared != expected_shared[i])
          fail($sformatf(
               "stimulus %h %h after edge Z + %0d, expected %h %h",
               trace[e].scan_in_cluster,
               trace[e].scan_in_shared,
               i,
               expected_cluster[i],
               expected_shared[i]
               ));
      end
      if (e > z && e <= last && !scan_in_edge[i] &&
          (trace[e].scan_in_cluster != trace[e-1].scan_in_cluster ||
           trace[e].scan_in_shared != trace[e-1].scan_in_shared))
        fail($sformatf("stimulus changes after edge Z + %0d, not 2 edges before a pulse", i));
      if (trace[e].advance) advance_edges.push_back(i);
      if (trace[e].clear) clear_edges.push_back(i);
    end
    if (!r.aborted && strobes != expected_strobes)
      fail($sformatf("%0d strobes, expected %0d", strobes, expected_strobes));
    if (!r.aborted && expected_strobes != 2 * c.mask_entries * (c.patterns + 1) +
        (c.init_cycles + c.shift_length) * c.patterns)
      fail("frame layout takes a word count other than the specification's");
    strobes_checked += strobes;

    // Ring clears: one before the first word of every pattern and before pass N
    for (int m = 1; m < periods.size(); m++) begin
      int edge_index;
      edge_index = SHIFT_PERIOD * m + 2;
      if (!expected_advance[edge_index]) continue;
      if (first_advance_of_pass[periods[m].pass] < 0)
        first_advance_of_pass[periods[m].pass] = edge_index;
      last_advance_of_pass[periods[m].pass] = edge_index;
    end
    for (int pass = 0; pass <= c.patterns; pass++) begin
      int window_open;
      int window_close;
      bit seen;
      window_open = (pass == 0) ? 0 : last_advance_of_pass[pass-1];
      window_close = (pass < c.patterns) ? first_advance_of_pass[pass] : first_pulse_of_pass[pass] - 3;
      if (z + window_close > last) continue;
      seen = 0;
      foreach (clear_edges[k])
      if (clear_edges[k] > window_open && clear_edges[k] < window_close) seen = 1;
      if (!seen) fail($sformatf("no ring clear before pass %0d", pass));
    end
    foreach (clear_edges[k]) begin
      foreach (advance_edges[j])
      if (advance_edges[j] == clear_edges[k]) fail("ring clear and advance in one cycle");
    end

    // Mask stream: entries of the current frame, updated word by word
    // A word taken after the phase has left the loop reaches no entry. The entries stay
    // in force for the tag of the last pulse that the abort lets fall (edge A_s + 3, its
    // tag in the cycle from A_s + 1), and are cleared on the edge that ends that cycle.
    begin
      stream_masks_t expected;
      logic [NUM_CHANNELS-1:0] low_half;
      bit in_loop;
      bit was_in_loop;
      expected = '0;
      low_half = '0;
      for (int e = z; e <= r.finish && e - z < span; e++) begin
        int i;
        i = e - z;
        in_loop = trace[e-1].phase inside {PHASE_SYNC, PHASE_SHIFT, PHASE_CAPTURE};
        was_in_loop = trace[e-2].phase inside {PHASE_SYNC, PHASE_SHIFT, PHASE_CAPTURE};
        if (mask_edge[i] && in_loop) begin
          int m;
          int word_index;
          m = mask_word_index[i];
          word_index = periods[m].index;
          if (word_index == 0) expected = '0;
          if (word_index % 2 == 0) low_half = words[m];
          else expected[word_index/2] = {words[m][7:0], low_half};
        end
        if (!in_loop && !was_in_loop) expected = '0;
        if (trace[e].stream != expected)
          fail($sformatf(
               "mask stream %h after edge Z + %0d, expected %h", trace[e].stream, i, expected));
        if (trace[e].sample_valid) begin
          tags_checked++;
          if (e > r.stop) late_tags_checked++;
          if (trace[e].stream != expected)
            fail($sformatf(
                 "mask stream %h at the tag of the shift pulse on edge Z + %0d",
                 trace[e].stream,
                 i + 2
                 ));
        end
      end
    end

    // A directed abort must leave a shift pulse on edge A_s + offset, with its tag
    if (r.pulse_offset > 0 &&
        (!trace[r.stop+r.pulse_offset-2].sample_valid || trace[r.stop+r.pulse_offset].pulse != '1))
      fail($sformatf("no shift pulse on edge A_s + %0d after the directed abort", r.pulse_offset));

    // Exit after an abort: a committed pair completes, then functional clocks within
    // the bound
    if (r.aborted) begin
      int committed_capture;
      int functional_edge;
      committed_capture = -1;
      foreach (launch_edges[k]) begin
        if (launch_edges[k] <= r.stop + 3 && !c.single_pulse && launch_edges[k] + 1 > r.stop + 3)
          committed_capture = launch_edges[k] + 1;
      end
      functional_edge = -1;
      for (int e = r.stop + 4; e <= r.finish; e++) begin
        if (trace[e].pulse == '1 && e != committed_capture) begin
          functional_edge = e;
          break;
        end
        if (trace[e].pulse != ((e == committed_capture) ? c.capture_enable : '0))
          fail($sformatf("pulses %05h at edge %0d during exit", trace[e].pulse, e));
      end
      if (functional_edge < 0 || functional_edge > r.stop + 2 * settle + 10)
        fail($sformatf("functional clocks %0d edges after the abort", functional_edge - r.stop));
      for (int e = r.stop + 3; e <= r.finish; e++) begin
        if (trace[e].se != '0) fail($sformatf("scan enable high after edge %0d during exit", e));
      end
      for (int e = r.stop + 1; e <= r.finish; e++) begin
        if (trace[e].strobe || trace[e].advance || trace[e].clear || trace[e].inject != '0 ||
            (e > r.stop + 1 && trace[e].stream != '0))
          fail($sformatf("decompressor activity after edge %0d, after the abort", e));
      end
    end else begin
      int done_edge;
      done_edge = -1;
      for (int e = z; e <= r.stop; e++) begin
        if (trace[e].done) begin
          done_edge = e;
          break;
        end
      end
      if (done_edge < 0) fail("no done after the last pass");
      for (int e = r.stop + 1; e <= r.finish; e++) begin
        if (trace[e].strobe || trace[e].advance || trace[e].clear || trace[e].inject != '0 ||
            (e > r.stop + 1 && trace[e].stream != '0))
          fail($sformatf("decompressor activity after edge %0d, after the pattern loop", e));
      end
    end

    sessions_checked++;
    if (errors != error_base)
      $display(
          "  session: S %0d single %0b L %0d N %0d E %0d I %0d junk %0b abort %0b Z %0d stop %0d",
          c.settle,
          c.single_pulse,
          c.shift_length,
          c.patterns,
          c.mask_entries,
          c.init_cycles,
          junk_mode,
          r.aborted,
          z,
          r.stop
      );
  endtask

  // One session
  task automatic run_session(input session_cfg_t c, input int abort_after, input int reset_after,
                             input bit abort_in_sync, input int pulse_offset);
    session_rec_t r;
    int cycle;
    int limit;

    @(negedge clk);
    cfg.compressed = 1'b1;
    cfg.settle = SETTLE_WIDTH'(c.settle);
    cfg.single_pulse = c.single_pulse;
    cfg.pe_force_capture = c.pe_force_capture;
    cfg.low_toggle = low_toggle_e'($urandom_range(0, 3));
    cfg.shift_length_m1 = SHIFT_WIDTH'(c.shift_length - 1);
    cfg.patterns_m1 = PATTERN_WIDTH'(c.patterns - 1);
    cfg.mask_entries = MASK_ENTRIES_WIDTH'(c.mask_entries);
    cfg.init_cycles = INIT_CYCLES_WIDTH'(c.init_cycles);
    cfg.capture_enable = c.capture_enable;
    cfg.macro_bound = c.macro_bound;
    passes_now = c.patterns;
    build_periods(c);
    words.delete();
    words.push_back(CHANNEL_START_WORD);
    for (int m = 1; m < periods.size() + 4; m++) words.push_back(NUM_CHANNELS'($urandom));
    junk_mode   = $urandom_range(0, 1) != 0;
    grid_anchor = -1;
    repeat (SETTLE_MAX + 2) @(negedge clk);

    r = '{z: -1, stop: -1, pulse_offset: pulse_offset, default: 0};
    start_request = 1'b1;
    @(negedge clk);
    start_request = 1'b0;
    r.test_on = edge_now;
    // A start word shown before SYNC must not sync the grid
    early_start = $urandom_range(0, 3) == 0;
    @(negedge clk);
    early_start = 1'b0;

    limit = 40 * SETTLE_MAX + SHIFT_PERIOD * periods.size() + 200;
    cycle = 0;
    while (tb_state != TB_IDLE) begin
      cycle++;
      if (cycle > limit) begin
        fail("session does not finish");
        break;
      end
      if (tb_state == TB_SYNC && grid_anchor < 0 && !abort_in_sync) begin
        grid_anchor = edge_now + 2 + $urandom_range(0, 7);
        r.z = grid_anchor;
      end
      if (abort_in_sync && tb_state == TB_SYNC && r.stop < 0 && $urandom_range(0, 9) == 0) begin
        abort_request = 1'b1;
        r.aborted = 1'b1;
      end
      if (!abort_in_sync && r.z >= 0 && abort_after >= 0 && edge_now == r.z + abort_after &&
          tb_state inside {TB_SYNC, TB_LOOP}) begin
        abort_request = 1'b1;
        r.aborted = 1'b1;
      end
      if (r.z >= 0 && reset_after >= 0 && edge_now == r.z + reset_after) begin
        #2 rst_n = 1'b0;
        in_reset = 1'b1;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        #1 in_reset = 1'b0;
        r.reset = 1'b1;
        break;
      end
      @(negedge clk);
      abort_request = 1'b0;
      if (r.stop < 0 && (tb_state == TB_RESTORE || tb_state == TB_CHECK)) r.stop = edge_now;
    end
    grid_anchor = -1;
    repeat (8) @(negedge clk);
    r.finish = edge_now - 1;
    if (r.stop < 0) r.stop = r.finish;
    if (!r.reset) check_session(c, r);
  endtask

  // Stimulus
  initial begin
    session_cfg_t c;
    void'($urandom(SEED));
    errors = 0;
    edge_now = 0;
    sessions_checked = 0;
    aborts = 0;
    resets = 0;
    strobes_checked = 0;
    pulses_checked = 0;
    tags_checked = 0;
    late_tags_checked = 0;
    grid_anchor = -1;
    junk_mode = 1'b0;
    early_start = 1'b0;
    start_request = 1'b0;
    abort_request = 1'b0;
    passes_now = 1;
    tester_lbist_chan = '0;
    cfg = '0;
    cfg.settle = SETTLE_WIDTH'(SETTLE_DEFAULT);
    in_reset = 1'b1;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1 in_reset = 1'b0;
    repeat (3) @(negedge clk);

    for (int index = 0; index < SESSIONS; index++) begin
      int pick;
      int abort_after;
      int reset_after;
      bit abort_in_sync;
      int pulse_offset;
      c = random_cfg(index);
      abort_after = -1;
      reset_after = -1;
      abort_in_sync = 1'b0;
      pulse_offset = 0;
      pick = $urandom_range(0, 19);
      if (index >= 2 && index <= 4) begin
        // Aborts taken 3, 2 and 1 edges before shift pulse 5 of pass 1, whose unload must
        // still be masked by the frame's mask stream
        pulse_offset = 5 - index;
        c.settle = 2;
        c.single_pulse = 1'b0;
        c.shift_length = 16;
        c.patterns = 2;
        c.mask_entries = MASK_ENTRIES_MAX;
        c.init_cycles = 4;
        build_periods(c);
        abort_after = SHIFT_PERIOD * shift_period_of(1, 5) + 2 - pulse_offset;
        aborts++;
      end else if (index > 1 && pick < 5) begin
        abort_after = $urandom_range(0, SHIFT_PERIOD * session_periods(c));
        aborts++;
      end else if (index > 1 && pick == 5) begin
        abort_in_sync = 1'b1;
        aborts++;
      end else if (index > 1 && pick == 6) begin
        reset_after = $urandom_range(0, SHIFT_PERIOD * session_periods(c));
        resets++;
      end
      run_session(c, abort_after, reset_after, abort_in_sync, pulse_offset);
      if (edge_now > MaxEdges - 20000) break;
    end

    if (errors == 0) begin
      $display(
          "PASS wkl_decomp: %0d sessions checked, %0d aborted, %0d reset, %0d strobes, %0d pulse edges, %0d tags (%0d after an abort), %0d edges",
          sessions_checked, aborts, resets, strobes_checked, pulses_checked, tags_checked,
          late_tags_checked, edge_now);
      $finish;
    end else begin
      $display("FAIL wkl_decomp: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_decomp: watchdog");
    $fatal(1);
  end

endmodule
