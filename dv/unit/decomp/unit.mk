# Decompressor control unit tests, with the clock controller, ring generator and phase shifter
DECOMP_SOURCES := rtl/wkl_pkg.sv rtl/wkl_tables_pkg.sv rtl/wkl_clock_gate.sv rtl/wkl_occ.sv \
  rtl/wkl_decomp.sv rtl/wkl_prpg.sv rtl/wkl_phase_shifter.sv \
  rtl/checkers/wkl_occ_checker.sv rtl/checkers/wkl_decomp_checker.sv \
  rtl/checkers/wkl_prpg_checker.sv rtl/checkers/wkl_phase_shifter_checker.sv \
  dv/unit/decomp/wkl_decomp_tb.sv

$(eval $(call verilator_unit_test,unit_decomp,wkl_decomp_tb,-GSEED=1,$(DECOMP_SOURCES)))
$(eval $(call verilator_unit_test,unit_decomp_seed7,wkl_decomp_tb,-GSEED=7,$(DECOMP_SOURCES)))
