# Collar smoke test
COLLAR_SMOKE_SOURCES := rtl/wkl_pkg.sv rtl/wkl_mbist_collar.sv \
  rtl/checkers/wkl_mbist_collar_checker.sv dv/unit/collar_smoke/wkl_mbist_collar_smoke_tb.sv

$(eval $(call verilator_unit_test,unit_collar_smoke,wkl_mbist_collar_smoke_tb,,$(COLLAR_SMOKE_SOURCES)))
$(eval $(call verilator_unit_test,unit_collar_smoke_single_port,wkl_mbist_collar_smoke_tb,-GWORDS_PER_ROW=1 -GSINGLE_PORT=1,$(COLLAR_SMOKE_SOURCES)))
