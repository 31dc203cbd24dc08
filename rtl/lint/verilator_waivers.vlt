`verilator_config

// Bound checkers read the asynchronous resets in disable iff, which Verilator
// counts as a synchronous use of the same net. The reset is still asynchronous
// at every flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst*_n*"
