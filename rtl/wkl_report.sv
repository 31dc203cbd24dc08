// Safety reporting, counters and the session scheduler
//
// Session events from the sequencer set the sticky error classes, the done flag and the
// fence mask, and software clears them through the register file. A parity error that
// appears sets its class at once, in any phase. The scheduler counts SCHED_PERIOD cycles
// and attempts a start at the end of each period, and an attempt that is not accepted is
// counted as a skip. MBIST_SCHED and STORED_SCHED pick the session type of each
// scheduler slot.

module wkl_report
  import wkl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  session_event_t                            seq_report_event,
    input  logic                                      seq_report_memory,
    input  logic                                      seq_report_image,
    input  logic                                      seq_report_mbist_start,
    input  logic                                      seq_start_allowed,
    input  logic                                      seq_mbist_start_allowed,
    input  logic                                      seq_stored_start_allowed,
    input  logic                                      regs_seq_start,
    input  logic                                      regs_seq_abort,
    input  report_write_t                             regs_report_write,
    input  logic                                      regs_report_memory_clear,
    input  logic                                      regs_report_irq_memory,
    input  logic           [                     2:0] regs_report_mbist_counter_clear,
    input  logic                                      regs_report_mbist_sched_write,
    input  logic           [   MBIST_SCHED_WIDTH-1:0] regs_report_mbist_sched,
    input  logic                                      regs_report_parity_rise,
    input  logic                                      regs_report_image_clear,
    input  logic                                      regs_report_irq_image,
    input  logic                                      regs_report_stored_sched_write,
    input  logic           [  STORED_SCHED_WIDTH-1:0] regs_report_stored_sched,
    input  mbist_count_t                              mbist_report_count,
    output logic                                      report_regs_sched_allowed,
    output logic                                      report_seq_sched_start,
    output logic                                      report_seq_sched_mbist,
    output logic                                      report_seq_sched_stored,
    output report_status_t                            report_regs_status,
    output logic                                      report_regs_memory,
    output logic                                      report_regs_irq_memory,
    output logic           [   MBIST_SCHED_WIDTH-1:0] report_regs_mbist_sched,
    output logic           [       COUNTER_WIDTH-1:0] report_regs_count_mbist,
    output logic           [       COUNTER_WIDTH-1:0] report_regs_count_repair,
    output logic           [       COUNTER_WIDTH-1:0] report_regs_count_transient,
    output logic                                      report_regs_image,
    output logic                                      report_regs_irq_image,
    output logic           [  STORED_SCHED_WIDTH-1:0] report_regs_stored_sched,
    output logic                                      lbist_soc_irq,
    output logic           [STORED_ERROR_CLASSES-1:0] lbist_soc_alarm,
    output logic           [        NUM_CLUSTERS-1:0] lbist_soc_fence
);

  localparam int unsigned NumCounters = 7;
  localparam int unsigned CounterRun = 0;
  localparam int unsigned CounterFail = 1;
  localparam int unsigned CounterAbort = 2;
  localparam int unsigned CounterSkip = 3;
  localparam int unsigned CounterMbist = 4;
  localparam int unsigned CounterRepair = 5;
  localparam int unsigned CounterTransient = 6;
  localparam int unsigned PeriodWidth = 32;

  typedef logic [PeriodWidth-1:0] period_t;

  logic session_done;

  assign session_done = seq_report_event.done;

  // Error classes, done flag and fence
  // A set and a clear in the same cycle leave the bit set.
  error_t errors_set;
  error_t errors_q;
  error_t errors_next;
  logic done_q;
  logic done_next;
  cluster_mask_t fence_q;
  cluster_mask_t fence_next;
  logic [NUM_ERROR_CLASSES:0] irq_enable_q;
  logic [NUM_ERROR_CLASSES:0] irq_enable_next;
  logic irq_q;
  logic memory_q;
  logic memory_next;
  logic irq_memory_q;
  logic irq_memory_next;
  logic image_q;
  logic image_next;
  logic irq_image_q;
  logic irq_image_next;

  always_comb begin
    errors_set = session_done ? seq_report_event.errors : '0;
    errors_set[ERROR_PARITY] = errors_set[ERROR_PARITY] || regs_report_parity_rise;
  end

  assign errors_next = (errors_q & ~regs_report_write.error_clear) | errors_set;
  assign done_next = (done_q && !regs_report_write.done_clear) || session_done;
  assign fence_next = (fence_q & ~regs_report_write.fence_clear) |
      (session_done ? seq_report_event.failed_clusters : '0);
  assign irq_enable_next = regs_report_write.irq_enable_write ? regs_report_write.irq_enable :
      irq_enable_q;

  // ERROR.MEMORY and IRQ_ENABLE.MEMORY sit beside the four classes of the LBIST session
  assign memory_next = (memory_q && !regs_report_memory_clear) ||
      (session_done && seq_report_memory);
  assign irq_memory_next = regs_report_write.irq_enable_write ? regs_report_irq_memory :
      irq_memory_q;

  // ERROR.IMAGE and IRQ_ENABLE.IMAGE the same way, for stored-pattern sessions
  assign image_next = (image_q && !regs_report_image_clear) || (session_done && seq_report_image);
  assign irq_image_next = regs_report_write.irq_enable_write ? regs_report_irq_image : irq_image_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_q <= '0;
      memory_q <= 1'b0;
      image_q  <= 1'b0;
      done_q   <= 1'b0;
      fence_q  <= '0;
    end else begin
      errors_q <= errors_next;
      memory_q <= memory_next;
      image_q  <= image_next;
      done_q   <= done_next;
      fence_q  <= fence_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
      irq_memory_q <= 1'b0;
      irq_image_q  <= 1'b0;
    end else if (regs_report_write.irq_enable_write) begin
      irq_enable_q <= regs_report_write.irq_enable;
      irq_memory_q <= regs_report_irq_memory;
      irq_image_q  <= regs_report_irq_image;
    end
  end

  // Interrupt and alarms
  // The interrupt flop takes the next values of its sources, so it follows ERROR,
  // IRQ_STATUS and IRQ_ENABLE with no extra cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (|(irq_enable_next &{done_next, errors_next})) || (irq_memory_next && memory_next) ||
          (irq_image_next && image_next);
    end
  end

  assign lbist_soc_irq   = irq_q;
  assign lbist_soc_alarm = {image_q, memory_q, errors_q};
  assign lbist_soc_fence = fence_q;

  // Scheduler
  // A write of P in access cycle w gives attempts in cycles w + P, w + 2P and so on.
  // count_q runs from P down to 1 and attempt_q is high exactly when it reads 1. We
  // register the compare against 2 instead of decoding 1 after the decrement, so the
  // zero detect and the 32-bit decrement sit in different cycles. An attempt that falls
  // in the cycle of the write still belongs to the old period.
  period_t period_q;
  logic period_enabled_q;
  logic period_is_one_q;
  period_t count_q;
  period_t count_next;
  logic attempt_q;
  logic attempt_next;
  logic sched_skip;
  period_t period_written;

  assign period_written = regs_report_write.sched_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q         <= '0;
      period_enabled_q <= 1'b0;
      period_is_one_q  <= 1'b0;
    end else if (regs_report_write.sched_period_write) begin
      period_q         <= period_written;
      period_enabled_q <= (period_written != '0);
      period_is_one_q  <= (period_written == PeriodWidth'(1));
    end
  end

  assign count_next = regs_report_write.sched_period_write ? period_written :
      attempt_q ? period_q : count_q - 1'b1;
  assign attempt_next = regs_report_write.sched_period_write ?
      (period_written == PeriodWidth'(1)) : attempt_q ? period_is_one_q :
      (count_q == PeriodWidth'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      attempt_q <= 1'b0;
    end else if (regs_report_write.sched_period_write || period_enabled_q) begin
      count_q   <= count_next;
      attempt_q <= attempt_next;
    end
  end

  // An APB or TAP start or abort in the same cycle takes precedence. The register file
  // locks on the attempt before that precedence, which keeps its lock off the path from
  // its own decode, and the two differ only in a cycle that serves a CTRL write.
  // The start permissions arrive late from the sequencer, so each one meets a select
  // decoded from flops in a single AND-OR level.
  logic attempt_mbist;
  logic attempt_stored;
  logic attempt_lbist;

  assign attempt_mbist = attempt_q && report_seq_sched_mbist;
  assign attempt_stored = attempt_q && report_seq_sched_stored;
  assign attempt_lbist = attempt_q && !report_seq_sched_mbist && !report_seq_sched_stored;
  assign report_regs_sched_allowed = (attempt_mbist && seq_mbist_start_allowed) ||
      (attempt_stored && seq_stored_start_allowed) || (attempt_lbist && seq_start_allowed);
  assign report_seq_sched_start = report_regs_sched_allowed && !regs_seq_start && !regs_seq_abort;
  assign sched_skip = attempt_q && !report_seq_sched_start;

  // Session type of the scheduler's slots
  // Each count holds the slots still to go before the next slot of its type, so slot k
  // is an MBIST slot when k is a multiple of MBIST_SCHED.EVERY, and a stored-pattern
  // session falls due when k is a multiple of STORED_SCHED.EVERY. A due stored-pattern
  // session takes the next slot that is not an MBIST slot. A slot is used by an accepted
  // start, and by a stored-pattern attempt that only the stored-pattern rules refuse, so
  // that a memory that never answers holds back stored-pattern sessions alone. A write
  // to either register restarts both counts, also in the cycle of a used slot.
  logic [MBIST_SCHED_WIDTH-1:0] mbist_every_q;
  logic [MBIST_SCHED_WIDTH-1:0] sched_left_q;
  logic [STORED_SCHED_WIDTH-1:0] stored_every_q;
  logic [STORED_SCHED_WIDTH-1:0] stored_left_q;
  logic stored_due_q;
  logic stored_due_now;
  logic sched_write;
  logic slot_used;
  logic stored_refused_alone;

  assign sched_write = regs_report_mbist_sched_write || regs_report_stored_sched_write;
  assign report_seq_sched_mbist = (mbist_every_q != '0) && (sched_left_q == MBIST_SCHED_WIDTH'(1));
  assign stored_due_now = stored_due_q ||
      ((stored_every_q != '0) && (stored_left_q == STORED_SCHED_WIDTH'(1)));
  assign report_seq_sched_stored = !report_seq_sched_mbist && stored_due_now;
  assign stored_refused_alone = attempt_q && report_seq_sched_stored && seq_start_allowed &&
      !seq_stored_start_allowed && !regs_seq_start && !regs_seq_abort;
  assign slot_used = report_seq_sched_start || stored_refused_alone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_every_q  <= '0;
      stored_every_q <= '0;
    end else begin
      if (regs_report_mbist_sched_write) begin
        mbist_every_q <= regs_report_mbist_sched;
      end
      if (regs_report_stored_sched_write) begin
        stored_every_q <= regs_report_stored_sched;
      end
    end
  end

  logic [ MBIST_SCHED_WIDTH-1:0] mbist_every_next;
  logic [STORED_SCHED_WIDTH-1:0] stored_every_next;

  assign mbist_every_next = regs_report_mbist_sched_write ? regs_report_mbist_sched : mbist_every_q;
  assign stored_every_next = regs_report_stored_sched_write ? regs_report_stored_sched :
      stored_every_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_left_q  <= '0;
      stored_left_q <= '0;
      stored_due_q  <= 1'b0;
    end else if (sched_write || slot_used) begin
      if (sched_write) begin
        sched_left_q  <= mbist_every_next;
        stored_left_q <= stored_every_next;
        stored_due_q  <= 1'b0;
      end else begin
        sched_left_q <= report_seq_sched_mbist ? mbist_every_q : sched_left_q - 1'b1;
        stored_left_q <= (stored_left_q == STORED_SCHED_WIDTH'(1)) ? stored_every_q :
            stored_left_q - 1'b1;
        stored_due_q <= stored_due_now && !report_seq_sched_stored;
      end
    end
  end

  // Counters
  // A clear in the same cycle as an increment clears. The repair and transient counters
  // step by the counts that the controller posts as RELEASE begins.
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0] counter_increment;
  logic [NumCounters-1:0][COUNTER_WIDTH-1:0] counter_step;
  logic [NumCounters-1:0][COUNTER_WIDTH-1:0] counter_q;

  assign counter_clear = {regs_report_mbist_counter_clear, regs_report_write.counter_clear};

  assign counter_increment[CounterRun] = seq_report_event.start;
  assign counter_increment[CounterFail] = session_done && (seq_report_event.result == RESULT_FAIL);
  assign counter_increment[CounterAbort] = session_done &&
      (seq_report_event.result == RESULT_ABORTED);
  assign counter_increment[CounterSkip] = sched_skip;
  assign counter_increment[CounterMbist] = seq_report_mbist_start;
  assign counter_increment[CounterRepair] = mbist_report_count.valid;
  assign counter_increment[CounterTransient] = mbist_report_count.valid;

  always_comb begin
    for (int counter = 0; counter < NumCounters; counter++) begin
      counter_step[counter] = COUNTER_WIDTH'(1);
    end
    counter_step[CounterRepair] = COUNTER_WIDTH'(mbist_report_count.repairs);
    counter_step[CounterTransient] = COUNTER_WIDTH'(mbist_report_count.transients);
  end

  for (genvar counter = 0; counter < NumCounters; counter++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[counter] <= '0;
      end else if (counter_clear[counter] || counter_increment[counter]) begin
        counter_q[counter] <= counter_clear[counter] ? '0 :
            counter_q[counter] + counter_step[counter];
      end
    end
  end

  // Status
  assign report_regs_memory = memory_q;
  assign report_regs_irq_memory = irq_memory_q;
  assign report_regs_mbist_sched = mbist_every_q;
  assign report_regs_stored_sched = stored_every_q;
  assign report_regs_image = image_q;
  assign report_regs_irq_image = irq_image_q;
  assign report_regs_count_mbist = counter_q[CounterMbist];
  assign report_regs_count_repair = counter_q[CounterRepair];
  assign report_regs_count_transient = counter_q[CounterTransient];

  always_comb begin
    report_regs_status.errors       = errors_q;
    report_regs_status.done         = done_q;
    report_regs_status.irq_enable   = irq_enable_q;
    report_regs_status.fence        = fence_q;
    report_regs_status.sched_period = period_q;
    report_regs_status.count_run    = counter_q[CounterRun];
    report_regs_status.count_fail   = counter_q[CounterFail];
    report_regs_status.count_abort  = counter_q[CounterAbort];
    report_regs_status.count_skip   = counter_q[CounterSkip];
  end

endmodule
