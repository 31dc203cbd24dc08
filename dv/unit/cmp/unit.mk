# Comparator unit tests
CMP_SOURCES := rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/checkers/wkl_fifo_checker.sv \
  rtl/wkl_cmp_vote.sv rtl/wkl_cmp.sv rtl/checkers/wkl_cmp_checker.sv dv/unit/cmp/wkl_cmp_tb.sv

$(eval $(call verilator_unit_test,unit_cmp,wkl_cmp_tb,-GSEED=1,$(CMP_SOURCES)))
$(eval $(call verilator_unit_test,unit_cmp_seed7,wkl_cmp_tb,-GSEED=7,$(CMP_SOURCES)))
