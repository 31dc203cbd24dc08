// Bound checker for wkl_ref_pe
//
// A session loads random values into every cell, so the functional invariants only
// hold outside sessions. macro_wblock is high for the whole session, and the
// functional reset at its end restores them.
module wkl_ref_pe_checker
  import wkl_ref_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          scan_en,
    input logic                          macro_wblock,
    input logic  [IFMAP_COUNT_WIDTH-1:0] ifmap_count,
    input logic                          ifmap_write,
    input logic  [ PSUM_COUNT_WIDTH-1:0] psum_count,
    input logic                          below_write,
    input logic                          pe_below_ready,
    input logic                          issue_running,
    input logic                          issue_in_flight,
    input logic                          filter_loaded,
    input logic                          result_valid,
    input logic                          last_tap_done,
    input logic                          combine,
    input psum_t                         psum_out,
    input logic                          above_pe_ready
);

  logic functional;

  assign functional = rst_n && !scan_en && !macro_wblock;

  // Register-file occupancy
  ifmap_count_bound_a :
  assert property (@(posedge clk) disable iff (!functional)
      ifmap_count <= IFMAP_COUNT_WIDTH'(IFMAP_DEPTH));

  psum_count_bound_a :
  assert property (@(posedge clk) disable iff (!functional)
      psum_count <= PSUM_COUNT_WIDTH'(PSUM_DEPTH));

  ifmap_write_room_a :
  assert property (@(posedge clk) disable iff (!functional)
      ifmap_write |-> ifmap_count != IFMAP_COUNT_WIDTH'(IFMAP_DEPTH));

  below_write_room_a :
  assert property (@(posedge clk) disable iff (!functional)
      below_write |-> pe_below_ready && (psum_count != PSUM_COUNT_WIDTH'(PSUM_DEPTH)));

  // One output in flight
  issue_needs_filter_a :
  assert property (@(posedge clk) disable iff (!functional)
      issue_running |-> filter_loaded && issue_in_flight);

  no_second_result_a :
  assert property (@(posedge clk) disable iff (!functional) !(result_valid && last_tap_done));

  combine_needs_result_a :
  assert property (@(posedge clk) disable iff (!functional) combine |-> result_valid);

  // A sum waits for the PE above
  psum_out_held_a :
  assert property (@(posedge clk) disable iff (!functional)
      psum_out.valid && !above_pe_ready |=> $stable(
      psum_out
  ));

endmodule

bind wkl_ref_pe wkl_ref_pe_checker pe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .scan_en        (scan_en),
    .macro_wblock   (macro_wblock),
    .ifmap_count    (load_q.ifmap_count),
    .ifmap_write    (ifmap_write),
    .psum_count     (psum_q.count),
    .below_write    (below_write),
    .pe_below_ready (pe_below_ready),
    .issue_running  (issue_q.running),
    .issue_in_flight(issue_q.in_flight),
    .filter_loaded  (load_q.filter_loaded),
    .result_valid   (result_valid),
    .last_tap_done  (mac.mac_control_q.valid && mac.mac_control_q.last),
    .combine        (combine),
    .psum_out       (psum_out_q),
    .above_pe_ready (above_pe_ready)
);
