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
