// Bound checker for wkl_mbist
module wkl_mbist_checker
  import wkl_pkg::*;
#(
    parameter int unsigned MBIST_STAGES = MBIST_STAGES_DEFAULT
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         repair_enable,
    input position_mask_t                               positions_cluster,
    input position_mask_t                               positions_shared,
    input position_mask_t [         NUM_PARTITIONS-1:0] fail_map,
    input logic                                         pass2,
    input logic                                         session_valid,
    input logic                                         cluster_issue,
    input logic                                         shared_issue,
    input logic                                         cluster_tag_read,
    input logic                                         cluster_tag_query,
    input logic                                         shared_tag_read,
    input logic                                         shared_tag_query,
    input seq_mbist_t                                   seq_mbist,
    input logic                                         done,
    input mbist_result_e                                result,
    input logic                                         start,
    input logic                                         abort_send,
    input logic                                         aborted_q,
    input logic                                         active_q,
    input logic           [                        2:0] schedule_q,
    input logic           [$clog2(MBIST_QUERIES+1)-1:0] query_q,
    input logic                                         cluster_running,
    input logic                                         cluster_pausing,
    input logic                                         shared_running,
    input logic                                         shared_pausing,
    input position_mask_t [         NUM_PARTITIONS-1:0] lbist_mem_active,
    input mem_cmd_t       [         NUM_PARTITIONS-1:0] lbist_mem_cmd,
    input position_mask_t [         NUM_PARTITIONS-1:0] fail_q,
    input logic                                         read_any,
    input logic           [         NUM_PARTITIONS-1:0] read_partitions,
    input logic                                         push_s3,
    input partition_t                                   entry_partition,
    input position_t                                    entry_position,
    input logic                                         push_accept,
    input logic                                         fifo_empty,
    input logic                                         fifo_filled,
    input logic                                         log_clear
);

  localparam int unsigned K = MBIST_STAGES;
  localparam int unsigned RoundTrip = 2 * K + MBIST_ROUND_TRIP;
  localparam logic [2:0] ScheduleIdle = 3'd0;
  localparam logic [2:0] ScheduleCollect = 3'd3;
  localparam logic [2:0] ScheduleCommit = 3'd4;

  // One operation per cycle per class
  for (genvar cluster = 1; cluster < NUM_CLUSTERS; cluster++) begin : g_copy
    cluster_copies_equal_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lbist_mem_cmd[cluster] == lbist_mem_cmd[0] &&
        lbist_mem_active[cluster] == lbist_mem_active[0]);
  end

  // A session command never displaces a march operation of either class
  session_meets_no_operation_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(session_valid && (cluster_issue || shared_issue)));

  // A running walk that is not pausing sends a READ or WRITE on the next edge, so the
  // stream has no gap between operations, addresses, elements or backgrounds
  cluster_no_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_running && !cluster_pausing && !abort_send |=>
      lbist_mem_cmd[0].valid && (lbist_mem_cmd[0].op inside {MEM_OP_READ, MEM_OP_WRITE}));

  shared_no_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      shared_running && !shared_pausing && !abort_send |=>
      lbist_mem_cmd[SHARED_PARTITION].valid &&
      (lbist_mem_cmd[SHARED_PARTITION].op inside {MEM_OP_READ, MEM_OP_WRITE}));

  // MBIST-active level: the class mask or 0, changing only with START and its fall
  active_levels_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_mem_active[0] == (active_q ? positions_cluster : '0) &&
      lbist_mem_active[SHARED_PARTITION] == (active_q ? positions_shared : '0));

  active_rises_with_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(active_q) |-> $past(start));

  active_low_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) schedule_q == ScheduleIdle |-> !active_q);

  // Commands only while active, and the first command of a session is START
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition
    command_while_active_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lbist_mem_cmd[partition].valid |-> active_q);

    start_first_a :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        active_q
    ) |-> lbist_mem_cmd[partition].valid &&
        lbist_mem_cmd[partition].op inside {MEM_OP_START, MEM_OP_START_FRESH});
  end

  // COMMIT only after all nine queries, with repair on, no discard, and either a second
  // pass or a first pass without a fail
  logic commit_out;
  logic final_out;
  logic last_query_out;

  assign commit_out = lbist_mem_cmd[0].valid && (lbist_mem_cmd[0].op == MEM_OP_COMMIT);
  assign final_out = lbist_mem_cmd[0].valid &&
      (lbist_mem_cmd[0].op inside {MEM_OP_COMMIT, MEM_OP_DISCARD});
  assign last_query_out = lbist_mem_cmd[0].valid && (lbist_mem_cmd[0].op == MEM_OP_QUERY) &&
      (lbist_mem_cmd[0].addr[3:0] == 4'(MBIST_QUERIES - 1));

  commit_after_clean_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_out |-> repair_enable && !aborted_q && (pass2 || fail_map == '0) &&
      $past(
      last_query_out
  ) && lbist_mem_cmd[SHARED_PARTITION] == lbist_mem_cmd[0]);

  // The active levels stay up until every command in flight has reached its collar
  final_active_fall_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_out |-> active_q [* 2 * K + 5] ##1 !active_q);

  // Each fail sample meets the tag of the command that left a round trip before. The
  // command kinds go down a line of their own, which a core reset empties like the tag
  // lines.
  typedef struct packed {
    logic cluster_read;
    logic shared_read;
    logic query;
  } sent_t;

  sent_t sent;
  sent_t [RoundTrip-1:0] sent_q;

  always_comb begin
    sent.cluster_read = lbist_mem_cmd[0].valid && (lbist_mem_cmd[0].op == MEM_OP_READ);
    sent.shared_read = lbist_mem_cmd[SHARED_PARTITION].valid &&
        (lbist_mem_cmd[SHARED_PARTITION].op == MEM_OP_READ);
    sent.query = lbist_mem_cmd[0].valid && (lbist_mem_cmd[0].op == MEM_OP_QUERY);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[RoundTrip-2:0], sent};
    end
  end

  tag_round_trip_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cluster_tag_read == sent_q[RoundTrip-1].cluster_read &&
      shared_tag_read == sent_q[RoundTrip-1].shared_read &&
      cluster_tag_query == sent_q[RoundTrip-1].query && shared_tag_query == cluster_tag_query);

  // Nothing follows COMMIT or DISCARD
  after_commit_silent_a :
  assert property (@(posedge clk) disable iff (!rst_n) schedule_q == ScheduleCommit && $past(
      schedule_q == ScheduleCommit
  ) |-> !lbist_mem_cmd[0].valid && !lbist_mem_cmd[SHARED_PARTITION].valid);

  // Abort drain: an operation may still leave on A + 1, DISCARD leaves on A + 2, the
  // active levels fall on A + 2K + 7 and RELEASE begins on A + 3K + 16. Values are
  // sampled one edge after the edge that sets them.
  logic discard_in_time;

  assign discard_in_time = seq_mbist.discard && (schedule_q != ScheduleIdle) &&
      (schedule_q != ScheduleCommit) && !((schedule_q == ScheduleCollect) && (query_q >= 8));

  abort_discard_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_in_time |-> ##3 lbist_mem_cmd[0].valid && lbist_mem_cmd[0].op == MEM_OP_DISCARD &&
      lbist_mem_cmd[SHARED_PARTITION] == lbist_mem_cmd[0]);

  abort_silent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_in_time |-> ##4 (!lbist_mem_cmd[0].valid && !lbist_mem_cmd[SHARED_PARTITION].valid)
      [* 3 * K + 13]);

  abort_active_fall_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_in_time |-> ##(2 * K + 7) active_q ##1 !active_q);

  abort_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard_in_time |-> ##(3 * K + 16) done &&
      result == MBIST_RESULT_ABORTED);

  // The aborted flag follows a discard of this session and nothing else, from reset on
  logic discard_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_seen_q <= 1'b0;
    end else if (start || abort_send) begin
      discard_seen_q <= abort_send;
    end
  end

  aborted_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_q == discard_seen_q);

  done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  // FIFO push rules: a push comes two cycles after a sample with a READ fail and carries
  // the lowest failing partition and position of that sample, and nothing is pushed
  // without one
  partition_t lowest_partition;
  position_t  lowest_position;

  always_comb begin
    lowest_partition = '0;
    lowest_position  = '0;
    for (int partition = NUM_PARTITIONS - 1; partition >= 0; partition--) begin
      if (read_partitions[partition]) begin
        lowest_partition = partition_t'(partition);
        lowest_position  = '0;
        for (int position = MBIST_POSITIONS - 1; position >= 0; position--) begin
          if (fail_q[partition][position]) begin
            lowest_position = position_t'(position);
          end
        end
      end
    end
  end

  push_follows_fail_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_any && !log_clear |-> ##2 push_s3 && entry_partition == $past(
      lowest_partition, 2
  ) && entry_position == $past(
      lowest_position, 2
  ));

  push_needs_fail_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_s3 |-> $past(read_any, 2));

  fifo_filled_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_filled == !fifo_empty);

  push_accept_needs_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> push_s3);

  controls_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_mbist, start, abort_send, active_q, schedule_q}
  ));

endmodule

bind wkl_mbist wkl_mbist_checker #(
    .MBIST_STAGES(MBIST_STAGES)
) mbist_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .repair_enable    (regs_mbist_cfg.repair_enable),
    .positions_cluster(regs_mbist_cfg.positions_cluster),
    .positions_shared (regs_mbist_cfg.positions_shared),
    .fail_map         (fail_map),
    .pass2            (pass2_q),
    .session_valid    (session_cmd.valid),
    .cluster_issue    (march_cmd[0].valid),
    .shared_issue     (march_cmd[1].valid),
    .cluster_tag_read (u_log.tag_cluster_s1.read),
    .cluster_tag_query(u_log.tag_cluster_s1.query),
    .shared_tag_read  (u_log.tag_shared_s1.read),
    .shared_tag_query (u_log.tag_shared_s1.query),
    .seq_mbist        (seq_mbist),
    .done             (mbist_seq.done),
    .result           (mbist_seq.result),
    .start            (start),
    .abort_send       (abort_send),
    .aborted_q        (aborted_q),
    .active_q         (active_q),
    .schedule_q       (schedule_q),
    .query_q          (query_q),
    .cluster_running  (march_running[0]),
    .cluster_pausing  (march_pausing[0]),
    .shared_running   (march_running[1]),
    .shared_pausing   (march_pausing[1]),
    .lbist_mem_active (lbist_mem_active),
    .lbist_mem_cmd    (lbist_mem_cmd),
    .fail_q           (u_log.fail_q),
    .read_any         (u_log.read_any),
    .read_partitions  (u_log.read_partitions),
    .push_s3          (u_log.push_s3),
    .entry_partition  (u_log.entry_s3.partition),
    .entry_position   (u_log.entry_s3.position),
    .push_accept      (u_log.push_accept),
    .fifo_empty       (u_log.fifo_empty),
    .fifo_filled      (u_log.fifo_filled_q),
    .log_clear        (u_log.ctrl_log_clear)
);
