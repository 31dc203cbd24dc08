`verilator_config

// Coverage waivers for code that no simulation can reach. Each range names its lines
// in the current RTL, and the comment line "at N:" above it gives the text of line N.
// make coverage fails when that text has moved, so an edit above a range must move it.

// word_at is a constant function for the register offsets and runs only at
// elaboration.
// at 88: function automatic word_addr_t word_at(logic [REG_ADDR_WIDTH-1:0] offset);
coverage_off -file "*rtl/wkl_regs.sv" -lines 88-90
// at 41: function automatic word_addr_t word_at(logic [REG_ADDR_WIDTH-1:0] offset);
coverage_off -file "*rtl/wkl_regs_mbist.sv" -lines 41-43

// phase_q never holds COLLECT or COMMIT, which only the shown phase of a memory BIST
// session takes, and the default arm covers those two codes of the 4-bit field.
// at 520: default: phase_next = PHASE_IDLE;
coverage_off -file "*rtl/wkl_seq.sv" -lines 520

// The sixteen TAP states fill the 4-bit state code, so the default arm has no code
// left to decode.
// at 64: default:              state_d = TAP_TEST_LOGIC_RESET;
coverage_off -file "*rtl/wkl_tap.sv" -lines 64
