// Bound checker for wkl_quiesce
module wkl_quiesce_checker
  import wkl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input phase_e                      seq_phase,
    input logic                        occ_functional,
    input logic                        regs_quiesce_compressed,
    input logic                        regs_quiesce_iso_off,
    input logic                        seq_quiesce_mbist,
    input logic                        seq_quiesce_release,
    input logic                        quiesce_occ_pe_force,
    input logic                        acked,
    input logic                        held,
    input logic                        restored,
    input logic                        released,
    input logic                        ack_stale,
    input logic                        lbist_acc_quiesce_req,
    input logic                        acc_lbist_quiesce_ack,
    input logic                        wrapper_hold_q,
    input logic   [NUM_PARTITIONS-1:0] lbist_part_rst_n,
    input logic   [NUM_PARTITIONS-1:0] lbist_part_iso,
    input logic   [NUM_PARTITIONS-1:0] lbist_part_macro_wblock
);

  // Handshake
  request_rise_ack_low_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lbist_acc_quiesce_req && acc_lbist_quiesce_ack |=> !lbist_acc_quiesce_req);

  acked_needs_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) acked |-> $past(
      lbist_acc_quiesce_req && acc_lbist_quiesce_ack
  ));

  released_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      released |-> !lbist_acc_quiesce_req && !acc_lbist_quiesce_ack && !wrapper_hold_q);

  request_after_release_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrapper_hold_q && seq_phase == PHASE_RELEASE |=> lbist_acc_quiesce_req == $past(
      lbist_acc_quiesce_req
  ));

  ack_stale_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ack_stale == $past(
      !lbist_acc_quiesce_req && acc_lbist_quiesce_ack
  ));

  // Stale acknowledge run
  // ack_stale stays high for more than ACK_RELEASE_CYCLES cycles in a row only when the
  // accelerator has held its acknowledge past that many cycles after the request fell.
  // The request is low in reset, so both counts start from the end of reset.
  localparam int unsigned RunWidth = $clog2(ACK_RELEASE_CYCLES + 2);

  logic [RunWidth-1:0] stale_run_q;
  logic [RunWidth-1:0] request_low_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_run_q <= '0;
    end else if (!ack_stale) begin
      stale_run_q <= '0;
    end else if (stale_run_q != '1) begin
      stale_run_q <= stale_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_low_cycles_q <= '0;
    end else if (lbist_acc_quiesce_req) begin
      request_low_cycles_q <= '0;
    end else if (request_low_cycles_q != '1) begin
      request_low_cycles_q <= request_low_cycles_q + 1'b1;
    end
  end

  stale_run_within_rule_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_stale && stale_run_q >= RunWidth'(ACK_RELEASE_CYCLES) |-> $past(
      acc_lbist_quiesce_ack && request_low_cycles_q >= RunWidth'(ACK_RELEASE_CYCLES)
  ));

  // Wrappers, isolation and write block
  // The configuration is locked while the wrappers hold, so isolation follows the
  // wrappers unless a compressed session turns it off. An MBIST session has none.
  iso_with_wrappers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lbist_part_iso == {NUM_PARTITIONS{
      wrapper_hold_q && !(regs_quiesce_compressed && regs_quiesce_iso_off) && !seq_quiesce_mbist
  }}));

  // An MBIST session holds the PE clock force and the write block with the wrappers
  mbist_pe_force_with_wrappers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce_occ_pe_force == (wrapper_hold_q && seq_quiesce_mbist));

  mbist_release_drops_all_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_quiesce_release |=> !wrapper_hold_q && !lbist_acc_quiesce_req &&
      lbist_part_macro_wblock == '0 && !quiesce_occ_pe_force);

  mbist_wblock_with_wrappers_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_quiesce_mbist |-> lbist_part_macro_wblock == {NUM_PARTITIONS{wrapper_hold_q}});

  // Every partition has its own copy of both levels, and the copies always agree
  iso_all_or_none_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_part_iso == '0 || lbist_part_iso == '1);

  wblock_all_or_none_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbist_part_macro_wblock == '0 || lbist_part_macro_wblock == '1);

  // From SWITCH to RESTORE, SYNC and FILL included, the wrappers hold
  hold_through_test_phases_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase inside {PHASE_SWITCH, PHASE_SEED, PHASE_SYNC, PHASE_FILL, PHASE_SHIFT,
                        PHASE_CAPTURE, PHASE_CHECK, PHASE_RESTORE} |->
      wrapper_hold_q && lbist_acc_quiesce_req);

  held_with_wrappers_a :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> wrapper_hold_q);

  wblock_inside_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) |lbist_part_macro_wblock |-> wrapper_hold_q);

  wblock_until_functional_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrapper_hold_q && !occ_functional |-> &lbist_part_macro_wblock);

  idle_functional_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_phase == PHASE_IDLE |-> !wrapper_hold_q && (&lbist_part_rst_n) &&
      !(|lbist_part_macro_wblock));

  // Ordered functional reset
  resets_only_in_restore_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(&lbist_part_rst_n) |-> seq_phase == PHASE_RESTORE);

  shared_released_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lbist_part_rst_n[SHARED_PARTITION] |-> lbist_part_rst_n[NUM_CLUSTERS-1:0] == '0);

  for (genvar cluster = 0; cluster + 1 < NUM_CLUSTERS; cluster++) begin : g_cluster_order
    cluster_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lbist_part_rst_n[cluster] |-> !lbist_part_rst_n[cluster+1]);
  end

  reset_release_stagger_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lbist_part_rst_n[SHARED_PARTITION]
  ) && seq_phase == PHASE_RESTORE |-> ##RESET_STAGGER_CYCLES $rose(
      lbist_part_rst_n[0]
  ));

  // Resets go down only once scan enable has settled and the clocks run functionally
  reset_after_functional_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      lbist_part_rst_n[SHARED_PARTITION]
  ) |-> $past(
      occ_functional
  ));

  restored_all_released_a :
  assert property (@(posedge clk) disable iff (!rst_n) restored |-> &lbist_part_rst_n);

endmodule

bind wkl_quiesce wkl_quiesce_checker quiesce_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .seq_phase              (seq_phase),
    .occ_functional         (occ_functional),
    .regs_quiesce_compressed(regs_quiesce_compressed),
    .regs_quiesce_iso_off   (regs_quiesce_iso_off),
    .seq_quiesce_mbist      (seq_quiesce_mbist),
    .seq_quiesce_release    (seq_quiesce_release),
    .quiesce_occ_pe_force   (quiesce_occ_pe_force),
    .acked                  (quiesce_seq.acked),
    .held                   (quiesce_seq.held),
    .restored               (quiesce_seq.restored),
    .released               (quiesce_seq.released),
    .ack_stale              (quiesce_seq.ack_stale),
    .lbist_acc_quiesce_req  (lbist_acc_quiesce_req),
    .acc_lbist_quiesce_ack  (acc_lbist_quiesce_ack),
    .wrapper_hold_q         (wrapper_hold_q),
    .lbist_part_rst_n       (lbist_part_rst_n),
    .lbist_part_iso         (lbist_part_iso),
    .lbist_part_macro_wblock(lbist_part_macro_wblock)
);
