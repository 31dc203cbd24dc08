// Formal harness for wkl_quiesce
//
// The sequencer phase comes from a free input that may take any transition the
// sequencer can make, those of a stored-pattern session and every abort included, and a
// step that waits on a quiesce status is taken only once that status is high. The
// acknowledge is free within the
// accelerator's rule, and occ_functional is free while the clocks are in test mode.
// RELEASE may also end on a stale acknowledge, as the sequencer's release timeout does,
// and the compressed and ISO_OFF settings are free but hold during a session.
module wkl_quiesce_formal
  import wkl_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input phase_e phase_next,
    input logic   occ_functional,
    input logic   compressed,
    input logic   iso_off,
    input logic   acc_lbist_quiesce_ack,
    input logic   acc_wrap_out,
    input logic   soc_wrap_in
);

  phase_e phase_q;
  quiesce_seq_t quiesce_seq;
  logic request;
  logic wrap_soc_out;
  logic wrap_acc_in;
  partition_mask_t part_rst_n;
  partition_mask_t part_iso;
  partition_mask_t part_wblock;

  wkl_quiesce #(
      .ACC_OUT_WIDTH(1),
      .ACC_IN_WIDTH (1)
  ) u_quiesce (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_phase              (phase_q),
      .occ_functional         (occ_functional),
      .regs_quiesce_compressed(compressed),
      .regs_quiesce_iso_off   (iso_off),
      .seq_quiesce_mbist      (1'b0),
      .seq_quiesce_release    (1'b0),
      .quiesce_occ_pe_force   (),
      .quiesce_seq            (quiesce_seq),
      .lbist_acc_quiesce_req  (request),
      .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
      .acc_wrap_out           (acc_wrap_out),
      .wrap_soc_out           (wrap_soc_out),
      .soc_wrap_in            (soc_wrap_in),
      .wrap_acc_in            (wrap_acc_in),
      .lbist_part_rst_n       (part_rst_n),
      .lbist_part_iso         (part_iso),
      .lbist_part_macro_wblock(part_wblock)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Sequencer phase
  logic phase_legal;

  always_comb begin
    unique case (phase_q)
      PHASE_IDLE: phase_legal = phase_next inside {PHASE_IDLE, PHASE_QUIESCE, PHASE_HEADER};
      PHASE_HEADER: phase_legal = phase_next inside {PHASE_HEADER, PHASE_QUIESCE, PHASE_IDLE};
      PHASE_QUIESCE:
      phase_legal = phase_next inside {PHASE_QUIESCE, PHASE_RELEASE} ||
          (phase_next == PHASE_HOLD && quiesce_seq.acked);
      PHASE_HOLD:
      phase_legal = phase_next inside {PHASE_HOLD, PHASE_RELEASE} ||
          (phase_next == PHASE_SWITCH && quiesce_seq.held);
      PHASE_SWITCH: phase_legal = phase_next inside {PHASE_SWITCH, PHASE_SEED, PHASE_RESTORE};
      PHASE_SEED:
      phase_legal = phase_next inside {PHASE_SHIFT, PHASE_SYNC, PHASE_FILL, PHASE_RESTORE};
      PHASE_FILL: phase_legal = phase_next inside {PHASE_FILL, PHASE_SHIFT, PHASE_RESTORE};
      PHASE_SYNC: phase_legal = phase_next inside {PHASE_SYNC, PHASE_SHIFT, PHASE_RESTORE};
      PHASE_SHIFT, PHASE_CAPTURE:
      phase_legal = phase_next inside {PHASE_SHIFT, PHASE_CAPTURE, PHASE_CHECK, PHASE_RESTORE};
      PHASE_CHECK: phase_legal = phase_next inside {PHASE_CHECK, PHASE_RESTORE};
      PHASE_RESTORE:
      phase_legal = (phase_next == PHASE_RESTORE) ||
          (phase_next == PHASE_RELEASE && quiesce_seq.restored);
      PHASE_RELEASE:
      phase_legal = (phase_next == PHASE_RELEASE) ||
          (phase_next == PHASE_IDLE && (quiesce_seq.released || quiesce_seq.ack_stale));
      default: phase_legal = 1'b0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      assume (phase_legal);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= phase_next;
    end
  end

  // Configuration, locked from the start to the return to IDLE
  logic compressed_q = 1'b0;
  logic iso_off_q = 1'b0;

  always_ff @(posedge clk) begin
    compressed_q <= compressed;
    iso_off_q    <= iso_off;
  end

  always_comb begin
    if (rst_n && started_q && phase_q != PHASE_IDLE) begin
      assume (compressed == compressed_q && iso_off == iso_off_q);
    end
  end

  // Clock controller
  // Functional clocks run outside the test phases, and once they are back in RESTORE
  // they stay on.
  logic functional_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      functional_q <= 1'b1;
    end else begin
      functional_q <= occ_functional;
    end
  end

  always_comb begin
    if (phase_q inside {PHASE_IDLE, PHASE_HEADER, PHASE_QUIESCE, PHASE_HOLD, PHASE_RELEASE}) begin
      assume (occ_functional);
    end
    if (phase_q == PHASE_RESTORE && functional_q) begin
      assume (occ_functional);
    end
  end

  // Accelerator acknowledge
  // The accelerator is not reset with the block, so a reset in mid-session can leave
  // the acknowledge high until the accelerator sees the request low for 16 cycles.
  logic ack_q = 1'b0;
  logic request_q = 1'b0;
  logic [4:0] request_low_cycles_q = '1;

  always_ff @(posedge clk) begin
    ack_q     <= acc_lbist_quiesce_ack;
    request_q <= request;
    if (request) begin
      request_low_cycles_q <= '0;
    end else if (request_low_cycles_q != '1) begin
      request_low_cycles_q <= request_low_cycles_q + 1'b1;
    end
  end

  always_comb begin
    if (!ack_q && !request) begin
      assume (!acc_lbist_quiesce_ack);
    end
    if (request_low_cycles_q >= ACK_RELEASE_CYCLES) begin
      assume (!acc_lbist_quiesce_ack);
    end
  end

  // Handshake
  always_comb begin
    if (rst_n) begin
      if (!request_q && ack_q) begin
        assert (!request);
      end
      if (quiesce_seq.released) begin
        assert (!request && !acc_lbist_quiesce_ack && !u_quiesce.wrapper_hold_q);
      end
    end
  end

  // Stale acknowledge, one cycle late
  logic ack_stale_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_stale_expected_q <= 1'b0;
    end else begin
      ack_stale_expected_q <= !request && acc_lbist_quiesce_ack;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (quiesce_seq.ack_stale == ack_stale_expected_q);
    end
  end

  // Stale acknowledge run
  // With the acknowledge inside its rule, ack_stale is never high for more than
  // ACK_RELEASE_CYCLES cycles in a row. The sequencer's release wait is never shorter,
  // so its timeout never ends the session of an accelerator that keeps the rule.
  localparam int unsigned StaleRunWidth = $clog2(ACK_RELEASE_CYCLES + 2);

  logic [StaleRunWidth-1:0] stale_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_run_q <= '0;
    end else if (!quiesce_seq.ack_stale) begin
      stale_run_q <= '0;
    end else if (stale_run_q != '1) begin
      stale_run_q <= stale_run_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && quiesce_seq.ack_stale) begin
      assert (stale_run_q < StaleRunWidth'(ACK_RELEASE_CYCLES));
    end
  end

  // Wrappers, isolation and write block
  always_comb begin
    if (rst_n) begin
      assert (part_iso == {NUM_PARTITIONS{u_quiesce.wrapper_hold_q && !(compressed && iso_off)}});
      if (|part_wblock) begin
        assert (u_quiesce.wrapper_hold_q);
      end
      if (phase_q == PHASE_IDLE) begin
        assert (!u_quiesce.wrapper_hold_q && (&part_rst_n) && !(|part_wblock));
      end
      // A stored-pattern session's header is checked before anything is switched
      if (phase_q == PHASE_HEADER) begin
        assert (!request && !u_quiesce.wrapper_hold_q && (&part_rst_n) && !(|part_wblock));
      end
    end
  end

  // Ordered functional reset
  logic shared_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_reset_q <= 1'b0;
    end else begin
      shared_reset_q <= !part_rst_n[SHARED_PARTITION];
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!(&part_rst_n)) begin
        assert (phase_q == PHASE_RESTORE);
      end
      if (!part_rst_n[SHARED_PARTITION]) begin
        assert (part_rst_n[NUM_CLUSTERS-1:0] == '0);
      end
      for (int cluster = 0; cluster + 1 < NUM_CLUSTERS; cluster++) begin
        if (!part_rst_n[cluster]) begin
          assert (!part_rst_n[cluster+1]);
        end
      end
      if (!part_rst_n[SHARED_PARTITION] && !shared_reset_q) begin
        assert (functional_q);
      end
      if (quiesce_seq.restored) begin
        assert (&part_rst_n);
      end
    end
  end

endmodule
