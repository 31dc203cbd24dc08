# Clock controller unit tests
OCC_SOURCES := rtl/wkl_pkg.sv rtl/wkl_clock_gate.sv rtl/wkl_occ.sv \
  rtl/checkers/wkl_occ_checker.sv dv/unit/occ/wkl_occ_tb.sv

$(eval $(call verilator_unit_test,unit_occ,wkl_occ_tb,-GSEED=1,$(OCC_SOURCES)))
$(eval $(call verilator_unit_test,unit_occ_seed5,wkl_occ_tb,-GSEED=5,$(OCC_SOURCES)))
