// Golden signature check of the sequencer
//
// In CHECK we wait for the history to drain and then compare one partition's MISR with
// its golden signature per cycle, clusters first and the shared partition last, in two
// stages so that the MISR select and the 32-bit compare sit in separate cycles. A
// compressed session, or one with the golden check off, skips the compares, and the
// failures are cleared by the next start. A stored-pattern session also waits for the
// trailer, compares with the trailer's goldens, and skips the compares when the image
// CRC did not match.

module wkl_seq_check
  import wkl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                seq_check_clear,
    input  logic                                seq_check_active,
    input  logic                                regs_compressed,
    input  logic                                regs_golden_enable,
    input  cluster_mask_t                       regs_compare_enable,
    input  signature_t                          regs_golden_cluster,
    input  signature_t                          regs_golden_shared,
    input  logic                                seq_check_stored,
    input  logic                                fetch_check_trailer_done,
    input  logic                                fetch_check_trailer_ok,
    input  image_goldens_t                      fetch_check_goldens,
    input  logic                                history_check_drained,
    input  signature_t     [NUM_PARTITIONS-1:0] misr_check_signature,
    output logic                                check_seq_complete,
    output cluster_mask_t                       check_seq_failed,
    output logic                                check_seq_shared_mismatch,
    output logic                                check_seq_trailer_failed
);

  localparam int unsigned CheckIndexWidth = $clog2(NUM_PARTITIONS);
  localparam logic [CheckIndexWidth-1:0] LastCheckIndex = CheckIndexWidth'(SHARED_PARTITION);

  typedef enum logic [1:0] {
    CHECK_DRAIN,
    CHECK_GOLDEN,
    CHECK_FINISH
  } check_state_e;

  check_state_e check_state_q;
  logic [CheckIndexWidth-1:0] check_index_q;
  logic check_valid_q;
  logic check_enabled_q;
  logic [CheckIndexWidth-1:0] check_stage_index_q;
  signature_t check_signature_q;
  signature_t check_golden_q;
  logic check_issue;
  cluster_mask_t golden_failed_q;
  logic shared_mismatch_q;
  logic trailer_ready;
  logic golden_trusted;
  signature_t golden_cluster;
  signature_t golden_shared;

  // The fetch unit holds the trailer's verdict and goldens until the next start
  assign trailer_ready = !seq_check_stored || fetch_check_trailer_done;
  assign golden_trusted = !seq_check_stored || fetch_check_trailer_ok;
  assign golden_cluster = seq_check_stored ? fetch_check_goldens.golden_cluster :
      regs_golden_cluster;
  assign golden_shared = seq_check_stored ? fetch_check_goldens.golden_shared : regs_golden_shared;

  assign check_issue = seq_check_active && (check_state_q == CHECK_GOLDEN);
  assign check_seq_complete = seq_check_active && (check_state_q == CHECK_FINISH) && !check_valid_q;

  // Partition walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_state_q <= CHECK_DRAIN;
      check_index_q <= '0;
    end else if (!seq_check_active) begin
      check_state_q <= CHECK_DRAIN;
      check_index_q <= '0;
    end else begin
      case (check_state_q)
        CHECK_DRAIN: begin
          if (regs_compressed) begin
            check_state_q <= CHECK_FINISH;
          end else if (history_check_drained && trailer_ready) begin
            check_state_q <= (regs_golden_enable && golden_trusted) ? CHECK_GOLDEN : CHECK_FINISH;
          end
        end
        CHECK_GOLDEN: begin
          check_index_q <= check_index_q + 1'b1;
          if (check_index_q == LastCheckIndex) begin
            check_state_q <= CHECK_FINISH;
          end
        end
        default: ;
      endcase
    end
  end

  // Compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= check_issue;
    end
  end

  // The stage registers are written whenever check_valid_q rises, so they need no reset
  always_ff @(posedge clk) begin
    if (check_issue) begin
      check_stage_index_q <= check_index_q;
      check_signature_q   <= misr_check_signature[check_index_q];
      if (check_index_q == LastCheckIndex) begin
        check_enabled_q <= 1'b1;
        check_golden_q  <= golden_shared;
      end else begin
        check_enabled_q <= regs_compare_enable[check_index_q[CLUSTER_WIDTH-1:0]];
        check_golden_q  <= golden_cluster;
      end
    end
  end

  // Failures
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      golden_failed_q   <= '0;
      shared_mismatch_q <= 1'b0;
    end else if (seq_check_clear) begin
      golden_failed_q   <= '0;
      shared_mismatch_q <= 1'b0;
    end else if (check_valid_q && check_enabled_q && (check_signature_q != check_golden_q)) begin
      if (check_stage_index_q == LastCheckIndex) begin
        shared_mismatch_q <= 1'b1;
      end else begin
        golden_failed_q[check_stage_index_q[CLUSTER_WIDTH-1:0]] <= 1'b1;
      end
    end
  end

  assign check_seq_failed = golden_failed_q;
  assign check_seq_shared_mismatch = shared_mismatch_q;
  assign check_seq_trailer_failed = seq_check_stored && fetch_check_trailer_done &&
      !fetch_check_trailer_ok;

endmodule
