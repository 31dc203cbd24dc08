// Coverage dump at the end of every harness run, for make coverage only

module wkl_coverage_writer;

  import "DPI-C" context function void wkl_coverage_write();

  // The harness calls final() on the model before it is destroyed, and the counters
  // live in the model, so the data must be written here and not after the test.
  final wkl_coverage_write();

endmodule

// Each build binds the writer into its own top
`ifdef WKL_COVERAGE_HYBRID
bind wkl_lbist_hybrid wkl_coverage_writer u_coverage_writer ();
`else
bind wkl_lbist_insys wkl_coverage_writer u_coverage_writer ();
`endif
