`verilator_config

// Bound checkers read the asynchronous resets in disable iff, which Verilator
// counts as a synchronous use of the same net. The reset is still asynchronous
// at every flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*_n*"

// The last synchronizer stage is the synchronized reset that every other flop
// uses asynchronously, and it is also the data of a flop chain by design.
lint_off -rule SYNCASYNCNET -file "*rtl/wkl_reset_sync.sv"

// Package constants name figures of the specification for every unit and the
// documents, so a build need not use each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/wkl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wkl_tables_pkg.sv"

// The in-system build has no TAP and no tester channels. Its top ties the core's
// hybrid inputs to 0 and leaves the hybrid outputs open, and the core reads neither
// the TAP pins, the input channels nor TAP_IDCODE there.
lint_off -rule PINCONNECTEMPTY -file "*rtl/wkl_lbist_insys.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/wkl_lbist.sv" -match "*'TAP_IDCODE'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wkl_lbist.sv" -match "*'tck'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wkl_lbist.sv" -match "*'trst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wkl_lbist.sv" -match "*'tms'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wkl_lbist.sv" -match "*'tdi'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wkl_lbist.sv" -match "*'tester_lbist_chan'*"

// The TAP crossing testbench draws its clock periods and reset delays at run time,
// and none of them is zero.
lint_off -rule ZERODLY -file "*dv/unit/tap_cdc/wkl_tap_cdc_tb.sv"
