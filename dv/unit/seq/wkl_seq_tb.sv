// Unit test for wkl_seq against small models of its neighbours
module wkl_seq_tb;
  import wkl_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int CaptureCycles = 6;
  localparam int VoteLatency = 20;
  localparam int RestoreCycles = 30;
  localparam int ReleaseCycles = 5;
  localparam int SessionCycleLimit = 400000;
  localparam int NoFault = 99;

  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Design under test
  cfg_t cfg;
  logic regs_seq_start;
  logic regs_seq_abort;
  logic report_seq_sched_start;
  logic sync_abort_pin;
  logic sync_pll_lock;
  logic regs_seq_parity_error;
  logic regs_seq_config_ok;
  seq_occ_t seq_occ;
  occ_seq_t occ_seq;
  sample_t occ_sample;
  tag_t seq_resp_tag;
  phase_e seq_phase;
  logic seq_prpg_load;
  prpg_t seq_prpg_seed;
  logic seq_session_clear;
  tag_t misr_seq_tag;
  signature_t [NUM_PARTITIONS-1:0] misr_seq_signature;
  snapshot_t seq_cmp_snapshot;
  vote_t cmp_seq_vote;
  cluster_mask_t cmp_seq_failed;
  logic cmp_seq_busy;
  logic cmp_seq_vote_busy;

  // The comparator model is busy only while it votes
  assign cmp_seq_vote_busy = cmp_seq_busy;
  quiesce_seq_t quiesce_seq;
  logic decomp_synced;
  logic regs_seq_hist_read;
  logic [HIST_INDEX_WIDTH-1:0] regs_seq_hist_index;
  master_e regs_seq_hist_master;
  seq_status_t seq_regs_status;
  session_event_t seq_report_event;
  logic lbist_soc_busy;
  logic regs_seq_mbist;
  logic report_seq_sched_mbist;
  seq_mbist_t seq_mbist;
  mbist_seq_t mbist_seq;
  logic mbist_chain_busy;
  logic seq_mbist_session;
  logic seq_mbist_start_allowed;
  mbist_result_e seq_regs_mbist_result;
  logic seq_report_memory;
  logic seq_report_mbist_start;

  wkl_seq dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cfg               (cfg),
      .regs_seq_start         (regs_seq_start),
      .regs_seq_abort         (regs_seq_abort),
      .report_seq_sched_start (report_seq_sched_start),
      .sync_abort_pin         (sync_abort_pin),
      .sync_pll_lock          (sync_pll_lock),
      .regs_seq_parity_error  (regs_seq_parity_error),
      .regs_seq_config_ok     (regs_seq_config_ok),
      .seq_occ                (seq_occ),
      .occ_seq                (occ_seq),
      .occ_sample             (occ_sample),
      .seq_resp_tag           (seq_resp_tag),
      .seq_phase              (seq_phase),
      .seq_prpg_load          (seq_prpg_load),
      .seq_prpg_seed          (seq_prpg_seed),
      .seq_session_clear      (seq_session_clear),
      .misr_seq_tag           (misr_seq_tag),
      .misr_seq_signature     (misr_seq_signature),
      .seq_cmp_snapshot       (seq_cmp_snapshot),
      .cmp_seq_vote           (cmp_seq_vote),
      .cmp_seq_failed         (cmp_seq_failed),
      .cmp_seq_busy           (cmp_seq_busy),
      .cmp_seq_vote_busy      (cmp_seq_vote_busy),
      .quiesce_seq            (quiesce_seq),
      .decomp_synced          (decomp_synced),
      .regs_seq_hist_read     (regs_seq_hist_read),
      .regs_seq_hist_index    (regs_seq_hist_index),
      .regs_seq_hist_master   (regs_seq_hist_master),
      .seq_regs_status        (seq_regs_status),
      .seq_report_event       (seq_report_event),
      .lbist_soc_busy         (lbist_soc_busy),
      .regs_seq_mbist         (regs_seq_mbist),
      .report_seq_sched_mbist (report_seq_sched_mbist),
      .regs_seq_parity_ok     (!regs_seq_parity_error),
      .seq_mbist              (seq_mbist),
      .mbist_seq              (mbist_seq),
      .mbist_seq_chain_busy   (mbist_chain_busy),
      .seq_mbist_session      (seq_mbist_session),
      .seq_quiesce_release    (),
      .seq_mbist_start_allowed(seq_mbist_start_allowed),
      .seq_regs_mbist_result  (seq_regs_mbist_result),
      .seq_report_memory      (seq_report_memory),
      .seq_report_mbist_start (seq_report_mbist_start),
      // Stored-pattern sessions are not started here
      .regs_seq_stored        (1'b0),
      .report_seq_sched_stored(1'b0),
      .regs_seq_stored_ok     (1'b0),
      .seq_fetch_start        (),
      .seq_fetch_abort        (),
      .seq_fetch_clear        (),
      .fetch_seq_header_done  (1'b0),
      .fetch_seq_header_ok    (1'b0),
      .fetch_seq_trailer_done (1'b0),
      .fetch_seq_trailer_ok   (1'b0),
      .fetch_seq_goldens      ('0),
      .fetch_seq_abort        (1'b0),
      .fetch_seq_cause_set    (1'b0),
      .fetch_seq_drain_busy   (1'b0),
      .fetch_seq_bus_reset    (1'b0),
      .occ_seq_frame_begin    (1'b0),
      .occ_seq_period_taken   (1'b0),
      .seq_stored_session     (),
      .seq_stored_start_allowed(),
      .seq_regs_header_ok     (),
      .seq_report_image       ()
  );

  // Register file stand-in for the start permission
  assign regs_seq_config_ok = !regs_seq_parity_error &&
      (cfg.compressed || cfg.golden_enable || $countones(cfg.compare_enable) >= 3);

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Test knobs
  int shift_length = 3;
  int fault_cluster = NoFault;
  int fault_pattern = 0;
  int ack_delay = 3;
  bit ack_never = 1'b0;
  bit ack_stuck = 1'b0;
  bit pass_stall = 1'b0;
  int sync_delay = 7;
  bit sync_never = 1'b0;

  function automatic int patterns();
    return int'(cfg.patterns_m1) + 1;
  endfunction

  // Clock controller model
  typedef enum {
    OCC_IDLE,
    OCC_SETTLE_IN,
    OCC_READY,
    OCC_PASS,
    OCC_CAPTURE,
    OCC_SETTLE_OUT,
    OCC_DONE,
    OCC_EXIT
  } occ_state_e;

  occ_state_e occ_state;
  int occ_count;
  int occ_period;
  int occ_shift;
  int model_pass;
  bit model_advance;

  always @(posedge clk or negedge rst_n) begin
    occ_seq_t next;
    sample_t  next_sample;
    if (!rst_n) begin
      occ_state = OCC_IDLE;
      model_pass <= -1;
      model_advance <= 1'b0;
      occ_seq <= '0;
      occ_seq.functional <= 1'b1;
      occ_sample <= '0;
    end else begin
      next = occ_seq;
      next.pass_start = 1'b0;
      next.pass_end = 1'b0;
      // Shift and last hold between samples, as at the real controller
      next_sample = occ_sample;
      next_sample.valid = 1'b0;
      model_advance <= 1'b0;
      if (!seq_occ.test_mode && !(occ_state inside {OCC_IDLE, OCC_EXIT})) begin
        occ_state = OCC_EXIT;
        occ_count = 0;
        next.ready = 1'b0;
        next.done = 1'b0;
        next.capture = 1'b0;
      end
      unique case (occ_state)
        OCC_IDLE: begin
          if (seq_occ.test_mode) begin
            next.functional = 1'b0;
            occ_state = OCC_SETTLE_IN;
            occ_count = 0;
          end
        end
        OCC_SETTLE_IN: begin
          occ_count++;
          if (occ_count == 5) begin
            next.ready = 1'b1;
            occ_state  = OCC_READY;
          end
        end
        OCC_READY: begin
          if (seq_occ.run) begin
            next.ready = 1'b0;
            occ_state  = OCC_PASS;
            occ_period = 0;
            occ_shift  = 0;
            model_pass <= 0;
          end
        end
        OCC_PASS: begin
          if (occ_period == 0) begin
            model_advance <= 1'b1;
            next.pass_start = (occ_shift == 0);
            next.pass_end   = (occ_shift == shift_length - 1);
          end
          if (occ_period == 2) begin
            next_sample.valid = 1'b1;
            next_sample.shift = shift_t'(occ_shift);
            next_sample.last  = (occ_shift == shift_length - 1);
          end
          if (!pass_stall) begin
            occ_period++;
          end
          if (occ_period == SHIFT_PERIOD) begin
            occ_period = 0;
            occ_shift++;
            if (occ_shift == shift_length) begin
              occ_count = 0;
              occ_state = seq_occ.last_pass ? OCC_SETTLE_OUT : OCC_CAPTURE;
              next.capture = !seq_occ.last_pass;
            end
          end
        end
        OCC_CAPTURE: begin
          occ_count++;
          if (occ_count == CaptureCycles) begin
            next.capture = 1'b0;
            occ_state = OCC_PASS;
            occ_period = 0;
            occ_shift = 0;
            model_pass <= model_pass + 1;
          end
        end
        OCC_SETTLE_OUT: begin
          occ_count++;
          if (occ_count == 6) begin
            next.done = 1'b1;
            occ_state = OCC_DONE;
          end
        end
        OCC_DONE: ;
        OCC_EXIT: begin
          occ_count++;
          if (occ_count == 10) begin
            next.functional = 1'b1;
            occ_state = OCC_IDLE;
          end
        end
        default:  ;
      endcase
      occ_seq <= next;
      occ_sample <= next_sample;
    end
  end

  // The model's pass number is the pass whose pass_start has been shown
  int tb_pass;

  always @(posedge clk) begin
    if (occ_seq.pass_start) begin
      tb_pass <= model_pass;
    end
  end

  // Response pipeline and MISR model
  tag_t [2:0] tag_pipe;
  signature_t [NUM_PARTITIONS-1:0] model_signature;

  function automatic signature_t misr_step(signature_t value, compact_t word);
    return {value[30:0], 1'b0} ^ (value[31] ? 32'h04C1_1DB7 : 32'h0) ^ {16'h0, word};
  endfunction

  function automatic compact_t response_word(int partition, tag_t tag);
    compact_t word;
    word = compact_t'(tag.pattern * 16'h9E37 + tag.shift * 16'h79B1);
    if (partition == SHARED_PARTITION) begin
      word = ~word ^ 16'h5A5A;
    end else if (partition == fault_cluster && int'(tag.pattern) >= fault_pattern) begin
      word = word ^ 16'h0100;
    end
    return word;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_pipe <= '0;
      misr_seq_tag <= '0;
      model_signature <= '0;
    end else begin
      tag_pipe[0]  <= seq_resp_tag;
      tag_pipe[1]  <= tag_pipe[0];
      tag_pipe[2]  <= tag_pipe[1];
      misr_seq_tag <= tag_pipe[2];
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (seq_session_clear) begin
          model_signature[partition] <= '0;
        end else if (tag_pipe[2].valid && tag_pipe[2].compare) begin
          model_signature[partition] <=
              misr_step(model_signature[partition], response_word(partition, tag_pipe[2]));
        end
      end
    end
  end

  assign misr_seq_signature = model_signature;

  // Expected interval snapshots, taken when the model's own count ends an interval
  signature_t expected_cluster[int][NUM_CLUSTERS];
  signature_t expected_shared[int];
  int expected_intervals;
  int model_misr_pattern;

  always @(posedge clk) begin
    if (misr_seq_tag.valid && misr_seq_tag.last_shift && misr_seq_tag.compare) begin
      model_misr_pattern = int'(misr_seq_tag.pattern);
      if ((model_misr_pattern % 64) == 63 || model_misr_pattern == patterns() - 1) begin
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          expected_cluster[model_misr_pattern/64][cluster] = misr_seq_signature[cluster];
        end
        expected_shared[model_misr_pattern/64] = misr_seq_signature[SHARED_PARTITION];
        expected_intervals++;
      end
    end
  end

  // Comparator model
  int vote_count;
  int vote_interval;
  snapshot_t vote_snapshot;
  signature_t expected_majority[int];
  bit expected_no_majority[int];

  function automatic void majority_of(input snapshot_t snapshot, input cluster_mask_t enable,
                                      output bit found, output signature_t majority);
    int enabled;
    int agreeing;
    enabled = $countones(enable);
    found = 1'b0;
    majority = '0;
    if (enabled < 3) return;
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      if (!enable[cluster]) continue;
      agreeing = 0;
      for (int other = 0; other < NUM_CLUSTERS; other++) begin
        if (enable[other] &&
            snapshot.cluster_signature[other] == snapshot.cluster_signature[cluster]) begin
          agreeing++;
        end
      end
      if (2 * agreeing > enabled) begin
        found = 1'b1;
        majority = snapshot.cluster_signature[cluster];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    bit found;
    signature_t majority;
    if (!rst_n) begin
      cmp_seq_busy   <= 1'b0;
      cmp_seq_vote   <= '0;
      cmp_seq_failed <= '0;
      vote_count = 0;
    end else begin
      cmp_seq_vote <= '0;
      if (seq_session_clear) begin
        cmp_seq_failed <= '0;
      end
      if (seq_cmp_snapshot.valid) begin
        check(!cmp_seq_busy, "snapshot while the comparator is busy");
        vote_snapshot = seq_cmp_snapshot;
        vote_count = VoteLatency;
        cmp_seq_busy <= 1'b1;
        vote_interval = int'(seq_cmp_snapshot.interval);
        for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
          check(expected_cluster.exists(vote_interval
                ) && seq_cmp_snapshot.cluster_signature[cluster] ==
                    expected_cluster[vote_interval][cluster],
                $sformatf("snapshot of interval %0d cluster %0d", vote_interval, cluster));
        end
      end else if (vote_count > 0) begin
        vote_count--;
        if (vote_count == 0) begin
          majority_of(vote_snapshot, cfg.compare_enable, found, majority);
          cmp_seq_vote.valid <= 1'b1;
          cmp_seq_vote.interval <= vote_snapshot.interval;
          cmp_seq_vote.no_majority <= !found;
          cmp_seq_vote.majority <= found ? majority : 32'hDEAD_BEEF;
          expected_majority[vote_interval] = found ? majority : '0;
          expected_no_majority[vote_interval] = !found;
          cmp_seq_busy <= 1'b0;
          for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
            if (found && cfg.compare_enable[cluster] &&
                vote_snapshot.cluster_signature[cluster] != majority) begin
              cmp_seq_failed[cluster] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // MBIST controller model
  // It follows the controller's hand-off: passes while marching, nine query cycles while
  // collecting, then committing, and done with the outcome. A discard during the passes
  // or the queries goes to committing two cycles later with result aborted. A discard
  // that meets committing is ignored.
  localparam int MbistQueryCycles = 9;
  int mbist_march_cycles = 40;
  int mbist_commit_cycles = 6;
  bit mbist_stall = 1'b0;
  mbist_result_e mbist_model_result = MBIST_RESULT_PASS;
  cluster_mask_t mbist_model_fence = '0;
  bit mbist_model_memory = 1'b0;
  int mbist_count;
  int mbist_discard_count;
  int mbist_starts;
  bit mbist_aborting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_seq <= '0;
      mbist_count = 0;
      mbist_aborting = 1'b0;
    end else begin
      mbist_seq.done <= 1'b0;
      mbist_seq.progress <= 1'b0;
      if (seq_mbist.start) begin
        check(!mbist_seq.marching && !mbist_seq.collecting && !mbist_seq.committing,
              "MBIST start while the controller runs");
        mbist_starts++;
        mbist_seq.marching <= 1'b1;
        mbist_count = 0;
        mbist_aborting = 1'b0;
      end else if (seq_mbist.discard && (mbist_seq.marching || mbist_seq.collecting) &&
                   !mbist_aborting) begin
        mbist_discard_count++;
        mbist_aborting = 1'b1;
        mbist_count = 0;
      end else if (mbist_aborting && (mbist_seq.marching || mbist_seq.collecting)) begin
        mbist_count++;
        if (mbist_count == 2) begin
          mbist_seq.marching   <= 1'b0;
          mbist_seq.collecting <= 1'b0;
          mbist_seq.committing <= 1'b1;
          mbist_count = 0;
        end
      end else if (mbist_seq.marching) begin
        mbist_seq.progress <= !mbist_stall;
        mbist_count++;
        if (mbist_count == mbist_march_cycles) begin
          mbist_seq.marching   <= 1'b0;
          mbist_seq.collecting <= 1'b1;
          mbist_count = 0;
        end
      end else if (mbist_seq.collecting) begin
        mbist_seq.progress <= 1'b1;
        mbist_count++;
        if (mbist_count == MbistQueryCycles) begin
          mbist_seq.collecting <= 1'b0;
          mbist_seq.committing <= 1'b1;
          mbist_count = 0;
        end
      end else if (mbist_seq.committing) begin
        mbist_count++;
        if (mbist_count == mbist_commit_cycles) begin
          mbist_seq.committing <= 1'b0;
          mbist_seq.done <= 1'b1;
          mbist_seq.result <= mbist_aborting ? MBIST_RESULT_ABORTED : mbist_model_result;
          mbist_seq.fence <= mbist_model_fence;
          mbist_seq.memory <= mbist_model_memory;
        end
      end
    end
  end

  // Quiesce model
  int quiesce_count;
  phase_e quiesce_phase;
  quiesce_seq_t quiesce_model_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_model_seq <= '0;
      quiesce_count = 0;
      quiesce_phase = PHASE_IDLE;
    end else begin
      if (seq_phase != quiesce_phase) begin
        quiesce_count = 0;
        quiesce_phase = seq_phase;
      end else begin
        quiesce_count++;
      end
      quiesce_model_seq <= '0;
      unique case (seq_phase)
        PHASE_QUIESCE: quiesce_model_seq.acked <= !ack_never && quiesce_count >= ack_delay;
        PHASE_HOLD: quiesce_model_seq.held <= 1'b1;
        PHASE_RESTORE:
        quiesce_model_seq.restored <= occ_seq.functional && quiesce_count >= RestoreCycles;
        PHASE_RELEASE: quiesce_model_seq.released <= !ack_stuck && quiesce_count >= ReleaseCycles;
        default: ;
      endcase
      quiesce_model_seq.ack_stale <= ack_stuck;
    end
  end

  // Quiesce unit and accelerator for the release wait
  // Only the release wait tests connect the unit to the sequencer. At other times it sees
  // IDLE and keeps its request low.
  bit use_quiesce_unit = 1'b0;
  phase_e unit_phase;
  quiesce_seq_t quiesce_unit_seq;
  logic lbist_acc_quiesce_req;
  logic acc_lbist_quiesce_ack;
  logic wrap_soc_out;
  logic wrap_acc_in;
  logic [NUM_PARTITIONS-1:0] lbist_part_rst_n;
  logic [NUM_PARTITIONS-1:0] lbist_part_iso;
  logic [NUM_PARTITIONS-1:0] lbist_part_macro_wblock;

  assign unit_phase  = use_quiesce_unit ? seq_phase : PHASE_IDLE;
  assign quiesce_seq = use_quiesce_unit ? quiesce_unit_seq : quiesce_model_seq;

  wkl_quiesce #(
      .ACC_OUT_WIDTH(1),
      .ACC_IN_WIDTH (1)
  ) u_quiesce (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_phase              (unit_phase),
      .occ_functional         (occ_seq.functional),
      .regs_quiesce_compressed(cfg.compressed),
      .regs_quiesce_iso_off   (cfg.iso_off),
      .seq_quiesce_mbist      (1'b0),
      .seq_quiesce_release    (1'b0),
      .quiesce_occ_pe_force   (),
      .quiesce_seq            (quiesce_unit_seq),
      .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (1'b0),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (1'b0),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_part_rst_n       (lbist_part_rst_n),
      .lbist_part_iso         (lbist_part_iso),
      .lbist_part_macro_wblock(lbist_part_macro_wblock)
  );

  // The accelerator acts at the falling edge, so its value in the cycle after rising
  // edge k is the one the next rising edge samples, and cycle holds k. It raises the
  // acknowledge in the first cycle it sees the request high. Once the request has fallen
  // on edge R it holds the acknowledge in cycles R to R + ack_high_cycles - 1.
  int ack_high_cycles = 3;
  longint request_fall_edge;
  longint release_end_edge;
  logic request_before;
  phase_e phase_before;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lbist_quiesce_ack = 1'b0;
      request_before = 1'b0;
      phase_before = PHASE_IDLE;
    end else begin
      if (request_before && !lbist_acc_quiesce_req) request_fall_edge = cycle;
      request_before = lbist_acc_quiesce_req;
      if (lbist_acc_quiesce_req) begin
        acc_lbist_quiesce_ack = 1'b1;
      end else if (cycle >= request_fall_edge + longint'(ack_high_cycles)) begin
        acc_lbist_quiesce_ack = 1'b0;
      end
      if (phase_before == PHASE_RELEASE && seq_phase != PHASE_RELEASE) release_end_edge = cycle;
      phase_before = seq_phase;
    end
  end

  logic unused_unit_outputs;
  assign unused_unit_outputs = ^{
      wrap_soc_out, wrap_acc_in, lbist_part_rst_n, lbist_part_iso, lbist_part_macro_wblock
  };

  // Decompressor model: the start word arrives sync_delay cycles into SYNC
  int sync_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_synced <= 1'b0;
      sync_count = 0;
    end else begin
      sync_count = (seq_phase == PHASE_SYNC) ? sync_count + 1 : 0;
      decomp_synced <= !sync_never && (seq_phase == PHASE_SYNC) && (sync_count == sync_delay);
    end
  end

  // Tag, pass and reseed monitor
  int pass_starts;
  int session_clears;
  int prpg_loads;
  int snapshots;
  int last_pass_cycles;
  int reseeds;
  int reseed_number;
  bit reseed_expected;
  int phase_cycles[phase_e];
  phase_e phase_trace[$];
  phase_e previous_phase;
  phase_e port_trace[$];
  phase_e previous_port_phase;
  bit done_seen;
  session_event_t done_event;
  int quiesce_cycles;

  always @(posedge clk) begin
    tag_t expected_tag;
    int   pattern;
    int   next_pass;
    if (rst_n) begin
      // Tag against the model's own pass number
      if (occ_sample.valid) begin
        expected_tag = '0;
        expected_tag.valid = 1'b1;
        expected_tag.shift = occ_sample.shift;
        expected_tag.last_shift = occ_sample.last;
        expected_tag.observe = (tb_pass >= 1);
        expected_tag.compare = (tb_pass >= 1) && !cfg.compressed;
        expected_tag.pattern = pattern_t'(tb_pass - 1);
        pattern = tb_pass - 1;
        expected_tag.interval_end = occ_sample.last && expected_tag.compare &&
            ((pattern % 64) == 63 || pattern == patterns() - 1);
        check(seq_resp_tag == expected_tag, $sformatf(
              "tag in pass %0d shift %0d: %h, expected %h",
              tb_pass,
              occ_sample.shift,
              seq_resp_tag,
              expected_tag
              ));
      end else begin
        check(!seq_resp_tag.valid && !seq_resp_tag.interval_end, "tag valid without a sample");
      end

      // Last pass flag while the last pass runs
      if (occ_sample.valid) begin
        check(seq_occ.last_pass == (tb_pass == patterns()), $sformatf(
              "last_pass %0d in pass %0d", seq_occ.last_pass, tb_pass));
      end
      if (occ_seq.pass_start) begin
        pass_starts++;
      end

      // Reseeds
      if (seq_prpg_load && !seq_session_clear) begin
        check(reseed_expected, $sformatf("unexpected reseed after pass %0d", tb_pass));
        reseed_number++;
        reseeds++;
        check(seq_prpg_seed == cfg.seeds[reseed_number%NUM_SEEDS], $sformatf(
              "reseed %0d loads %h", reseed_number, seq_prpg_seed));
        check(!model_advance, "reseed meets an advance");
      end else if (reseed_expected) begin
        check(1'b0, $sformatf("missing reseed before pass %0d", tb_pass + 1));
      end
      if (seq_session_clear) begin
        if (cfg.compressed) begin
          check(!seq_prpg_load, "no seed load in a compressed SEED");
        end else begin
          check(seq_prpg_load && seq_prpg_seed == cfg.seeds[0], "seed 0 load in SEED");
        end
        reseed_number = 0;
        session_clears++;
      end
      if (seq_prpg_load) prpg_loads++;
      if (seq_cmp_snapshot.valid) snapshots++;
      next_pass = model_pass + 1;
      reseed_expected = occ_seq.pass_end && next_pass > 0 && next_pass < patterns() &&
          cfg.reseed_interval != 0 && (next_pass % (64 * int'(cfg.reseed_interval))) == 0 &&
          !cfg.compressed;

      // Phase traces of STATUS.PHASE and of the port
      if (seq_regs_status.phase != previous_phase) begin
        phase_trace.push_back(seq_regs_status.phase);
        previous_phase = seq_regs_status.phase;
      end
      if (phase_cycles.exists(seq_regs_status.phase)) phase_cycles[seq_regs_status.phase]++;
      else phase_cycles[seq_regs_status.phase] = 1;
      if (seq_phase != previous_port_phase) begin
        port_trace.push_back(seq_phase);
        previous_port_phase = seq_phase;
      end

      if (seq_report_event.done) begin
        done_seen  = 1'b1;
        done_event = seq_report_event;
      end
    end
  end

  // Stimulus helpers
  task automatic reset_all();
    rst_n = 1'b0;
    regs_seq_start = 1'b0;
    regs_seq_mbist = 1'b0;
    regs_seq_abort = 1'b0;
    report_seq_sched_start = 1'b0;
    report_seq_sched_mbist = 1'b0;
    mbist_chain_busy = 1'b0;
    sync_abort_pin = 1'b0;
    sync_pll_lock = 1'b1;
    regs_seq_parity_error = 1'b0;
    regs_seq_hist_read = 1'b0;
    regs_seq_hist_index = '0;
    regs_seq_hist_master = MASTER_APB;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic default_cfg();
    cfg = '0;
    cfg.patterns_m1 = 16'd199;
    cfg.shift_length_m1 = 8'd2;
    cfg.settle = 5'd8;
    cfg.compare_enable = '1;
    cfg.capture_enable = '1;
    cfg.golden_enable = 1'b0;
    cfg.quiesce_timeout = 20'd4096;
    cfg.watchdog_limit = 20'd4096;
    for (int seed = 0; seed < NUM_SEEDS; seed++) begin
      cfg.seeds[seed] = {32'hC0DE_0000 + 32'(seed), 32'h1234_5678 ^ 32'(seed * 7)};
    end
    shift_length = 3;
    fault_cluster = NoFault;
    ack_delay = 3;
    ack_never = 1'b0;
    ack_stuck = 1'b0;
    pass_stall = 1'b0;
    sync_delay = 7;
    sync_never = 1'b0;
    mbist_march_cycles = 40;
    mbist_commit_cycles = 6;
    mbist_stall = 1'b0;
    mbist_model_result = MBIST_RESULT_PASS;
    mbist_model_fence = '0;
    mbist_model_memory = 1'b0;
  endtask

  task automatic clear_monitors();
    phase_trace.delete();
    phase_cycles.delete();
    previous_phase = seq_regs_status.phase;
    port_trace.delete();
    previous_port_phase = seq_phase;
    pass_starts = 0;
    session_clears = 0;
    prpg_loads = 0;
    snapshots = 0;
    reseeds = 0;
    done_seen = 1'b0;
    expected_intervals = 0;
    expected_cluster.delete();
    expected_shared.delete();
    expected_majority.delete();
    expected_no_majority.delete();
  endtask

  task automatic pulse_start();
    check(seq_regs_status.start_allowed, "start allowed before a start");
    regs_seq_start = 1'b1;
    @(negedge clk);
    regs_seq_start = 1'b0;
  endtask

  task automatic wait_done();
    int waited = 0;
    while (!done_seen && waited < SessionCycleLimit) begin
      @(negedge clk);
      waited++;
    end
    check(done_seen, "session did not end");
    @(negedge clk);
  endtask

  task automatic wait_phase(phase_e phase);
    int waited = 0;
    while (seq_regs_status.phase != phase && waited < SessionCycleLimit) begin
      @(negedge clk);
      waited++;
    end
    check(seq_regs_status.phase == phase, $sformatf("phase %s never reached", phase.name()));
  endtask

  task automatic run_session();
    clear_monitors();
    pulse_start();
    wait_done();
  endtask

  function automatic bit trace_is(phase_e expected[$], bit on_port = 1'b0);
    phase_e trace[$];
    trace = on_port ? port_trace : phase_trace;
    if (trace.size() != expected.size()) return 1'b0;
    foreach (expected[index]) begin
      if (trace[index] != expected[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string trace_text(bit on_port = 1'b0);
    phase_e trace[$];
    string text = "";
    trace = on_port ? port_trace : phase_trace;
    foreach (trace[index]) text = {text, " ", trace[index].name()};
    return text;
  endfunction

  task automatic read_history(int index, output logic [HIST_WIDTH-1:0] data,
                              input master_e master = MASTER_APB);
    regs_seq_hist_index  = HIST_INDEX_WIDTH'(index);
    regs_seq_hist_master = master;
    regs_seq_hist_read   = 1'b1;
    @(negedge clk);
    regs_seq_hist_read   = 1'b0;
    regs_seq_hist_master = master_e'(!master);
    @(negedge clk);
    data = (master == MASTER_TAP) ? seq_regs_status.hist_data_tap : seq_regs_status.hist_data;
  endtask

  task automatic check_history(int intervals);
    logic [HIST_WIDTH-1:0] data;
    logic [HIST_WIDTH-1:0] expected;
    int recorded;
    recorded = (intervals > HIST_DEPTH) ? HIST_DEPTH : intervals;
    check(int'(seq_regs_status.intervals_voted) == intervals, $sformatf(
          "intervals voted %0d, expected %0d", seq_regs_status.intervals_voted, intervals));
    check(int'(seq_regs_status.hist_count) == recorded, $sformatf(
          "history count %0d, expected %0d", seq_regs_status.hist_count, recorded));
    check(seq_regs_status.hist_unrecorded == (intervals > HIST_DEPTH), "history unrecorded flag");
    for (int index = 0; index < HIST_DEPTH; index++) begin
      read_history(index, data);
      if (index < recorded) begin
        expected = {expected_shared[index], expected_majority[index]};
        check(seq_regs_status.hist_no_majority[index] == expected_no_majority[index], $sformatf(
              "no-majority flag of entry %0d", index));
      end else begin
        expected = '0;
        check(!seq_regs_status.hist_no_majority[index], $sformatf(
              "no-majority flag of unwritten entry %0d", index));
      end
      check(data == expected, $sformatf("history entry %0d: %h, expected %h", index, data, expected
            ));
    end
  endtask

  // Normal sessions
  task automatic test_normal(int patterns_count, int length, int reseed_interval);
    phase_e expected_walk[$];
    int expected_reseeds;
    int intervals;
    default_cfg();
    cfg.patterns_m1 = pattern_t'(patterns_count - 1);
    cfg.shift_length_m1 = shift_t'(length - 1);
    cfg.reseed_interval = 8'(reseed_interval);
    shift_length = length;
    run_session();
    intervals = (patterns_count + 63) / 64;
    expected_reseeds = 0;
    if (reseed_interval > 0) begin
      for (int pass = 1; pass < patterns_count; pass++) begin
        if (pass % (64 * reseed_interval) == 0) expected_reseeds++;
      end
    end
    check(pass_starts == patterns_count + 1, $sformatf(
          "%0d pass starts for %0d patterns", pass_starts, patterns_count));
    check(reseeds == expected_reseeds, $sformatf(
          "%0d reseeds, expected %0d", reseeds, expected_reseeds));
    check(expected_intervals == intervals, $sformatf(
          "%0d interval ends, expected %0d", expected_intervals, intervals));
    check(
        done_event.result == RESULT_PASS && done_event.errors == '0 &&
              done_event.failed_clusters == '0,
        $sformatf("normal session result %s errors %b", done_event.result.name(), done_event.errors
        ));
    check(seq_regs_status.result == RESULT_PASS, "status result pass");
    check(int'(seq_regs_status.load_pattern) == (patterns_count > 65535 ? 65535 : patterns_count),
          $sformatf("load pattern %0d", seq_regs_status.load_pattern));
    expected_walk = {PHASE_QUIESCE, PHASE_HOLD, PHASE_SWITCH, PHASE_SEED};
    for (int pass = 0; pass < patterns_count; pass++) begin
      expected_walk.push_back(PHASE_SHIFT);
      expected_walk.push_back(PHASE_CAPTURE);
    end
    expected_walk.push_back(PHASE_SHIFT);
    expected_walk.push_back(PHASE_CHECK);
    expected_walk.push_back(PHASE_RESTORE);
    expected_walk.push_back(PHASE_RELEASE);
    expected_walk.push_back(PHASE_IDLE);
    check(trace_is(expected_walk), $sformatf("phase walk for %0d patterns", patterns_count));
    check_history(intervals);
    $display("normal session: %0d patterns, L %0d, R %0d, %0d reseeds, %0d intervals",
             patterns_count, length, reseed_interval, reseeds, intervals);
  endtask

  // Golden check and failing clusters
  task automatic test_golden();
    signature_t final_cluster;
    signature_t final_shared;
    default_cfg();
    run_session();
    final_cluster = misr_seq_signature[0];
    final_shared = misr_seq_signature[SHARED_PARTITION];

    // Goldens that match
    cfg.golden_enable = 1'b1;
    cfg.golden_cluster = final_cluster;
    cfg.golden_shared = final_shared;
    run_session();
    check(done_event.result == RESULT_PASS && done_event.failed_clusters == '0,
          "golden session passes");

    // Shared golden wrong
    cfg.golden_shared = final_shared ^ 32'h1;
    run_session();
    check(
        done_event.result == RESULT_FAIL && done_event.failed_clusters == '0 &&
              done_event.errors == 4'b0001,
        $sformatf(
        "shared golden mismatch: %s %b %h",
        done_event.result.name(),
        done_event.errors,
        done_event.failed_clusters
        ));
    cfg.golden_shared = final_shared;

    // Fault in cluster 5 from pattern 70, seen by the interval 1 vote and the golden check
    fault_cluster = 5;
    fault_pattern = 70;
    run_session();
    check(
        done_event.result == RESULT_FAIL && done_event.failed_clusters == 16'h0020 &&
              done_event.errors == 4'b0001,
        $sformatf(
        "cluster fault: %s %b %h",
        done_event.result.name(),
        done_event.errors,
        done_event.failed_clusters
        ));
    check_history(4);

    // Fault in a cluster outside the compare set is not seen by the golden check
    fault_cluster = 7;
    cfg.compare_enable = 16'hFF7F;
    run_session();
    check(done_event.result == RESULT_PASS, "fault outside the compare set");

    // Two clusters, golden on: no majority, the golden check names the failing one
    cfg.compare_enable = 16'h0081;
    run_session();
    check(done_event.result == RESULT_FAIL && done_event.failed_clusters == 16'h0080, $sformatf(
          "two clusters: %s %h", done_event.result.name(), done_event.failed_clusters));
    check_history(4);
    check(seq_regs_status.hist_no_majority[3:0] == 4'hF, "no majority with two clusters");
    $display("golden sessions done");
  endtask

  // Abort in every phase
  task automatic test_abort_phase(phase_e phase, int source, bit compressed = 1'b0);
    phase_e after;
    error_t expected_errors;
    default_cfg();
    cfg.watchdog_limit = '0;
    cfg.compressed = compressed;
    sync_never = compressed && (phase == PHASE_SYNC);
    clear_monitors();
    pulse_start();
    wait_phase(phase);
    expected_errors = 4'b1000;
    unique case (source)
      0: begin
        regs_seq_abort = 1'b1;
        @(negedge clk);
        regs_seq_abort = 1'b0;
      end
      1: begin
        sync_abort_pin = 1'b1;
        @(negedge clk);
      end
      2: begin
        sync_pll_lock = 1'b0;
        @(negedge clk);
      end
      default: begin
        regs_seq_parity_error = 1'b1;
        expected_errors = 4'b1010;
        @(negedge clk);
      end
    endcase
    after = seq_phase;
    if (phase inside {PHASE_QUIESCE, PHASE_HOLD}) begin
      check(after == PHASE_RELEASE, $sformatf("abort in %s goes to %s", phase.name(), after.name()
            ));
    end else if (phase inside {PHASE_RESTORE, PHASE_RELEASE}) begin
      check(after == phase, $sformatf("abort in %s goes to %s", phase.name(), after.name()));
    end else begin
      check(after == PHASE_RESTORE && !seq_occ.test_mode && !seq_occ.run, $sformatf(
            "abort in %s goes to %s", phase.name(), after.name()));
    end
    check(!seq_regs_status.start_allowed || source == 0,
          "start refused while an abort level stands");
    wait_done();
    sync_abort_pin = 1'b0;
    sync_pll_lock = 1'b1;
    regs_seq_parity_error = 1'b0;
    if (phase inside {PHASE_RESTORE, PHASE_RELEASE}) begin
      check(done_event.result == RESULT_PASS, $sformatf(
            "abort in %s: result %s", phase.name(), done_event.result.name()));
    end else begin
      check(done_event.result == RESULT_ABORTED && done_event.errors == expected_errors, $sformatf(
            "abort in %s source %0d: result %s errors %b",
            phase.name(),
            source,
            done_event.result.name(),
            done_event.errors
            ));
    end
    @(negedge clk);
  endtask

  // Failures seen before an abort are still reported
  task automatic test_abort_after_fail();
    default_cfg();
    cfg.patterns_m1 = 16'd299;
    fault_cluster   = 3;
    fault_pattern   = 10;
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_SHIFT);
    while (seq_regs_status.intervals_voted < 2) @(negedge clk);
    regs_seq_abort = 1'b1;
    @(negedge clk);
    regs_seq_abort = 1'b0;
    wait_done();
    check(done_event.result == RESULT_ABORTED && done_event.failed_clusters == 16'h0008, $sformatf(
          "abort after a fail: %s %h", done_event.result.name(), done_event.failed_clusters));

    // An abort before SEED reports nothing from the earlier session
    fault_cluster = NoFault;
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_HOLD);
    regs_seq_abort = 1'b1;
    @(negedge clk);
    regs_seq_abort = 1'b0;
    wait_done();
    check(done_event.result == RESULT_ABORTED && done_event.failed_clusters == '0,
          "abort before SEED reports no cluster");
  endtask

  // Quiesce timeout and watchdog
  task automatic test_timeouts();
    default_cfg();
    ack_never = 1'b1;
    cfg.quiesce_timeout = 20'd50;
    run_session();
    check(done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100, $sformatf(
          "quiesce timeout: %s %b", done_event.result.name(), done_event.errors));
    check(phase_cycles[PHASE_QUIESCE] == 50, $sformatf(
          "%0d cycles in QUIESCE for a timeout of 50", phase_cycles[PHASE_QUIESCE]));
    check(trace_is({PHASE_QUIESCE, PHASE_RELEASE, PHASE_IDLE}), {"timeout walk", trace_text()});

    // A long pass with a short watchdog
    default_cfg();
    cfg.watchdog_limit = 20'd40;
    cfg.shift_length_m1 = 8'd15;
    shift_length = 16;
    run_session();
    check(done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100, $sformatf(
          "watchdog: %s %b", done_event.result.name(), done_event.errors));

    // The same limit passes when every pass ends in time
    default_cfg();
    cfg.watchdog_limit = 20'd40;
    cfg.patterns_m1 = 16'd20;
    run_session();
    check(done_event.result == RESULT_PASS, "watchdog quiet with short passes");

    // A stalled clock controller
    default_cfg();
    cfg.watchdog_limit = 20'd100;
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_SHIFT);
    repeat (50) @(negedge clk);
    pass_stall = 1'b1;
    wait_done();
    pass_stall = 1'b0;
    check(done_event.result == RESULT_ABORTED && done_event.errors[ERROR_WATCHDOG],
          "watchdog on a stall");
  endtask

  // Start qualification
  task automatic test_start_rules();
    default_cfg();
    @(negedge clk);
    check(seq_regs_status.start_allowed, "start allowed by default");
    sync_abort_pin = 1'b1;
    @(negedge clk);
    check(!seq_regs_status.start_allowed, "abort pin refuses a start");
    sync_abort_pin = 1'b0;
    sync_pll_lock  = 1'b0;
    @(negedge clk);
    check(!seq_regs_status.start_allowed, "pll unlock refuses a start");
    sync_pll_lock = 1'b1;
    regs_seq_parity_error = 1'b1;
    @(negedge clk);
    check(!seq_regs_status.start_allowed, "parity error refuses a start");
    regs_seq_parity_error = 1'b0;
    cfg.compare_enable = 16'h0003;
    @(negedge clk);
    check(!seq_regs_status.start_allowed, "two clusters without golden refuse a start");
    cfg.compare_enable = 16'h0007;
    @(negedge clk);
    check(seq_regs_status.start_allowed, "three clusters without golden allow a start");
    cfg.compare_enable = 16'h0001;
    cfg.golden_enable  = 1'b1;
    @(negedge clk);
    check(seq_regs_status.start_allowed, "one cluster with golden allows a start");

    // A scheduler start with an abort in the same cycle
    default_cfg();
    report_seq_sched_start = 1'b1;
    regs_seq_abort = 1'b1;
    @(negedge clk);
    report_seq_sched_start = 1'b0;
    regs_seq_abort = 1'b0;
    check(seq_phase == PHASE_IDLE && !lbist_soc_busy, "abort wins over a start");

    // A scheduler start, then starts while busy change nothing
    clear_monitors();
    check(seq_regs_status.start_allowed && !seq_report_event.start, "idle before start");
    report_seq_sched_start = 1'b1;
    #1;
    check(seq_report_event.start, "start event in the accepting cycle");
    @(negedge clk);
    report_seq_sched_start = 1'b0;
    check(lbist_soc_busy && seq_phase == PHASE_QUIESCE, "busy after the start");
    repeat (20) begin
      regs_seq_start = 1'b1;
      #1;
      check(!seq_report_event.start && !seq_regs_status.start_allowed, "start while busy");
      @(negedge clk);
    end
    regs_seq_start = 1'b0;
    wait_done();
    check(done_event.result == RESULT_PASS, "scheduler session passes");
  endtask

  // Compressed sessions
  task automatic test_compressed();
    phase_e expected_walk[$];
    int patterns_count;

    // Nothing is loaded, signed, snapshot, checked or fenced, even with a faulty cluster, a
    // reseed interval, a wrong golden and a compare set too small for an LBIST start
    default_cfg();
    patterns_count = 130;
    cfg.compressed = 1'b1;
    cfg.patterns_m1 = pattern_t'(patterns_count - 1);
    cfg.reseed_interval = 8'd1;
    cfg.golden_enable = 1'b1;
    cfg.golden_cluster = 32'h1234_5678;
    cfg.compare_enable = 16'h0003;
    fault_cluster = 4;
    fault_pattern = 0;
    @(negedge clk);
    check(seq_regs_status.start_allowed, "compressed start with golden on");
    cfg.golden_enable = 1'b0;
    @(negedge clk);
    check(seq_regs_status.start_allowed, "compressed start ignores the compare rule");
    sync_delay = 11;
    run_session();
    check(pass_starts == patterns_count + 1, $sformatf(
          "compressed: %0d pass starts for %0d patterns", pass_starts, patterns_count));
    check(session_clears == 1 && prpg_loads == 0, $sformatf(
          "compressed: %0d clears, %0d PRPG loads", session_clears, prpg_loads));
    check(snapshots == 0 && expected_intervals == 0, $sformatf(
          "compressed: %0d snapshots, %0d interval ends", snapshots, expected_intervals));
    check(
        done_event.result == RESULT_PASS && done_event.errors == '0 &&
              done_event.failed_clusters == '0,
        $sformatf(
        "compressed result %s errors %b failed %h",
        done_event.result.name(),
        done_event.errors,
        done_event.failed_clusters
        ));
    check(phase_cycles[PHASE_SYNC] == sync_delay + 1, $sformatf(
          "%0d cycles in SYNC for a start word after %0d", phase_cycles[PHASE_SYNC], sync_delay));
    expected_walk = {PHASE_QUIESCE, PHASE_HOLD, PHASE_SWITCH, PHASE_SEED, PHASE_SYNC};
    for (int pass = 0; pass < patterns_count; pass++) begin
      expected_walk.push_back(PHASE_SHIFT);
      expected_walk.push_back(PHASE_CAPTURE);
    end
    expected_walk.push_back(PHASE_SHIFT);
    expected_walk.push_back(PHASE_CHECK);
    expected_walk.push_back(PHASE_RESTORE);
    expected_walk.push_back(PHASE_RELEASE);
    expected_walk.push_back(PHASE_IDLE);
    check(trace_is(expected_walk), {"compressed walk", trace_text()});
    check_history(0);

    // A start word that never comes ends the session through the watchdog
    default_cfg();
    cfg.compressed = 1'b1;
    cfg.watchdog_limit = 20'd50;
    sync_never = 1'b1;
    run_session();
    check(done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100, $sformatf(
          "SYNC watchdog: %s %b", done_event.result.name(), done_event.errors));
    check(phase_cycles[PHASE_SYNC] == 51, $sformatf(
          "%0d cycles in SYNC for a watchdog limit of 50", phase_cycles[PHASE_SYNC]));
    check(trace_is(
          {
            PHASE_QUIESCE,
            PHASE_HOLD,
            PHASE_SWITCH,
            PHASE_SEED,
            PHASE_SYNC,
            PHASE_RESTORE,
            PHASE_RELEASE,
            PHASE_IDLE
          }
          ), {"SYNC watchdog walk", trace_text()});

    // Every abort source in SYNC
    for (int source = 0; source < 4; source++) begin
      test_abort_phase(PHASE_SYNC, source, 1'b1);
    end

    // An LBIST session after compressed ones compares and signs again
    fault_cluster = NoFault;
    test_normal(70, 2, 1);
    $display("compressed sessions done");
  endtask

  // A stuck acknowledge in RELEASE
  task automatic test_release_timeout();
    // The acknowledge never falls: the session ends after max(QUIESCE_TIMEOUT, 16) + 1
    // cycles. The same register bounds QUIESCE, so the acknowledge comes at once there.
    int timeouts[$] = {25, 4, 16};
    foreach (timeouts[index]) begin
      int timeout;
      int release_wait;
      timeout = timeouts[index];
      release_wait = (timeout > 16) ? timeout : 16;
      default_cfg();
      cfg.quiesce_timeout = 20'(timeout);
      ack_delay = 0;
      clear_monitors();
      pulse_start();
      wait_phase(PHASE_RESTORE);
      ack_stuck = 1'b1;
      wait_done();
      check(done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100, $sformatf(
            "release timeout %0d: %s %b", timeout, done_event.result.name(), done_event.errors));
      check(phase_cycles[PHASE_RELEASE] == release_wait + 1, $sformatf(
            "%0d cycles in RELEASE for a timeout of %0d", phase_cycles[PHASE_RELEASE], timeout));
      check(seq_phase == PHASE_IDLE && !lbist_soc_busy, "idle after the release timeout");
      repeat (5) begin
        check(!seq_regs_status.start_allowed, "start refused while the acknowledge stands");
        @(negedge clk);
      end
      ack_stuck = 1'b0;
      @(negedge clk);
      check(seq_regs_status.start_allowed, "start allowed once the acknowledge is low");
    end

    // Failures seen before the timeout are still reported
    default_cfg();
    cfg.quiesce_timeout = 20'd40;
    fault_cluster = 3;
    fault_pattern = 10;
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_RESTORE);
    ack_stuck = 1'b1;
    wait_done();
    ack_stuck = 1'b0;
    check(
        done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100 &&
              done_event.failed_clusters == 16'h0008,
        $sformatf(
        "release timeout after a fail: %s %b %h",
        done_event.result.name(),
        done_event.errors,
        done_event.failed_clusters
        ));
    repeat (3) @(negedge clk);

    // An acknowledge that falls before the timeout ends the session normally
    default_cfg();
    cfg.quiesce_timeout = 20'd40;
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_RELEASE);
    ack_stuck = 1'b1;
    repeat (30) @(negedge clk);
    ack_stuck = 1'b0;
    wait_done();
    check(done_event.result == RESULT_PASS && done_event.errors == '0, $sformatf(
          "late acknowledge within the timeout: %s %b", done_event.result.name(), done_event.errors
          ));
  endtask

  // Release wait of max(QUIESCE_TIMEOUT, 16) cycles, with the quiesce unit and the
  // acknowledge at the ports. An acknowledge that falls 16 cycles after the request never
  // times out. A small T can time QUIESCE out before the acknowledge arrives, and such a
  // session reaches RELEASE already aborted.
  task automatic test_release_wait();
    int timeouts[$] = {0, 1, 15, 16, 17, 40};
    use_quiesce_unit = 1'b1;
    foreach (timeouts[index]) begin
      int timeout;
      int release_wait;
      int high_cycles  [$];
      timeout = timeouts[index];
      release_wait = (timeout > 16) ? timeout : 16;
      high_cycles = {16, 17};
      if (release_wait + 1 > 17) high_cycles.push_back(release_wait + 1);
      foreach (high_cycles[pick]) begin
        bit timed_out;
        bit quiesce_passed;
        int edges;
        string what;
        timed_out = high_cycles[pick] > release_wait;
        what = $sformatf("T %0d, acknowledge high %0d cycles", timeout, high_cycles[pick]);
        default_cfg();
        cfg.patterns_m1 = 16'd9;
        cfg.quiesce_timeout = 20'(timeout);
        ack_high_cycles = high_cycles[pick];
        request_fall_edge = -1;
        release_end_edge = -1;
        run_session();
        quiesce_passed = phase_trace.size() > 1 && phase_trace[1] == PHASE_HOLD;
        check(request_fall_edge > 0, {what, ": request never fell"});
        edges = int'(release_end_edge - request_fall_edge);
        if (timeout >= 15) check(quiesce_passed, {what, ": QUIESCE timed out"});
        if (timed_out) begin
          check(edges == release_wait + 2, $sformatf(
                "%s: RELEASE ended %0d edges after the request fell, expected %0d",
                what,
                edges,
                release_wait + 2
                ));
        end else begin
          check(release_end_edge > 0 && edges > high_cycles[pick], $sformatf(
                "%s: RELEASE ended %0d edges after the request fell, acknowledge still high",
                what,
                edges
                ));
        end
        if (timed_out || !quiesce_passed) begin
          check(done_event.result == RESULT_ABORTED && done_event.errors == 4'b1100, $sformatf(
                "%s: %s %b", what, done_event.result.name(), done_event.errors));
        end else begin
          check(done_event.result == RESULT_PASS && done_event.errors == '0, $sformatf(
                "%s: %s %b", what, done_event.result.name(), done_event.errors));
        end
        while (acc_lbist_quiesce_ack) @(negedge clk);
        repeat (3) @(negedge clk);
      end
    end
    use_quiesce_unit = 1'b0;
    ack_high_cycles  = 3;
    $display("release wait done");
  endtask

  // The two masters read the history into their own registers
  task automatic test_history_masters();
    logic [HIST_WIDTH-1:0] apb_data;
    logic [HIST_WIDTH-1:0] tap_data;
    test_normal(200, 3, 0);
    read_history(1, apb_data, MASTER_APB);
    read_history(2, tap_data, MASTER_TAP);
    check(apb_data == {expected_shared[1], expected_majority[1]}, "APB history entry 1");
    check(tap_data == {expected_shared[2], expected_majority[2]}, "TAP history entry 2");
    check(seq_regs_status.hist_data == apb_data, "APB copy kept across a TAP read");
    read_history(3, apb_data, MASTER_APB);
    check(seq_regs_status.hist_data_tap == tap_data, "TAP copy kept across an APB read");
    check(apb_data == {expected_shared[3], expected_majority[3]}, "APB history entry 3");
    read_history(100, tap_data, MASTER_TAP);
    check(tap_data == '0, "TAP read of an unwritten entry");
  endtask

  // MBIST sessions
  task automatic pulse_mbist_start();
    check(seq_mbist_start_allowed, "MBIST start allowed before a start");
    regs_seq_start = 1'b1;
    regs_seq_mbist = 1'b1;
    @(negedge clk);
    regs_seq_start = 1'b0;
    regs_seq_mbist = 1'b0;
  endtask

  task automatic check_mbist_outcome(string name, result_e result, error_t errors,
                                     cluster_mask_t failed, bit memory,
                                     mbist_result_e mbist_result);
    check(done_seen && done_event.result == result, $sformatf(
          "%s: result %s, expected %s", name, done_event.result.name(), result.name()));
    check(done_event.errors == errors, $sformatf(
          "%s: errors %b, expected %b", name, done_event.errors, errors));
    check(done_event.failed_clusters == failed, $sformatf(
          "%s: failed clusters %h, expected %h", name, done_event.failed_clusters, failed));
    check(seq_regs_mbist_result == mbist_result, $sformatf(
          "%s: MBIST result %0d, expected %0d", name, seq_regs_mbist_result, mbist_result));
    check(seq_mbist_session, $sformatf("%s: STATUS.MBIST clear", name));
    check(memory_posted == memory, $sformatf("%s: memory class %0d", name, memory_posted));
  endtask

  bit memory_posted;
  int mbist_start_events;
  bit mbist_test_mode_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_report_event.done) memory_posted = seq_report_memory;
      if (seq_report_mbist_start) mbist_start_events++;
      if (seq_mbist_session && seq_occ.test_mode) mbist_test_mode_seen = 1'b1;
    end
  end

  task automatic test_mbist();
    error_t abort_class;
    phase_e mbist_trace [$];

    // A clean session walks QUIESCE, HOLD, MARCH, COLLECT, COMMIT, RELEASE in the status,
    // and the port stays in MARCH from HOLD to RELEASE
    default_cfg();
    clear_monitors();
    mbist_start_events = 0;
    mbist_starts = 0;
    mbist_test_mode_seen = 1'b0;
    pulse_mbist_start();
    wait_done();
    mbist_trace = '{
        PHASE_QUIESCE,
        PHASE_HOLD,
        PHASE_MARCH,
        PHASE_COLLECT,
        PHASE_COMMIT,
        PHASE_RELEASE,
        PHASE_IDLE
    };
    check(trace_is(mbist_trace), {"MBIST phase trace:", trace_text()});
    mbist_trace = '{PHASE_QUIESCE, PHASE_HOLD, PHASE_MARCH, PHASE_RELEASE, PHASE_IDLE};
    check(trace_is(mbist_trace, 1'b1), {"MBIST port phase trace:", trace_text(1'b1)});
    check(mbist_starts == 1 && mbist_start_events == 1, "one MBIST start");
    check(!mbist_test_mode_seen && session_clears == 0 && pass_starts == 0,
          "MBIST session switched to test clocks");
    check_mbist_outcome("MBIST pass", RESULT_PASS, '0, '0, 1'b0, MBIST_RESULT_PASS);

    // Repaired reads as pass, and a failed collar fails with memory and its fence
    mbist_model_result = MBIST_RESULT_REPAIRED;
    run_mbist_session();
    check_mbist_outcome("MBIST repaired", RESULT_PASS, '0, '0, 1'b0, MBIST_RESULT_REPAIRED);
    mbist_model_result = MBIST_RESULT_FAIL;
    mbist_model_fence  = 16'h0024;
    mbist_model_memory = 1'b1;
    run_mbist_session();
    check_mbist_outcome("MBIST fail", RESULT_FAIL, '0, 16'h0024, 1'b1, MBIST_RESULT_FAIL);

    // The compare rule does not apply, a chain operation refuses both types
    default_cfg();
    cfg.compare_enable = 16'h0003;
    @(negedge clk);
    check(!seq_regs_status.start_allowed && seq_mbist_start_allowed,
          "compare rule applied to an MBIST start");
    run_mbist_session();
    check_mbist_outcome("MBIST with two clusters", RESULT_PASS, '0, '0, 1'b0, MBIST_RESULT_PASS);
    default_cfg();
    mbist_chain_busy = 1'b1;
    @(negedge clk);
    check(!seq_regs_status.start_allowed && !seq_mbist_start_allowed,
          "start allowed during a chain operation");
    regs_seq_start = 1'b1;
    regs_seq_mbist = 1'b1;
    @(negedge clk);
    regs_seq_start = 1'b0;
    regs_seq_mbist = 1'b0;
    check(seq_phase == PHASE_IDLE && !lbist_soc_busy, "start taken during a chain operation");
    mbist_chain_busy = 1'b0;
    @(negedge clk);

    // An LBIST session clears STATUS.MBIST and leaves the MBIST result alone
    test_normal(2, 2, 0);
    check(!seq_mbist_session && seq_regs_mbist_result == MBIST_RESULT_PASS,
          "LBIST session after MBIST");

    // Abort in MARCH and in COLLECT discards once, abort in COMMIT changes nothing
    abort_class = '0;
    abort_class[ERROR_ABORT] = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      default_cfg();
      mbist_model_result  = MBIST_RESULT_FAIL;
      mbist_model_fence   = 16'h8001;
      mbist_model_memory  = 1'b1;
      mbist_commit_cycles = 12;
      clear_monitors();
      mbist_discard_count = 0;
      pulse_mbist_start();
      wait_phase(phase == 0 ? PHASE_MARCH : phase == 1 ? PHASE_COLLECT : PHASE_COMMIT);
      repeat (2) @(negedge clk);
      regs_seq_abort = 1'b1;
      @(negedge clk);
      regs_seq_abort = 1'b0;
      wait_done();
      if (phase < 2) begin
        check(mbist_discard_count == 1, $sformatf("discards after abort %0d", phase));
        check_mbist_outcome("MBIST abort", RESULT_ABORTED, abort_class, 16'h8001, 1'b1,
                            MBIST_RESULT_ABORTED);
      end else begin
        check(mbist_discard_count == 0, "discard in COMMIT");
        check_mbist_outcome("MBIST abort in COMMIT", RESULT_FAIL, '0, 16'h8001, 1'b1,
                            MBIST_RESULT_FAIL);
      end
    end

    // An abort level before MARCH undoes the hold and never starts the controller
    default_cfg();
    clear_monitors();
    mbist_starts = 0;
    pulse_mbist_start();
    wait_phase(PHASE_HOLD);
    sync_abort_pin = 1'b1;
    wait_done();
    sync_abort_pin = 1'b0;
    repeat (3) @(negedge clk);
    check(mbist_starts == 0, "controller started after an abort in HOLD");
    check_mbist_outcome("MBIST abort in HOLD", RESULT_ABORTED, abort_class, '0, 1'b0,
                        MBIST_RESULT_ABORTED);

    // The watchdog follows the controller's progress and stays out of COMMIT
    default_cfg();
    cfg.watchdog_limit  = 20'd8;
    mbist_commit_cycles = 30;
    run_mbist_session();
    check_mbist_outcome("MBIST long commit", RESULT_PASS, '0, '0, 1'b0, MBIST_RESULT_PASS);
    default_cfg();
    cfg.watchdog_limit = 20'd8;
    mbist_stall = 1'b1;
    run_mbist_session();
    abort_class[ERROR_WATCHDOG] = 1'b1;
    check_mbist_outcome("MBIST stall", RESULT_ABORTED, abort_class, '0, 1'b0, MBIST_RESULT_ABORTED);

    // The scheduler's type goes with its start
    default_cfg();
    clear_monitors();
    mbist_starts = 0;
    report_seq_sched_start = 1'b1;
    report_seq_sched_mbist = 1'b1;
    @(negedge clk);
    report_seq_sched_start = 1'b0;
    report_seq_sched_mbist = 1'b0;
    wait_done();
    check(mbist_starts == 1 && seq_mbist_session, "scheduled MBIST session");
  endtask

  task automatic run_mbist_session();
    clear_monitors();
    pulse_mbist_start();
    wait_done();
  endtask

  // LBIST phases that meet an abort, each from every source
  phase_e abort_phases[$] = {
    PHASE_QUIESCE,
    PHASE_HOLD,
    PHASE_SWITCH,
    PHASE_SEED,
    PHASE_SHIFT,
    PHASE_CAPTURE,
    PHASE_CHECK,
    PHASE_RESTORE,
    PHASE_RELEASE
  };

  initial begin
    reset_all();
    default_cfg();
    clear_monitors();

    test_start_rules();
    test_normal(200, 3, 1);
    test_normal(200, 2, 3);
    test_normal(128, 1, 1);
    test_normal(1, 1, 1);
    test_normal(64, 4, 0);
    test_normal(65, 1, 1);
    test_golden();
    foreach (abort_phases[index]) begin
      for (int source = 0; source < 4; source++) begin
        test_abort_phase(abort_phases[index], source);
      end
    end
    test_abort_after_fail();
    test_timeouts();
    test_compressed();
    test_release_timeout();
    test_release_wait();
    test_history_masters();
    test_mbist();
    test_normal(64 * 130 + 17, 1, 2);

    // A core reset in mid-session leaves the sequencer idle
    default_cfg();
    clear_monitors();
    pulse_start();
    wait_phase(PHASE_CAPTURE);
    rst_n = 1'b0;
    @(negedge clk);
    check(seq_phase == PHASE_IDLE && !lbist_soc_busy && !seq_occ.test_mode,
          "core reset in mid-session");
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    test_normal(70, 2, 1);

    if (errors == 0) begin
      $display("PASS wkl_seq_tb");
    end else begin
      $display("FAIL wkl_seq_tb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (5_000_000) @(posedge clk);
    $display("FAIL wkl_seq_tb: cycle watchdog");
    $fatal(1);
  end

endmodule
