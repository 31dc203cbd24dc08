// Bound checker for wkl_report
module wkl_report_checker
  import wkl_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     event_done,
    input error_t                                   event_errors,
    input cluster_mask_t                            event_failed,
    input logic                                     seq_start_allowed,
    input logic                                     seq_mbist_start_allowed,
    input logic                                     event_memory,
    input logic                                     memory_clear,
    input logic                                     memory,
    input logic                                     irq_memory,
    input logic                                     event_image,
    input logic                                     image_clear,
    input logic                                     image,
    input logic                                     irq_image,
    input logic                                     seq_stored_start_allowed,
    input logic                                     report_seq_sched_stored,
    input logic                                     report_seq_sched_mbist,
    input logic                                     regs_seq_start,
    input logic                                     regs_seq_abort,
    input logic                                     sched_period_write,
    input error_t                                   error_clear,
    input logic                                     parity_rise,
    input cluster_mask_t                            fence_clear,
    input logic                                     report_seq_sched_start,
    input error_t                                   errors,
    input logic                                     done,
    input logic          [     NUM_ERROR_CLASSES:0] irq_enable,
    input cluster_mask_t                            fence,
    input logic          [                    31:0] sched_period,
    input logic                                     lbist_soc_irq,
    input logic          [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm,
    input logic          [        NUM_CLUSTERS-1:0] lbist_soc_fence,
    input logic                                     attempt_q,
    input logic                                     period_enabled_q,
    input logic          [                    31:0] count_q
);

  // Reference period count, restarted by a write and by every attempt
  logic [31:0] elapsed_q;
  logic elapsed_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= '0;
      elapsed_valid_q <= 1'b0;
    end else if (sched_period_write || attempt_q) begin
      elapsed_q <= 32'd1;
      elapsed_valid_q <= 1'b1;
    end else if (elapsed_q != '1) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // Scheduler
  attempt_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      attempt_q |-> elapsed_valid_q && period_enabled_q && elapsed_q == sched_period);

  attempt_not_missed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_enabled_q && elapsed_valid_q && elapsed_q == sched_period |-> attempt_q);

  count_matches_attempt_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_enabled_q |-> attempt_q == (count_q == 32'd1));

  sched_start_qualified_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_seq_sched_start |-> attempt_q &&
      (report_seq_sched_mbist ? seq_mbist_start_allowed :
       report_seq_sched_stored ? seq_stored_start_allowed : seq_start_allowed) &&
      !regs_seq_start && !regs_seq_abort);

  // An MBIST slot is never a stored-pattern slot
  sched_type_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(report_seq_sched_mbist && report_seq_sched_stored));

  // Outputs follow the registers
  irq_follows_status_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_soc_irq == (|(irq_enable & {done, errors}) || (irq_memory && memory) ||
                        (irq_image && image)));

  alarm_is_error_a :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_soc_alarm == {image, memory, errors});

  fence_is_register_a :
  assert property (@(posedge clk) disable iff (!rst_n) lbist_soc_fence == fence);

  // Sticky bits, one step at a time: a bit falls only on a clear and a set wins
  error_t errors_expected_q;
  logic memory_expected_q;
  logic image_expected_q;
  cluster_mask_t fence_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_expected_q <= '0;
      memory_expected_q <= 1'b0;
      image_expected_q  <= 1'b0;
      fence_expected_q  <= '0;
    end else begin
      memory_expected_q <= (memory && !memory_clear) || (event_done && event_memory);
      image_expected_q <= (image && !image_clear) || (event_done && event_image);
      errors_expected_q <= (errors & ~error_clear) | (event_done ? event_errors : '0) |
          (parity_rise ? error_t'(1 << ERROR_PARITY) : '0);
      fence_expected_q <= (fence & ~fence_clear) | (event_done ? event_failed : '0);
    end
  end

  errors_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) errors == errors_expected_q);

  parity_rise_sets_class_a :
  assert property (@(posedge clk) disable iff (!rst_n) parity_rise |=> errors[ERROR_PARITY]);

  memory_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) memory == memory_expected_q);

  image_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) image == image_expected_q);

  fence_sticky_a :
  assert property (@(posedge clk) disable iff (!rst_n) fence == fence_expected_q);

endmodule

bind wkl_report wkl_report_checker report_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .event_done              (seq_report_event.done),
    .event_errors            (seq_report_event.errors),
    .event_failed            (seq_report_event.failed_clusters),
    .seq_start_allowed       (seq_start_allowed),
    .seq_mbist_start_allowed (seq_mbist_start_allowed),
    .event_memory            (seq_report_memory),
    .memory_clear            (regs_report_memory_clear),
    .memory                  (report_regs_memory),
    .irq_memory              (report_regs_irq_memory),
    .event_image             (seq_report_image),
    .image_clear             (regs_report_image_clear),
    .image                   (report_regs_image),
    .irq_image               (report_regs_irq_image),
    .seq_stored_start_allowed(seq_stored_start_allowed),
    .report_seq_sched_stored (report_seq_sched_stored),
    .report_seq_sched_mbist  (report_seq_sched_mbist),
    .regs_seq_start          (regs_seq_start),
    .regs_seq_abort          (regs_seq_abort),
    .sched_period_write      (regs_report_write.sched_period_write),
    .error_clear             (regs_report_write.error_clear),
    .parity_rise             (regs_report_parity_rise),
    .fence_clear             (regs_report_write.fence_clear),
    .report_seq_sched_start  (report_seq_sched_start),
    .errors                  (report_regs_status.errors),
    .done                    (report_regs_status.done),
    .irq_enable              (report_regs_status.irq_enable),
    .fence                   (report_regs_status.fence),
    .sched_period            (report_regs_status.sched_period),
    .lbist_soc_irq           (lbist_soc_irq),
    .lbist_soc_alarm         (lbist_soc_alarm),
    .lbist_soc_fence         (lbist_soc_fence),
    .attempt_q               (attempt_q),
    .period_enabled_q        (period_enabled_q),
    .count_q                 (count_q)
);
