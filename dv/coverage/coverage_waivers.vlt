`verilator_config

// Coverage waivers for code that no simulation can reach. Each range names its lines
// in the current RTL, so an edit above it must move the range with it.

// word_at is a constant function for the register offsets and runs only at
// elaboration.
coverage_off -file "*rtl/wkl_regs.sv" -lines 42-44

// phase_q only ever takes the ten named phases, and the default arm covers the six
// unused codes of the 4-bit field.
coverage_off -file "*rtl/wkl_seq.sv" -lines 376
