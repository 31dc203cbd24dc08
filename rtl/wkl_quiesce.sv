// Quiesce, wrapper cells and ordered functional reset
//
// We follow the sequencer's phase: request and acknowledge in QUIESCE, wrapper hold,
// isolation and macro write block from HOLD, and in RESTORE every partition reset at
// once when the clock controller returns to functional clocks, then released in order.
// RELEASE undoes the wrappers and isolation first and drops the request a cycle later.
// A compressed session with ISO_OFF keeps isolation off throughout. An MBIST session
// holds the wrappers, the macro write block and the PE clock force from HOLD to RELEASE,
// with no isolation and no functional reset, and drops all of them and the request on
// the edge that its RELEASE begins.
module wkl_quiesce
  import wkl_pkg::*;
#(
    parameter int unsigned ACC_OUT_WIDTH = 32,
    parameter int unsigned ACC_IN_WIDTH = 32,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_CONTROL_MASK = '0,
    parameter logic [ACC_OUT_WIDTH-1:0] ACC_OUT_SAFE_VALUE = '0,
    parameter logic [ACC_IN_WIDTH-1:0] ACC_IN_IDLE_VALUE = '0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  phase_e                            seq_phase,
    input  logic                              occ_functional,
    input  logic                              regs_quiesce_compressed,
    input  logic                              regs_quiesce_iso_off,
    input  logic                              seq_quiesce_mbist,
    input  logic                              seq_quiesce_release,
    output quiesce_seq_t                      quiesce_seq,
    output logic                              lbist_acc_quiesce_req,
    input  logic                              acc_lbist_quiesce_ack,
    input  logic         [ ACC_OUT_WIDTH-1:0] acc_wrap_out,
    output logic         [ ACC_OUT_WIDTH-1:0] wrap_soc_out,
    input  logic         [  ACC_IN_WIDTH-1:0] soc_wrap_in,
    output logic         [  ACC_IN_WIDTH-1:0] wrap_acc_in,
    output logic         [NUM_PARTITIONS-1:0] lbist_part_rst_n,
    output logic         [NUM_PARTITIONS-1:0] lbist_part_iso,
    output logic         [NUM_PARTITIONS-1:0] lbist_part_macro_wblock,
    output logic                              quiesce_occ_pe_force
);

  // occ_functional rises two cycles before the first functional pulse reaches the
  // partitions, so the shared reset is released on the edge that ends the eighth
  // functional clock cycle.
  localparam int unsigned OccClockLead = 2;
  localparam int unsigned SharedRelease = RESET_HOLD_CYCLES + OccClockLead;
  localparam int unsigned LastRelease = SharedRelease + RESET_STAGGER_CYCLES * NUM_CLUSTERS;
  localparam int unsigned RestoreCountWidth = $clog2(LastRelease + 1);

  typedef logic [RestoreCountWidth-1:0] restore_count_t;

  logic phase_quiesce;
  logic phase_held;
  logic phase_hold;
  logic phase_restore;
  logic phase_release;

  assign phase_quiesce = (seq_phase == PHASE_QUIESCE);
  assign phase_hold = (seq_phase == PHASE_HOLD);
  // The phases of an MBIST session after HOLD are the MBIST ones
  assign phase_held = (seq_phase inside {PHASE_HOLD, PHASE_SWITCH, PHASE_SEED, PHASE_SYNC,
                                         PHASE_FILL, PHASE_SHIFT, PHASE_CAPTURE, PHASE_CHECK,
                                         PHASE_RESTORE}) ||
      (seq_quiesce_mbist && !(seq_phase inside {PHASE_IDLE, PHASE_QUIESCE, PHASE_RELEASE}));
  assign phase_restore = (seq_phase == PHASE_RESTORE);
  assign phase_release = (seq_phase == PHASE_RELEASE);

  // Quiesce request
  // A new request is raised only while the acknowledge is low, so that a stale
  // acknowledge from the previous session is never taken for this one.
  logic request_q;
  logic request_next;
  logic wrapper_hold_q;

  assign request_next = phase_quiesce ? (request_q || !acc_lbist_quiesce_ack) :
      phase_held ? (request_q && !seq_quiesce_release) :
      phase_release ? (request_q && wrapper_hold_q) : 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else if (request_next != request_q) begin
      request_q <= request_next;
    end
  end

  assign lbist_acc_quiesce_req = request_q;

  // Wrapper cells and isolation
  logic wrapper_enable;
  logic hold_entry;
  logic [ACC_OUT_WIDTH-1:0] held_out_q;

  assign hold_entry = phase_hold && !wrapper_hold_q;
  assign wrapper_enable = hold_entry || (wrapper_hold_q && (!phase_held || seq_quiesce_release));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrapper_hold_q <= 1'b0;
    end else if (wrapper_enable) begin
      wrapper_hold_q <= hold_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_out_q <= '0;
    end else if (hold_entry) begin
      held_out_q <= (acc_wrap_out & ~ACC_OUT_CONTROL_MASK) |
          (ACC_OUT_SAFE_VALUE & ACC_OUT_CONTROL_MASK);
    end
  end

  assign wrap_soc_out = wrapper_hold_q ? held_out_q : acc_wrap_out;
  assign wrap_acc_in  = wrapper_hold_q ? ACC_IN_IDLE_VALUE : soc_wrap_in;

  // Isolation follows the wrappers. The configuration is locked for the session, so the
  // choice made at HOLD entry stands until the release.
  logic iso_off;
  logic iso_next;

  assign iso_off  = regs_quiesce_compressed && regs_quiesce_iso_off;
  assign iso_next = hold_entry && !iso_off && !seq_quiesce_mbist;

  // PE clock force of an MBIST session, engaged and dropped with the wrappers, so that no
  // idle PE's data-gating clock gate stops a register file under test
  logic pe_force_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_force_q <= 1'b0;
    end else if (wrapper_enable) begin
      pe_force_q <= hold_entry && seq_quiesce_mbist;
    end
  end

  assign quiesce_occ_pe_force = pe_force_q;

  // Ordered functional reset
  // The resets are asserted on the edge after occ_functional is first seen, which is
  // after scan enable has fallen and settled and one edge before the first functional
  // pulse. Asserting them on entry to RESTORE instead would let a scan-enable change
  // still in the clock controller's output stages reach a partition held in reset.
  // The macro write block ends with the same edge, because every flop that drives a
  // macro write is then held in reset.
  logic restore_counting;
  restore_count_t restore_count_q;
  partition_mask_t reset_release;
  partition_mask_t part_rst_n_q;
  logic wblock_q;
  logic wblock_next;
  logic wblock_enable;

  assign restore_counting = phase_restore && occ_functional;

  logic restore_count_enable;
  restore_count_t restore_count_next;

  assign restore_count_enable = !phase_restore ||
      (restore_counting && restore_count_q != restore_count_t'(LastRelease));
  assign restore_count_next = phase_restore ? restore_count_q + restore_count_t'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_count_q <= '0;
    end else if (restore_count_enable) begin
      restore_count_q <= restore_count_next;
    end
  end

  assign reset_release[SHARED_PARTITION] = (restore_count_q >= restore_count_t'(SharedRelease));

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster_release
    assign reset_release[cluster] = (restore_count_q >=
        restore_count_t'(SharedRelease + RESET_STAGGER_CYCLES * (cluster + 1)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_rst_n_q <= '1;
    end else begin
      part_rst_n_q <= restore_counting ? reset_release : '1;
    end
  end

  assign lbist_part_rst_n = part_rst_n_q;

  assign wblock_next = hold_entry ||
      (wblock_q && phase_held && !restore_counting && !seq_quiesce_release);
  assign wblock_enable = (wblock_next != wblock_q);

  // This flop carries keep too. Synthesis would otherwise merge it into one of the
  // copies below, whose flop would then drive the next-value logic as well as its port.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wblock_q <= 1'b0;
    end else if (wblock_enable) begin
      wblock_q <= wblock_next;
    end
  end

  // Isolation and write block copies
  // Every partition takes both levels from flops of its own, so that no level crosses the
  // die from one flop. The copies hold the same value and synthesis would merge them, so
  // every copy carries keep.
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_partition_copy
    logic iso_copy_q;
    logic wblock_copy_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        iso_copy_q <= 1'b0;
      end else if (wrapper_enable) begin
        iso_copy_q <= iso_next;
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wblock_copy_q <= 1'b0;
      end else if (wblock_enable) begin
        wblock_copy_q <= wblock_next;
      end
    end

    assign lbist_part_iso[partition] = iso_copy_q;
    assign lbist_part_macro_wblock[partition] = wblock_copy_q;
  end

  // Sequencer status
  logic acked_q;
  logic held_q;
  logic restored_q;
  logic released_q;
  logic ack_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q    <= 1'b0;
      held_q     <= 1'b0;
      restored_q <= 1'b0;
      released_q <= 1'b0;
    end else begin
      acked_q <= request_q && acc_lbist_quiesce_ack;
      held_q <= wrapper_hold_q && phase_held && !seq_quiesce_release;
      restored_q <= restore_counting && (restore_count_q == restore_count_t'(LastRelease)) &&
          (&part_rst_n_q);
      released_q <= phase_release && !request_q && !acc_lbist_quiesce_ack && !wrapper_hold_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_stale_q <= 1'b0;
    end else begin
      ack_stale_q <= !request_q && acc_lbist_quiesce_ack;
    end
  end

  always_comb begin
    quiesce_seq           = '0;
    quiesce_seq.acked     = acked_q;
    quiesce_seq.held      = held_q;
    quiesce_seq.restored  = restored_q;
    quiesce_seq.released  = released_q;
    quiesce_seq.ack_stale = ack_stale_q;
  end

endmodule
