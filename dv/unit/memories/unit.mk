# The harness's collars and behavioural macros without the block, at the smallest and
# largest stage counts (the harness tops use the default)
MEMORIES_RTL := rtl/wkl_pkg.sv rtl/wkl_clock_gate.sv $(wildcard rtl/wkl_mbist_collar*.sv) \
  $(wildcard rtl/checkers/wkl_mbist_collar*_checker.sv) dv/models/wkl_tb_macro_pkg.sv \
  dv/models/wkl_tb_regfile_1r1w.sv dv/models/wkl_tb_sram_1p.sv dv/tb/wkl_tb_stages.sv dv/tb/wkl_tb_memories.sv
MEMORIES_CPP := dv/tb/main.cpp dv/tb/macro_store.cpp dv/model/wkl_model_mbist.cpp \
  dv/unit/memories/wkl_memories_tests.cpp
MEMORIES_HEADERS := dv/tb/macro_store.h dv/tb/memories_layout.h dv/tb/test_registry.h dv/model/wkl_model_mbist.h

# $(1) stage count
define memories_unit
UNIT_TESTS += unit_memories_k$(1)
$(BUILD_DIR)/unit_memories_k$(1)/wkl_memories: $(MEMORIES_RTL) $(MEMORIES_CPP) $(MEMORIES_HEADERS) dv/unit/memories/unit.mk
	@mkdir -p $(BUILD_DIR)/unit_memories_k$(1)
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_tb_memories -GMBIST_STAGES=$(1) --Mdir $(BUILD_DIR)/unit_memories_k$(1) -o wkl_memories \
	  -CFLAGS "-std=c++17 -DWKL_MBIST_STAGES=$(1) $(addprefix -I,$(abspath dv/tb dv/model))" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  $(MEMORIES_RTL) $(abspath $(MEMORIES_CPP))
test-unit_memories_k$(1): $(BUILD_DIR)/unit_memories_k$(1)/wkl_memories
	$(BUILD_DIR)/unit_memories_k$(1)/wkl_memories +seed=$$(TB_SEED) +jobs=1 $(VERILATOR_RUN_FLAGS)
endef
$(eval $(call memories_unit,0))
$(eval $(call memories_unit,8))
