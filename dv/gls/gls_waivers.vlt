`verilator_config

// The netlists have no parameters. The harness tops pass the block's defaults, which are
// the values the netlists were synthesized with, so the overrides are dropped.
lint_off -rule PINNOTFOUND -file "*/wkl_tb_*.sv" -match "Parameter not found: *"
