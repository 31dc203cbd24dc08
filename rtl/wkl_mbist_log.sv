// Memory fail logger: tag delay, fail map, memory fail FIFO, drops and query answers
//
// Each class's tag goes down a delay line of the collar round trip, so it meets the fail
// bits of its own command in the input register. From there a fail of a READ sets its
// fail-map bit at once, and the lowest failing partition and position is pushed two stages
// later while the other fails of the cycle are counted as drops. The answers to the
// status queries go through the same counting stages into the repair and transient
// totals, and the unrepairable and kept answers are kept per partition for the outcome.

module wkl_mbist_log
  import wkl_pkg::*;
#(
    parameter int unsigned STAGES = MBIST_STAGES_DEFAULT
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           ctrl_log_clear,
    input  mbist_tag_t                                     ctrl_log_tag_cluster,
    input  mbist_tag_t                                     ctrl_log_tag_shared,
    input  position_mask_t  [          NUM_PARTITIONS-1:0] mem_lbist_fail,
    input  logic                                           regs_log_fifo_pop,
    output position_mask_t  [          NUM_PARTITIONS-1:0] log_fail_map,
    output logic                                           log_fail_any,
    output logic            [          NUM_PARTITIONS-1:0] log_fail_partitions,
    output mem_fail_entry_t                                log_fifo_head,
    output logic            [    MEM_FAIL_COUNT_WIDTH-1:0] log_fifo_count,
    output logic            [        DROP_COUNT_WIDTH-1:0] log_fifo_dropped,
    output logic            [          NUM_PARTITIONS-1:0] log_unrepairable,
    output logic            [          NUM_PARTITIONS-1:0] log_kept,
    output logic            [MBIST_REPAIR_COUNT_WIDTH-1:0] log_repairs,
    output logic            [MBIST_REPAIR_COUNT_WIDTH-1:0] log_transients,
    output logic                                           log_busy
);

  // Command on the port at edge T, fail bit in the input register at edge T + 2K + 5
  localparam int unsigned TagDelay = 2 * STAGES + MBIST_ROUND_TRIP;
  localparam int unsigned PositionCountWidth = $clog2(MBIST_POSITIONS + 1);
  localparam int unsigned TotalWidth = $clog2(NUM_PARTITIONS * MBIST_POSITIONS + 1);
  localparam int unsigned RepairWidth = MBIST_REPAIR_COUNT_WIDTH;

  typedef logic [PositionCountWidth-1:0] position_count_t;
  typedef logic [TotalWidth-1:0] total_t;

  // Answer kinds of the counting stages
  typedef struct packed {
    logic read;
    logic kept;
    logic released;
  } kind_t;

  // Tag delay lines
  // Only the read and query bits carry a reset. The other fields follow them down the
  // line and are read only where those bits are set.
  typedef struct packed {
    logic read;
    logic query;
  } tag_flags_t;

  tag_flags_t [TagDelay:0] flags_cluster_q;
  tag_flags_t [TagDelay:0] flags_shared_q;
  mbist_tag_t [TagDelay:0] fields_cluster_q;
  mbist_tag_t [TagDelay:0] fields_shared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_cluster_q <= '0;
      flags_shared_q  <= '0;
    end else begin
      flags_cluster_q <= {
        flags_cluster_q[TagDelay-1:0],
        tag_flags_t'({ctrl_log_tag_cluster.read, ctrl_log_tag_cluster.query})
      };
      flags_shared_q <= {
        flags_shared_q[TagDelay-1:0],
        tag_flags_t'({ctrl_log_tag_shared.read, ctrl_log_tag_shared.query})
      };
    end
  end

  always_ff @(posedge clk) begin
    fields_cluster_q <= {fields_cluster_q[TagDelay-1:0], ctrl_log_tag_cluster};
    fields_shared_q  <= {fields_shared_q[TagDelay-1:0], ctrl_log_tag_shared};
  end

  mbist_tag_t tag_cluster_s1;
  mbist_tag_t tag_shared_s1;

  always_comb begin
    tag_cluster_s1 = fields_cluster_q[TagDelay];
    tag_cluster_s1.read = flags_cluster_q[TagDelay].read;
    tag_cluster_s1.query = flags_cluster_q[TagDelay].query;
    tag_shared_s1 = fields_shared_q[TagDelay];
    tag_shared_s1.read = flags_shared_q[TagDelay].read;
    tag_shared_s1.query = flags_shared_q[TagDelay].query;
  end

  // Stage 1: fail input register
  position_mask_t [NUM_PARTITIONS-1:0] fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= '0;
    end else begin
      fail_q <= mem_lbist_fail;
    end
  end

  // Queries go to both classes on the same edge, so the cluster tag names them
  logic query_s1;
  logic [3:0] query_code_s1;
  logic query_unrepairable;
  logic query_kept;
  logic query_released;

  assign query_s1 = tag_cluster_s1.query;
  assign query_code_s1 = tag_cluster_s1.addr[3:0];
  assign query_unrepairable = query_s1 && (query_code_s1 == MEM_QUERY_UNREPAIRABLE);
  assign query_kept = query_s1 && (query_code_s1 >= MEM_QUERY_KEPT) &&
      (query_code_s1 < MEM_QUERY_RELEASED);
  assign query_released = query_s1 && (query_code_s1 >= MEM_QUERY_RELEASED) &&
      (query_code_s1 < MEM_QUERY_RELEASED + 4'(MBIST_MAX_SPARES));

  // Read fails and the vectors to count
  position_mask_t [NUM_PARTITIONS-1:0] read_fail;
  position_mask_t [NUM_PARTITIONS-1:0] count_vector;
  position_mask_t [NUM_PARTITIONS-1:0] unrepairable_q;
  logic [NUM_PARTITIONS-1:0] fail_partitions;
  logic [NUM_PARTITIONS-1:0] read_partitions;

  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_read_fail
    logic class_read;
    position_mask_t count_mask;

    if (partition == SHARED_PARTITION) begin : g_shared
      assign class_read = tag_shared_s1.read;
    end else begin : g_cluster
      assign class_read = tag_cluster_s1.read;
    end

    assign fail_partitions[partition] = (fail_q[partition] != '0);
    assign read_partitions[partition] = class_read && fail_partitions[partition];
    assign read_fail[partition] = class_read ? fail_q[partition] : '0;
    assign count_mask = (class_read || query_released) ? '1 :
        query_kept ? ~unrepairable_q[partition] : '0;
    assign count_vector[partition] = fail_q[partition] & count_mask;
  end

  // Fail map
  // The pass-2 decision and the outcome of an aborted session read sticky flags set with
  // the map, for the session and per partition, rather than ORs of the map bits. Each
  // equals its OR after every edge.
  position_mask_t [NUM_PARTITIONS-1:0] fail_map_q;
  logic [NUM_PARTITIONS-1:0] fail_map_partitions_q;
  logic fail_seen_q;
  logic read_any;

  assign read_any = (read_partitions != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_map_q <= '0;
      fail_map_partitions_q <= '0;
      fail_seen_q <= 1'b0;
    end else if (ctrl_log_clear || read_any) begin
      fail_map_q <= ctrl_log_clear ? '0 : (fail_map_q | read_fail);
      fail_map_partitions_q <= ctrl_log_clear ? '0 : (fail_map_partitions_q | read_partitions);
      fail_seen_q <= !ctrl_log_clear;
    end
  end

  // Unrepairable and kept answers
  // The KEPT counts need the UNREPAIRABLE answer of every collar, but the outcome needs
  // only one bit per partition of each answer.
  logic [NUM_PARTITIONS-1:0] unrepairable_partitions_q;
  logic [NUM_PARTITIONS-1:0] kept_partitions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrepairable_q <= '0;
      unrepairable_partitions_q <= '0;
    end else if (ctrl_log_clear || query_unrepairable) begin
      unrepairable_q <= ctrl_log_clear ? '0 : fail_q;
      unrepairable_partitions_q <= ctrl_log_clear ? '0 : fail_partitions;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_partitions_q <= '0;
    end else if (ctrl_log_clear || query_kept) begin
      kept_partitions_q <= ctrl_log_clear ? '0 : (kept_partitions_q | fail_partitions);
    end
  end

  // Stage 2: per partition, lowest failing position and count
  logic [NUM_PARTITIONS-1:0] any_s2;
  position_t [NUM_PARTITIONS-1:0] first_s2;
  position_count_t [NUM_PARTITIONS-1:0] count_s2;
  kind_t kind_s2;
  mbist_tag_t tag_s2;

  // Lowest set bit of 32 in groups of four, so no chain is longer than eight
  function automatic position_t lowest_position(input position_mask_t bits);
    logic [7:0] group_any;
    logic [1:0] group_low[8];
    logic [2:0] group_index;
    for (int group = 0; group < 8; group++) begin
      group_any[group] = (bits[4*group+:4] != '0);
      group_low[group] = bits[4*group] ? 2'd0 : bits[4*group+1] ? 2'd1 :
          bits[4*group+2] ? 2'd2 : 2'd3;
    end
    group_index = '0;
    for (int group = 7; group >= 0; group--) begin
      if (group_any[group]) begin
        group_index = 3'(group);
      end
    end
    return {group_index, group_low[group_index]};
  endfunction

  function automatic position_count_t popcount32(input position_mask_t bits);
    return position_count_t'(popcount16(bits[15:0])) + position_count_t'(popcount16(bits[31:16]));
  endfunction

  logic count_enable_s1;
  logic count_valid_s2;

  assign count_enable_s1 = read_any || query_kept || query_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s2 <= 1'b0;
      kind_s2 <= '0;
    end else begin
      count_valid_s2 <= count_enable_s1 && !ctrl_log_clear;
      kind_s2.read <= read_any;
      kind_s2.kept <= query_kept;
      kind_s2.released <= query_released;
    end
  end

  always_ff @(posedge clk) begin
    if (count_enable_s1) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        any_s2[partition]   <= read_partitions[partition];
        first_s2[partition] <= lowest_position(read_fail[partition]);
        count_s2[partition] <= popcount32(count_vector[partition]);
      end
      tag_s2 <= (read_partitions[NUM_CLUSTERS-1:0] != '0) ? tag_cluster_s1 : tag_shared_s1;
    end
  end

  // Stage 3: lowest partition, its entry and the total
  // The entry takes the tag of the shared class only when no cluster failed, which is
  // exactly when the shared partition is the lowest failing one.
  logic push_s3;
  mem_fail_entry_t entry_s3;
  total_t total_s3;
  kind_t kind_s3;
  logic count_valid_s3;
  mem_fail_entry_t entry_select;
  total_t total_sum;

  always_comb begin
    entry_select = '0;
    for (int partition = NUM_PARTITIONS - 1; partition >= 0; partition--) begin
      if (any_s2[partition]) begin
        entry_select.partition = partition_t'(partition);
        entry_select.position  = first_s2[partition];
      end
    end
    entry_select.pass2 = tag_s2.pass2;
    entry_select.background = tag_s2.background;
    entry_select.element = tag_s2.element;
    entry_select.operation = tag_s2.operation;
    entry_select.addr = tag_s2.addr;
  end

  // Adder tree over the 17 counts, four adders deep and then the shared partition's
  total_t level1[8];
  total_t level2[4];
  total_t level3[2];

  always_comb begin
    for (int index = 0; index < 8; index++) begin
      level1[index] = total_t'(count_s2[2*index]) + total_t'(count_s2[2*index+1]);
    end
    for (int index = 0; index < 4; index++) begin
      level2[index] = level1[2*index] + level1[2*index+1];
    end
    for (int index = 0; index < 2; index++) begin
      level3[index] = level2[2*index] + level2[2*index+1];
    end
    total_sum = level3[0] + level3[1] + total_t'(count_s2[SHARED_PARTITION]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_s3 <= 1'b0;
      kind_s3 <= '0;
    end else begin
      count_valid_s3 <= count_valid_s2 && !ctrl_log_clear;
      kind_s3 <= kind_s2;
    end
  end

  assign push_s3 = count_valid_s3 && kind_s3.read;

  always_ff @(posedge clk) begin
    if (count_valid_s2) begin
      entry_s3 <= entry_select;
      total_s3 <= total_sum;
    end
  end

  // Stage 4: memory fail FIFO, drops and answer totals
  logic fifo_full;
  logic fifo_empty;
  logic push_accept;
  mem_fail_entry_t fifo_head;

  wkl_fifo #(
      .DEPTH(MEM_FAIL_FIFO_DEPTH),
      .WIDTH($bits(mem_fail_entry_t))
  ) u_fail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctrl_log_clear),
      .push     (push_s3),
      .push_data(entry_s3),
      .full     (fifo_full),
      .pop      (regs_log_fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .count    (log_fifo_count)
  );

  // The FIFO takes a push when full only together with a pop, as wkl_fifo decides it.
  // The clear is left out, because both users below give it priority and the start
  // pulse behind it arrives late in the cycle.
  assign push_accept = push_s3 && (!fifo_full || regs_log_fifo_pop);

  // The head is shown through a flop that follows the FIFO's count, so that the status
  // read path starts at flops and not at a compare of the count. It is low exactly when
  // the FIFO is empty.
  logic fifo_filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_filled_q <= 1'b0;
    end else begin
      fifo_filled_q <= !ctrl_log_clear && (push_accept ||
          (log_fifo_count > MEM_FAIL_COUNT_WIDTH'(1)) ||
          ((log_fifo_count == MEM_FAIL_COUNT_WIDTH'(1)) && !regs_log_fifo_pop));
    end
  end

  total_t drop_increment_q;
  logic [DROP_COUNT_WIDTH:0] dropped_sum;
  logic [DROP_COUNT_WIDTH-1:0] dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_increment_q <= '0;
    end else begin
      drop_increment_q <= (ctrl_log_clear || !push_s3) ? '0 : total_s3 - total_t'(push_accept);
    end
  end

  assign dropped_sum = {1'b0, dropped_q} + (DROP_COUNT_WIDTH + 1)'(drop_increment_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (ctrl_log_clear || (drop_increment_q != '0)) begin
      dropped_q <= ctrl_log_clear ? '0 :
          dropped_sum[DROP_COUNT_WIDTH] ? '1 : dropped_sum[DROP_COUNT_WIDTH-1:0];
    end
  end

  logic [RepairWidth-1:0] repairs_q;
  logic [RepairWidth-1:0] transients_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repairs_q <= '0;
    end else if (ctrl_log_clear || (count_valid_s3 && kind_s3.kept)) begin
      repairs_q <= ctrl_log_clear ? '0 : repairs_q + RepairWidth'(total_s3);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transients_q <= '0;
    end else if (ctrl_log_clear || (count_valid_s3 && kind_s3.released)) begin
      transients_q <= ctrl_log_clear ? '0 : transients_q + RepairWidth'(total_s3);
    end
  end

  // The flags of the stage 2 tag have done their work by then, and only the checker
  // compares the FIFO's own empty flag with the filled flag
  logic unused_flags;
  assign unused_flags = ^{tag_s2.read, tag_s2.query, fifo_empty};

  // Outputs
  assign log_fail_map = fail_map_q;
  assign log_fail_any = fail_seen_q;
  assign log_fail_partitions = fail_map_partitions_q;
  assign log_fifo_head = fifo_filled_q ? fifo_head : '0;
  assign log_fifo_dropped = dropped_q;
  assign log_unrepairable = unrepairable_partitions_q;
  assign log_kept = kept_partitions_q;
  assign log_repairs = repairs_q;
  assign log_transients = transients_q;
  assign log_busy = count_valid_s2 || count_valid_s3 || (drop_increment_q != '0);

endmodule
