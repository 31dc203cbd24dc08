// Interval snapshots, their hand-off to the vote, and the signature history
//
// We take all 17 signatures in the cycle that the shared MISR's tag ends an interval,
// and pass the 16 cluster signatures to the comparator once it is free. The vote comes
// back with the majority, which goes into the history RAM beside the shared snapshot for
// intervals below 128. One pending snapshot and one vote in flight are enough, because
// only the final interval of a session can follow the previous one closely. The RAM's one
// read port serves both register masters, and each read lands in its master's own copy.

module wkl_seq_history
  import wkl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               seq_history_clear,
    input  logic                               seq_history_enable,
    input  pattern_t                           regs_patterns_m1,
    input  tag_t                               misr_seq_tag,
    input  signature_t [   NUM_PARTITIONS-1:0] misr_seq_signature,
    output snapshot_t                          seq_cmp_snapshot,
    input  vote_t                              cmp_seq_vote,
    input  logic                               cmp_seq_busy,
    input  logic                               cmp_seq_vote_busy,
    input  logic                               regs_seq_hist_read,
    input  logic       [ HIST_INDEX_WIDTH-1:0] regs_seq_hist_index,
    input  master_e                            regs_seq_hist_master,
    output logic                               history_seq_drained,
    output logic       [VOTED_COUNT_WIDTH-1:0] history_seq_intervals_voted,
    output logic       [ HIST_COUNT_WIDTH-1:0] history_seq_count,
    output logic                               history_seq_unrecorded,
    output logic       [       HIST_DEPTH-1:0] history_seq_no_majority,
    output logic       [       HIST_WIDTH-1:0] history_seq_data,
    output logic       [       HIST_WIDTH-1:0] history_seq_data_tap
);

  localparam int unsigned IntervalShift = PATTERN_WIDTH - INTERVAL_WIDTH;

  // Snapshot capture
  logic snapshot_take;
  logic snapshot_final;
  logic snapshot_pending_q;
  logic snapshot_send;
  interval_t snapshot_interval_q;
  signature_t [NUM_CLUSTERS-1:0] snapshot_cluster_q;
  signature_t snapshot_shared_q;
  logic final_seen_q;

  assign snapshot_take = seq_history_enable && misr_seq_tag.valid && misr_seq_tag.compare &&
      misr_seq_tag.interval_end;
  assign snapshot_final = (misr_seq_tag.pattern == regs_patterns_m1);

  // The snapshot registers are written before the pending flag rises, so they need no reset
  always_ff @(posedge clk) begin
    if (snapshot_take) begin
      snapshot_interval_q <= misr_seq_tag.pattern[PATTERN_WIDTH-1:IntervalShift];
      snapshot_cluster_q  <= misr_seq_signature[NUM_CLUSTERS-1:0];
      snapshot_shared_q   <= misr_seq_signature[SHARED_PARTITION];
    end
  end

  // Hand-off to the comparator
  logic vote_inflight_q;
  signature_t vote_shared_q;

  assign snapshot_send = snapshot_pending_q && seq_history_enable && !cmp_seq_vote_busy &&
      !vote_inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_pending_q <= 1'b0;
    end else if (seq_history_clear || snapshot_take || snapshot_send) begin
      snapshot_pending_q <= !seq_history_clear && snapshot_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_seen_q <= 1'b0;
    end else if (seq_history_clear || (snapshot_take && snapshot_final)) begin
      final_seen_q <= !seq_history_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_inflight_q <= 1'b0;
    end else if (seq_history_clear || snapshot_send || cmp_seq_vote.valid) begin
      vote_inflight_q <= !seq_history_clear && snapshot_send;
    end
  end

  // The comparator only sees the cluster signatures, so the shared one waits here
  always_ff @(posedge clk) begin
    if (snapshot_send) begin
      vote_shared_q <= snapshot_shared_q;
    end
  end

  always_comb begin
    seq_cmp_snapshot                   = '0;
    seq_cmp_snapshot.valid             = snapshot_send;
    seq_cmp_snapshot.interval          = snapshot_interval_q;
    seq_cmp_snapshot.cluster_signature = snapshot_cluster_q;
  end

  assign history_seq_drained = final_seen_q && !snapshot_pending_q && !vote_inflight_q &&
      !cmp_seq_busy;

  // Vote results
  logic vote_recorded;
  logic [HIST_INDEX_WIDTH-1:0] vote_index;
  logic [HIST_WIDTH-1:0] vote_entry;
  logic [VOTED_COUNT_WIDTH-1:0] intervals_voted_q;
  logic [HIST_COUNT_WIDTH-1:0] history_count_q;
  logic history_unrecorded_q;
  logic [HIST_DEPTH-1:0] history_no_majority_q;

  assign vote_recorded = cmp_seq_vote.valid &&
      (cmp_seq_vote.interval[INTERVAL_WIDTH-1:HIST_INDEX_WIDTH] == '0);
  assign vote_index = cmp_seq_vote.interval[HIST_INDEX_WIDTH-1:0];
  assign vote_entry = {vote_shared_q, cmp_seq_vote.no_majority ? '0 : cmp_seq_vote.majority};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intervals_voted_q <= '0;
    end else if (seq_history_clear || cmp_seq_vote.valid) begin
      intervals_voted_q <= seq_history_clear ? '0 : intervals_voted_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_count_q <= '0;
    end else if (seq_history_clear || vote_recorded) begin
      history_count_q <= seq_history_clear ? '0 : history_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_unrecorded_q <= 1'b0;
    end else if (seq_history_clear || (cmp_seq_vote.valid && !vote_recorded)) begin
      history_unrecorded_q <= !seq_history_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_no_majority_q <= '0;
    end else if (seq_history_clear) begin
      history_no_majority_q <= '0;
    end else if (vote_recorded && cmp_seq_vote.no_majority) begin
      history_no_majority_q[vote_index] <= 1'b1;
    end
  end

  // History RAM
  logic [HIST_WIDTH-1:0] ram_read_data;
  logic read_written_q;
  logic read_pending_q;
  master_e read_master_q;
  logic [HIST_WIDTH-1:0] read_entry;
  logic [HIST_WIDTH-1:0] history_data_q;
  logic [HIST_WIDTH-1:0] history_data_tap_q;

  wkl_regfile_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(HIST_WIDTH)
  ) u_history_ram (
      .clk         (clk),
      .write_enable(vote_recorded),
      .write_addr  (vote_index),
      .write_data  (vote_entry),
      .read_enable (regs_seq_hist_read),
      .read_addr   (regs_seq_hist_index),
      .read_data   (ram_read_data)
  );

  // Entries are written in interval order, so an index at or above the count has not been
  // written in this session and reads as 0. A read that meets the write of its own entry
  // therefore returns 0, the entry as it was before the write, and never the RAM's old data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_written_q <= 1'b0;
      read_master_q  <= MASTER_APB;
    end else begin
      read_pending_q <= regs_seq_hist_read;
      if (regs_seq_hist_read) begin
        read_written_q <= ({1'b0, regs_seq_hist_index} < history_count_q);
        read_master_q  <= regs_seq_hist_master;
      end
    end
  end

  assign read_entry = read_written_q ? ram_read_data : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_data_q <= '0;
    end else if (read_pending_q && (read_master_q == MASTER_APB)) begin
      history_data_q <= read_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_data_tap_q <= '0;
    end else if (read_pending_q && (read_master_q == MASTER_TAP)) begin
      history_data_tap_q <= read_entry;
    end
  end

  // Status
  assign history_seq_intervals_voted = intervals_voted_q;
  assign history_seq_count = history_count_q;
  assign history_seq_unrecorded = history_unrecorded_q;
  assign history_seq_no_majority = history_no_majority_q;
  assign history_seq_data = history_data_q;
  assign history_seq_data_tap = history_data_tap_q;

  logic unused_tag;
  assign unused_tag = ^{misr_seq_tag.observe, misr_seq_tag.last_shift, misr_seq_tag.shift};

endmodule
