# Collar smoke tests
COLLAR_SMOKE_INCLUDE := -Idv/unit/collar_smoke
COLLAR_SMOKE_RTL := rtl/wkl_pkg.sv rtl/wkl_mbist_collar.sv rtl/checkers/wkl_mbist_collar_checker.sv
COLLAR_SMOKE_SOURCES := $(COLLAR_SMOKE_RTL) dv/unit/collar_smoke/wkl_mbist_collar_smoke_tb.sv
COLLAR_RANDOM_SOURCES := $(COLLAR_SMOKE_RTL) dv/unit/collar_smoke/wkl_mbist_collar_random_tb.sv

$(eval $(call verilator_unit_test,unit_collar_smoke,wkl_mbist_collar_smoke_tb,$(COLLAR_SMOKE_INCLUDE),$(COLLAR_SMOKE_SOURCES)))
$(eval $(call verilator_unit_test,unit_collar_smoke_single_port,wkl_mbist_collar_smoke_tb,$(COLLAR_SMOKE_INCLUDE) -GWORDS_PER_ROW=1 -GSINGLE_PORT=1,$(COLLAR_SMOKE_SOURCES)))
$(eval $(call verilator_unit_test,unit_collar_random,wkl_mbist_collar_random_tb,$(COLLAR_SMOKE_INCLUDE) -GSEED=1,$(COLLAR_RANDOM_SOURCES)))
$(eval $(call verilator_unit_test,unit_collar_random_seed2,wkl_mbist_collar_random_tb,$(COLLAR_SMOKE_INCLUDE) -GSEED=2,$(COLLAR_RANDOM_SOURCES)))
