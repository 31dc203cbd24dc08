# Pattern fetch unit tests: the unit on its own with the harness's AXI slave model and a
# C++ stand-in for the sequencer and the decompressor control, at the default address
# width (unit_fetch) and at the smallest (unit_fetch_a32)
FETCH_RTL := rtl/wkl_pkg.sv $(sort $(wildcard rtl/wkl_fetch*.sv)) rtl/wkl_fifo.sv rtl/wkl_regfile_1r1w.sv \
  rtl/wkl_reset_sync.sv rtl/wkl_sync.sv $(sort $(wildcard rtl/checkers/wkl_fetch*_checker.sv)) \
  rtl/checkers/wkl_fifo_checker.sv rtl/checkers/wkl_regfile_checker.sv dv/unit/fetch/wkl_fetch_tb.sv
FETCH_CPP := dv/tb/main.cpp dv/tb/axi_slave.cpp dv/tb/env.cpp dv/model/wkl_model.cpp dv/model/wkl_model_comp.cpp \
  dv/model/wkl_model_image.cpp dv/unit/fetch/wkl_fetch_tests.cpp
FETCH_HEADERS := dv/unit/fetch/fetch_bench.h dv/tb/axi_slave.h dv/tb/test_registry.h dv/model/wkl_model_image.h \
  dv/model/wkl_model_comp.h dv/model/wkl_model.h

# $(1) test name, $(2) address width
define fetch_unit
UNIT_TESTS += $(1)

$(BUILD_DIR)/$(1)/wkl_fetch_tests: $(FETCH_RTL) $(FETCH_CPP) $(FETCH_HEADERS) dv/unit/fetch/unit.mk
	@mkdir -p $(BUILD_DIR)/$(1)
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_fetch_tb -GADDR_WIDTH=$(2) --Mdir $(BUILD_DIR)/$(1) -o wkl_fetch_tests \
	  -CFLAGS "-std=c++17 -DWKL_FETCH_ADDR_WIDTH=$(2) $(addprefix -I,$(abspath dv/tb dv/model dv/unit/fetch))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  $(FETCH_RTL) $(abspath $(FETCH_CPP))

# Every test of the binary, two at a time, with the known-issues list applied
.PHONY: test-$(1)
test-$(1): $(BUILD_DIR)/$(1)/wkl_fetch_tests
	$(BUILD_DIR)/$(1)/wkl_fetch_tests +seed=$$(TB_SEED) +jobs=2 $$(VERILATOR_RUN_FLAGS)

# One test by name, for runs by hand: make test-$(1)-NAME
test-$(1)-%: $(BUILD_DIR)/$(1)/wkl_fetch_tests
	$(BUILD_DIR)/$(1)/wkl_fetch_tests +test=$$* +seed=$$(TB_SEED) $$(VERILATOR_RUN_FLAGS)
endef
$(eval $(call fetch_unit,unit_fetch,40))
$(eval $(call fetch_unit,unit_fetch_a32,32))
