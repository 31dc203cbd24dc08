// Unit test for wkl_occ against the shift period and capture window timeline
//
// A behavioural sequencer runs sessions with random clocking settings, some cut by
// an abort at a random cycle and some by a core reset. Every port is recorded once
// per core edge, and each session is then compared with a timeline built from the
// interface specification, anchored on the first shift pulse.
module wkl_occ_tb
  import wkl_pkg::*;
#(
    parameter int unsigned SEED = 1,
    parameter int unsigned SESSIONS = 1000
);

  localparam int HalfPeriod = 5;
  localparam int MaxEdges = 1 << 20;
  localparam int WatchdogCycles = MaxEdges - 16;
  localparam int LongSettle = 20;
  localparam int LongShiftLength = 256;
  localparam int LongPasses = 65;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  seq_occ_t seq_occ;
  occ_seq_t occ_seq;
  logic occ_prpg_advance;
  logic occ_shifter_hold;
  occ_decomp_t occ_decomp;
  sample_t occ_sample;
  logic [NUM_PARTITIONS-1:0] lbist_part_clk;
  logic [NUM_PARTITIONS-1:0] lbist_part_se;
  logic [NUM_PARTITIONS-1:0] lbist_part_macro_hold;
  logic [NUM_CLUSTERS-1:0] lbist_clu_pe_clk_force;

  wkl_occ dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_cfg              (cfg),
      .seq_occ               (seq_occ),
      .occ_seq               (occ_seq),
      .occ_prpg_advance      (occ_prpg_advance),
      .occ_shifter_hold      (occ_shifter_hold),
      .occ_sample            (occ_sample),
      .decomp_synced         (1'b0),
      .decomp_occ            ('0),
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

  // Port trace
  // Entry E holds what is seen just after core edge E: pulse is high when the
  // partition clock rose on E, and the other fields hold the values of the cycle
  // that E starts.
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0] pulse;
    logic [NUM_PARTITIONS-1:0] se;
    logic [NUM_PARTITIONS-1:0] hold;
    logic [NUM_CLUSTERS-1:0]   pe_force;
    logic                      advance;
    logic                      sample_valid;
    logic [SHIFT_WIDTH-1:0]    sample_shift;
    logic                      sample_last;
    logic                      pass_start;
    logic                      pass_end;
    logic                      ready;
    logic                      capture;
    logic                      done;
    logic                      functional;
  } observed_t;

  observed_t trace[MaxEdges];
  int edge_now;
  int errors;
  int settle_now;
  int timelines_checked;
  int committed_pairs;
  logic in_reset;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL wkl_occ: %s (edge %0d)", message, edge_now);
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // Recorder and invariants that hold at every edge
  logic [NUM_PARTITIONS-1:0] cycle_se_last;
  int se_age[NUM_PARTITIONS];

  task automatic saturate_ages();
    for (int p = 0; p < NUM_PARTITIONS; p++) se_age[p] = 1000;
    cycle_se_last = '0;
  endtask

  initial
    forever begin
      observed_t observed;
      logic [NUM_PARTITIONS-1:0] cycle_se;
      @(posedge clk);
      edge_now++;
      #1;
      observed.pulse = lbist_part_clk;
      observed.se = lbist_part_se;
      observed.hold = lbist_part_macro_hold;
      observed.pe_force = lbist_clu_pe_clk_force;
      observed.advance = occ_prpg_advance;
      observed.sample_valid = occ_sample.valid;
      observed.sample_shift = occ_sample.shift;
      observed.sample_last = occ_sample.last;
      observed.pass_start = occ_seq.pass_start;
      observed.pass_end = occ_seq.pass_end;
      observed.ready = occ_seq.ready;
      observed.capture = occ_seq.capture;
      observed.done = occ_seq.done;
      observed.functional = occ_seq.functional;
      if (edge_now < MaxEdges) trace[edge_now] = observed;

      // Settle rule, with the scan enable of the cycle that this edge ends
      cycle_se = (edge_now > 1) ? trace[edge_now-1].se : '0;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (cycle_se[p] == cycle_se_last[p]) se_age[p] = (se_age[p] < 1000) ? se_age[p] + 1 : 1000;
        else se_age[p] = 1;
        if (!in_reset && observed.pulse[p] && se_age[p] < settle_now)
          fail($sformatf(
               "pulse on partition %0d with scan enable %0b for %0d cycles",
               p,
               cycle_se[p],
               se_age[p]
               ));
      end
      cycle_se_last = cycle_se;

      if (|(observed.hold & observed.se)) fail("macro hold with scan enable high");
      if (|(observed.se[NUM_CLUSTERS-1:0] & ~observed.pe_force))
        fail("scan enable high without PE clock force");
      if ($isunknown(
              {lbist_part_clk, lbist_part_se, lbist_part_macro_hold, lbist_clu_pe_clk_force}
          ))
        fail("unknown partition control");
      if (occ_shifter_hold != occ_prpg_advance) fail("hold strobe apart from the ring advance");
      if (occ_decomp != '0) fail("decompressor command in an LBIST session");
    end

  // Session settings
  typedef struct {
    int settle;
    int settle_field;
    bit single_pulse;
    bit pe_force_capture;
    int shift_length;
    int passes;
    logic [NUM_PARTITIONS-1:0] capture_enable;
    logic [NUM_PARTITIONS-1:0] macro_bound;
  } session_cfg_t;

  typedef struct {
    int test_on;   // edge after which test_mode is high
    int test_off;  // edge after which test_mode is low
    int finish;    // last edge of the session record
    bit aborted;
    bit reset;
  } session_rec_t;

  function automatic session_cfg_t random_cfg(input int index);
    session_cfg_t c;
    int pick;
    pick = $urandom_range(0, 9);
    c.settle_field = (pick == 0) ? 0 : (pick == 1) ? SETTLE_MAX : $urandom_range(1, SETTLE_MAX);
    c.settle = (c.settle_field == 0) ? 1 : c.settle_field;
    c.single_pulse = ($urandom_range(0, 3) == 0);
    c.pe_force_capture = $urandom_range(0, 1) != 0;
    pick = $urandom_range(0, 9);
    c.shift_length = (pick == 0) ? 1 : (pick == 1) ? 2 : $urandom_range(1, 9);
    c.passes = $urandom_range(1, 4);
    pick = $urandom_range(0, 3);
    c.capture_enable = (pick == 0) ? '1 : (pick == 1) ? '0 : NUM_PARTITIONS'($urandom());
    c.macro_bound = ($urandom_range(0, 1) != 0) ? '1 : NUM_PARTITIONS'($urandom());
    if (index == 0) begin
      // One long session at the largest settle and shift length
      c.settle = LongSettle;
      c.settle_field = LongSettle;
      c.single_pulse = 1'b0;
      c.shift_length = LongShiftLength;
      c.passes = LongPasses;
    end
    return c;
  endfunction

  function automatic int session_estimate(input session_cfg_t c);
    return 3 * c.settle + 12 + c.passes * SHIFT_PERIOD * c.shift_length +
        (c.passes - 1) * 2 * c.settle + 12;
  endfunction

  // Expected timeline from the first shift pulse P0
  // Each array is indexed by edge - base. Windows lists every launch edge and the edge
  // on which scan enable rises after it.
  int base;
  int span;
  logic [NUM_PARTITIONS-1:0] expected_pulse[];
  bit expected_se[];
  bit expected_window[];
  bit expected_advance[];
  bit expected_pass_start[];
  bit expected_pass_end[];
  bit expected_sample[];
  int expected_shift[];
  bit expected_last[];
  int launch_edges[$];
  int rise_edges[$];
  int final_pulse;

  function automatic bit inside_span(input int edge_index);
    return edge_index >= base && edge_index < base + span;
  endfunction

  task automatic build_timeline(input session_cfg_t c, input int first_pulse, input int last_edge);
    int pass_pulse;
    int last_pulse;
    int rise;
    base = first_pulse - 4;
    span = last_edge - base + 1;
    expected_pulse = new[span];
    expected_se = new[span];
    expected_window = new[span];
    expected_advance = new[span];
    expected_pass_start = new[span];
    expected_pass_end = new[span];
    expected_sample = new[span];
    expected_shift = new[span];
    expected_last = new[span];
    launch_edges.delete();
    rise_edges.delete();
    for (int i = 0; i < span; i++) begin
      expected_pulse[i] = '0;
      expected_se[i] = 1'b1;
      expected_window[i] = 1'b0;
      expected_advance[i] = 1'b0;
      expected_pass_start[i] = 1'b0;
      expected_pass_end[i] = 1'b0;
      expected_sample[i] = 1'b0;
      expected_shift[i] = 0;
      expected_last[i] = 1'b0;
    end
    pass_pulse  = first_pulse;
    final_pulse = 0;
    for (int pass = 0; pass < c.passes; pass++) begin
      for (int k = 0; k < c.shift_length; k++) begin
        int pulse_edge;
        pulse_edge = pass_pulse + SHIFT_PERIOD * k;
        if (inside_span(pulse_edge)) expected_pulse[pulse_edge-base] = '1;
        if (inside_span(pulse_edge - 4)) begin
          expected_advance[pulse_edge-4-base] = 1'b1;
          expected_pass_start[pulse_edge-4-base] = (k == 0);
          expected_pass_end[pulse_edge-4-base] = (k == c.shift_length - 1);
        end
        if (inside_span(pulse_edge - 2)) begin
          expected_sample[pulse_edge-2-base] = 1'b1;
          expected_shift[pulse_edge-2-base]  = k;
          expected_last[pulse_edge-2-base]   = (k == c.shift_length - 1);
        end
      end
      last_pulse  = pass_pulse + SHIFT_PERIOD * (c.shift_length - 1);
      final_pulse = last_pulse;
      if (pass == c.passes - 1) begin
        for (int e = last_pulse + 1; e <= last_edge; e++)
        if (inside_span(e)) expected_se[e-base] = 1'b0;
      end else begin
        rise = c.single_pulse ? last_pulse + 2 + c.settle : last_pulse + 3 + c.settle;
        for (int e = last_pulse + 1; e < rise; e++) begin
          if (inside_span(e)) begin
            expected_se[e-base] = 1'b0;
            expected_window[e-base] = 1'b1;
          end
        end
        launch_edges.push_back(last_pulse + 1 + c.settle);
        rise_edges.push_back(rise);
        if (inside_span(last_pulse + 1 + c.settle))
          expected_pulse[last_pulse+1+c.settle-base] |= c.capture_enable;
        if (!c.single_pulse && inside_span(last_pulse + 2 + c.settle))
          expected_pulse[last_pulse+2+c.settle-base] |= c.capture_enable;
        pass_pulse = c.single_pulse ? last_pulse + 2 + 2 * c.settle : last_pulse + 3 + 2 * c.settle;
      end
    end
  endtask

  // Session check
  task automatic check_session(input session_cfg_t c, input session_rec_t r);
    int first_pulse;
    int last_functional;
    int se_rise;
    int off;
    int functional_edge;
    int last_test_pulse;
    int committed_capture;
    int committed_rise;
    int error_base;
    off = r.test_off;
    error_base = errors;

    // Entry: functional clocks stop, then scan enable rises one edge later
    first_pulse = -1;
    for (int e = r.test_on + 1; e <= off + 3; e++) begin
      if (trace[e].pulse[0] && trace[e-1].se[0]) begin
        first_pulse = e;
        break;
      end
    end
    last_functional = -1;
    for (int e = r.test_on; e <= off + 3; e++) begin
      if (trace[e].pulse == '1 && trace[e-1].se == '0) last_functional = e;
      else break;
    end
    if (last_functional < r.test_on + 1 || last_functional > r.test_on + 3)
      fail($sformatf("functional clocks stop %0d edges after test_mode", last_functional - r.test_on
           ));
    se_rise = -1;
    for (int e = r.test_on; e <= off + 2; e++) begin
      if (trace[e].se != '0) begin
        se_rise = e;
        break;
      end
    end
    if (se_rise >= 0) begin
      if (trace[se_rise].se != '1) fail("scan enable rises on some partitions only");
      if (se_rise != last_functional + 1)
        fail(
            $sformatf(
            "scan enable rises %0d edges after the last functional pulse", se_rise - last_functional
            ));
      if (first_pulse >= 0 && first_pulse - se_rise < c.settle)
        fail("first shift pulse inside the settle time");
      for (int e = last_functional + 1; e < ((first_pulse >= 0) ? first_pulse : off + 4); e++)
      if (trace[e].pulse != '0) fail($sformatf("pulse at edge %0d before the first pass", e));
    end

    // Timeline from the first shift pulse up to the edges that test_mode still decides
    if (first_pulse >= 0) begin
      timelines_checked++;
      build_timeline(c, first_pulse, off + 3 + 4 * SETTLE_MAX);
      for (int e = base; e <= off + 3; e++) begin
        if (e <= last_functional || e < se_rise) continue;
        if (trace[e].pulse != expected_pulse[e-base])
          fail($sformatf(
               "pulses %05h at edge %0d, expected %05h (P0 %0d)",
               trace[e].pulse,
               e,
               expected_pulse[e-base],
               first_pulse
               ));
        if (e <= off + 2) begin
          logic [NUM_PARTITIONS-1:0] hold;
          logic [  NUM_CLUSTERS-1:0] pe_force;
          hold = expected_window[e-base] ? c.macro_bound : '0;
          pe_force = (expected_se[e-base] || (c.pe_force_capture && expected_window[e-base])) ?
              '1 : '0;
          if (trace[e].se != {NUM_PARTITIONS{expected_se[e-base]}})
            fail($sformatf("scan enable %05h after edge %0d (P0 %0d)", trace[e].se, e, first_pulse
                 ));
          if (trace[e].hold != hold)
            fail($sformatf("macro hold %05h after edge %0d", trace[e].hold, e));
          if (trace[e].pe_force != pe_force)
            fail($sformatf("PE clock force %04h after edge %0d", trace[e].pe_force, e));
        end
        if (e <= off + 1) begin
          if (trace[e].advance != expected_advance[e-base])
            fail($sformatf("advance %0b after edge %0d", trace[e].advance, e));
          if (trace[e].pass_start != expected_pass_start[e-base])
            fail($sformatf("pass_start after edge %0d", e));
          if (trace[e].pass_end != expected_pass_end[e-base])
            fail($sformatf("pass_end after edge %0d", e));
          if (trace[e].sample_valid != expected_sample[e-base])
            fail($sformatf("sample valid %0b after edge %0d", trace[e].sample_valid, e));
          if (trace[e].sample_valid && expected_sample[e-base] &&
              (int'(trace[e].sample_shift) != expected_shift[e-base] ||
               trace[e].sample_last != expected_last[e-base]))
            fail($sformatf(
                 "sample shift %0d last %0b after edge %0d",
                 trace[e].sample_shift,
                 trace[e].sample_last,
                 e
                 ));
        end
      end
      if (!r.aborted) begin
        int done_edge;
        done_edge = -1;
        for (int e = final_pulse; e <= off; e++)
        if (trace[e].done) begin
          done_edge = e;
          break;
        end
        if (done_edge < 0) fail("no done after the last pass");
        else if (done_edge < final_pulse + c.settle - 1) fail("done before scan enable settled");
      end
    end

    // Exit: a committed pair completes, then S quiet edges, then functional clocks
    committed_capture = -1;
    committed_rise = -1;
    if (first_pulse >= 0) begin
      foreach (launch_edges[i]) begin
        if (launch_edges[i] <= off + 3 && rise_edges[i] > off + 3) begin
          committed_rise = rise_edges[i];
          if (!c.single_pulse && launch_edges[i] + 1 > off + 3) begin
            committed_capture = launch_edges[i] + 1;
            committed_pairs++;
          end
        end
      end
    end
    functional_edge = -1;
    last_test_pulse = -1;
    for (int e = off + 4; e <= r.finish; e++) begin
      if (trace[e].pulse == '1 && e != committed_capture) begin
        functional_edge = e;
        break;
      end
    end
    if (functional_edge < 0) begin
      fail("functional clocks never resume");
    end else begin
      for (int e = functional_edge - 1; e > r.test_on; e--) begin
        if (trace[e].pulse != '0) begin
          last_test_pulse = e;
          break;
        end
      end
      if (functional_edge - last_test_pulse <= c.settle)
        fail($sformatf(
             "functional clocks %0d edges after the last test pulse",
             functional_edge - last_test_pulse
             ));
      if (functional_edge > off + 2 * c.settle + 10)
        fail($sformatf("functional clocks %0d edges after test_mode fell", functional_edge - off));
      for (int e = functional_edge; e <= r.finish; e++)
      if (trace[e].pulse != '1) fail($sformatf("functional clock missing at edge %0d", e));
      for (int e = functional_edge - 2; e <= r.finish; e++)
      if (!trace[e].functional) fail($sformatf("functional low after edge %0d", e));
    end
    for (int e = off + 4; e < ((functional_edge >= 0) ? functional_edge : r.finish); e++) begin
      logic [NUM_PARTITIONS-1:0] expected;
      expected = (e == committed_capture) ? c.capture_enable : '0;
      if (trace[e].pulse != expected)
        fail($sformatf("pulses %05h at edge %0d during exit", trace[e].pulse, e));
    end
    for (int e = off + 3; e <= r.finish; e++) begin
      bit window;
      window = (committed_rise >= 0) && (e < committed_rise);
      if (trace[e].se != '0) fail($sformatf("scan enable high after edge %0d during exit", e));
      if (trace[e].hold != (window ? c.macro_bound : '0))
        fail($sformatf("macro hold %05h after edge %0d during exit", trace[e].hold, e));
      if (trace[e].pe_force != ((window && c.pe_force_capture) ? '1 : '0))
        fail($sformatf("PE clock force after edge %0d during exit", e));
    end
    for (int e = off + 2; e <= r.finish; e++)
      if (trace[e].advance || trace[e].sample_valid || trace[e].ready || trace[e].done)
        fail($sformatf("test activity after edge %0d during exit", e));
    for (int e = r.test_on + 1; e <= off + 1; e++)
      if (trace[e].functional) fail($sformatf("functional high in test mode after edge %0d", e));

    if (errors != error_base)
      $display(
          "  session: S %0d single %0b L %0d passes %0d capture %05h abort %0b on %0d off %0d",
          c.settle,
          c.single_pulse,
          c.shift_length,
          c.passes,
          c.capture_enable,
          r.aborted,
          r.test_on,
          r.test_off
      );
  endtask

  // Reset checks
  task automatic check_reset_values();
    if (lbist_part_se != '0 || lbist_part_macro_hold != '0 || lbist_clu_pe_clk_force != '0)
      fail("partition controls not at their reset values");
    if (occ_prpg_advance || occ_sample.valid || occ_seq.ready || occ_seq.done ||
        occ_seq.capture || occ_seq.pass_start || occ_seq.pass_end || !occ_seq.functional)
      fail("sequencer outputs not at their reset values");
  endtask

  // Behavioural sequencer
  task automatic run_session(input session_cfg_t c, input int abort_at, input int reset_at,
                             input int window_abort);
    typedef enum {
      SEQ_SWITCH,
      SEQ_SEED,
      SEQ_RUN,
      SEQ_CHECK,
      SEQ_RESTORE,
      SEQ_IDLE
    } seq_state_e;
    seq_state_e state;
    session_rec_t r;
    int cycle;
    int wait_count;
    int started;
    int window_count;

    @(negedge clk);
    cfg.settle = SETTLE_WIDTH'(c.settle_field);
    cfg.single_pulse = c.single_pulse;
    cfg.pe_force_capture = c.pe_force_capture;
    cfg.shift_length_m1 = SHIFT_WIDTH'(c.shift_length - 1);
    cfg.capture_enable = c.capture_enable;
    cfg.macro_bound = c.macro_bound;
    // A settle change only applies once scan enable has been low for the new time
    repeat (SETTLE_MAX + 2) @(negedge clk);
    settle_now = c.settle;

    seq_occ.test_mode = 1'b1;
    r = '{default: 0};
    r.test_on = edge_now;
    r.test_off = -1;
    state = SEQ_SWITCH;
    cycle = 0;
    started = 0;
    wait_count = 0;
    window_count = -1;
    while (state != SEQ_IDLE || wait_count > 0) begin
      @(negedge clk);
      cycle++;
      if (cycle > session_estimate(c) + 200) begin
        fail("session does not finish");
        break;
      end
      if (reset_at > 0 && cycle == reset_at) begin
        #2 rst_n = 1'b0;
        in_reset = 1'b1;
        #1 check_reset_values();
        @(posedge clk);
        #1 if (lbist_part_clk != '1) fail("partition clocks stopped in reset");
        @(negedge clk);
        seq_occ = '0;
        rst_n   = 1'b1;
        saturate_ages();
        in_reset = 1'b0;
        r.reset  = 1'b1;
        repeat (4) @(negedge clk);
        break;
      end
      if (abort_at > 0 && cycle == abort_at && state inside {SEQ_SWITCH, SEQ_SEED, SEQ_RUN, SEQ_CHECK}) begin
        seq_occ = '0;
        r.test_off = edge_now;
        r.aborted = 1'b1;
        state = SEQ_RESTORE;
        continue;
      end
      unique case (state)
        SEQ_SWITCH: begin
          if (occ_seq.ready) begin
            wait_count = $urandom_range(0, 2);
            state = SEQ_SEED;
          end
        end
        SEQ_SEED: begin
          if (wait_count == 0) begin
            seq_occ.run = 1'b1;
            state = SEQ_RUN;
          end else begin
            wait_count--;
          end
        end
        SEQ_RUN: begin
          // Aborts timed from the start of the first capture window
          if (window_abort >= 0 && occ_seq.capture && window_count < 0) window_count = 0;
          if (window_count >= 0 && window_count++ == window_abort) begin
            seq_occ = '0;
            r.test_off = edge_now;
            r.aborted = 1'b1;
            state = SEQ_RESTORE;
            continue;
          end
          if (occ_seq.pass_start) begin
            started++;
            if (started == c.passes) seq_occ.last_pass = 1'b1;
          end
          if (occ_seq.done) begin
            wait_count = $urandom_range(0, 3);
            state = SEQ_CHECK;
          end
        end
        SEQ_CHECK: begin
          if (wait_count == 0) begin
            seq_occ = '0;
            r.test_off = edge_now;
            state = SEQ_RESTORE;
          end else begin
            wait_count--;
          end
        end
        SEQ_RESTORE: begin
          if (occ_seq.functional) begin
            wait_count = 4 + $urandom_range(0, 4);
            state = SEQ_IDLE;
          end
        end
        default: wait_count--;
      endcase
    end
    r.finish = edge_now - 1;
    if (!r.reset && r.test_off >= 0) check_session(c, r);
  endtask

  // Stimulus
  initial begin
    session_cfg_t c;
    int aborts;
    int resets;
    void'($urandom(SEED));
    errors = 0;
    edge_now = 0;
    timelines_checked = 0;
    committed_pairs = 0;
    aborts = 0;
    resets = 0;
    in_reset = 1'b1;
    saturate_ages();
    settle_now = SETTLE_DEFAULT;
    cfg = '0;
    cfg.settle = SETTLE_WIDTH'(SETTLE_DEFAULT);
    seq_occ = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 check_reset_values();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (3) @(negedge clk);

    for (int index = 0; index < SESSIONS; index++) begin
      int abort_at;
      int reset_at;
      int window_abort;
      int pick;
      c = random_cfg(index);
      abort_at = 0;
      reset_at = 0;
      window_abort = -1;
      pick = $urandom_range(0, 19);
      if (index != 0 && pick < 5 && c.passes > 1) begin
        window_abort = $urandom_range(0, c.settle + 3);
        aborts++;
      end else if (index != 0 && pick < 10) begin
        abort_at = $urandom_range(1, session_estimate(c));
        aborts++;
      end else if (index != 0 && pick == 10) begin
        reset_at = $urandom_range(1, session_estimate(c));
        resets++;
      end
      run_session(c, abort_at, reset_at, window_abort);
      if (edge_now > MaxEdges - 100000) break;
    end

    if (errors == 0) begin
      $display(
          "PASS wkl_occ: %0d sessions, %0d aborted, %0d reset, %0d timelines, %0d pairs completed after an abort, %0d edges",
          SESSIONS, aborts, resets, timelines_checked, committed_pairs, edge_now);
      $finish;
    end else begin
      $display("FAIL wkl_occ: %0d errors", errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL wkl_occ: watchdog");
    $fatal(1);
  end

endmodule
