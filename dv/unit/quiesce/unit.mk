# Quiesce unit tests
QUIESCE_SOURCES := rtl/wkl_pkg.sv rtl/wkl_quiesce.sv rtl/checkers/wkl_quiesce_checker.sv \
  dv/unit/quiesce/wkl_quiesce_tb.sv

$(eval $(call verilator_unit_test,unit_quiesce,wkl_quiesce_tb,-GSEED=1,$(QUIESCE_SOURCES)))
$(eval $(call verilator_unit_test,unit_quiesce_seed3,wkl_quiesce_tb,-GSEED=3,$(QUIESCE_SOURCES)))
