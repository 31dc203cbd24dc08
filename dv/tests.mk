# Top-level tests on the C++ harness, included by the Makefile
#
# Every WKL_TEST(name) in dv/tests/*.cpp becomes a target test-NAME and an entry of
# TB_TESTS and TOP_TESTS. make tb-tests runs all of them in one go, two at a time, with
# the known-issues list applied. TB_TRACE=1 builds a separate binary that takes +trace.
# make test runs them on the coverage harness instead (dv/coverage.mk), so the binaries
# here serve runs by hand.
#
# The hybrid build has its own binary from the same harness sources, built with
# WKL_HYBRID. A test file holds either WKL_TEST or WKL_HYBRID_TEST tests, and the files
# with hybrid tests go into the hybrid binary only. Their tests form HYBRID_TESTS, and
# make tbh-tests runs them.

TB_DIR := $(BUILD_DIR)/tb
TB_SEED ?= 1
TB_TRACE ?= 0
TB_JOBS ?= 2

ifeq ($(TB_TRACE),1)
TB_OBJ := $(TB_DIR)/trace
TB_TRACE_FLAGS := --trace-fst -CFLAGS -DWKL_TRACE
else
TB_OBJ := $(TB_DIR)/obj
TB_TRACE_FLAGS :=
endif

# TB_MBIST_STAGES=K builds the harnesses with K register stages on every collar path
# instead of the default, in a folder of their own, for runs by hand
TB_MBIST_STAGES ?=
ifneq ($(TB_MBIST_STAGES),)
TB_OBJ := $(TB_OBJ)_k$(TB_MBIST_STAGES)
TB_TRACE_FLAGS += -GMBIST_STAGES=$(TB_MBIST_STAGES)
endif
TB_BIN := $(TB_OBJ)/wkl_tb
TBH_OBJ := $(TB_OBJ)_hybrid
TBH_BIN := $(TBH_OBJ)/wkl_tb_hybrid

# Checkers come with their bind lines, picked for this build as in lint
TB_FILELISTS := rtl/wkl_insys.f
TB_CHECKERS := $(call build_checkers,rtl/wkl_insys.f)
TB_RTL := $(shell sed -e 's/\/\/.*//' -e 's/\#.*//' $(TB_FILELISTS) 2>/dev/null | grep -v '^[[:space:]]*[-+]')
TB_STAGE_SOURCES := dv/tests/mbist_stage_tests.cpp
TBH_STAGE_SOURCES := dv/tests/mbist_hybrid_stage_tests.cpp
HYBRID_TEST_SOURCES := $(filter-out $(TBH_STAGE_SOURCES),\
  $(shell grep -l '^WKL_HYBRID_TEST' $(wildcard dv/tests/*.cpp) /dev/null))
TB_COMMON_SOURCES := $(wildcard dv/tb/*.cpp dv/model/*.cpp)
TB_SOURCES := $(sort $(TB_COMMON_SOURCES) \
  $(filter-out $(HYBRID_TEST_SOURCES) $(TB_STAGE_SOURCES) $(TBH_STAGE_SOURCES),$(wildcard dv/tests/*.cpp)))
TBH_SOURCES := $(sort $(TB_COMMON_SOURCES) $(HYBRID_TEST_SOURCES))
TB_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h dv/tests/*.h sw/*.h)
TB_INCLUDES := $(abspath dv/tb dv/model sw)

TB_TESTS := $(shell sed -n 's/^WKL_TEST(\([A-Za-z0-9_]*\)).*/\1/p' \
  $(filter-out $(TB_STAGE_SOURCES),$(wildcard dv/tests/*.cpp)))
HYBRID_TESTS := $(shell sed -n 's/^WKL_HYBRID_TEST(\([A-Za-z0-9_]*\)).*/\1/p' $(HYBRID_TEST_SOURCES))
TOP_TESTS := $(TB_TESTS)

# Harness tops with behavioural macros behind real collars, Verilated under the block's
# class name so that the harness sources build unchanged. The collar ships beside the
# block and may not be on its file list.
TB_MBIST_MODELS := dv/models/wkl_tb_macro_pkg.sv dv/models/wkl_tb_regfile_1r1w.sv dv/models/wkl_tb_sram_1p.sv \
  dv/tb/wkl_tb_stages.sv dv/tb/wkl_tb_memories.sv
TB_MBIST_COLLAR := $(filter-out $(TB_RTL),$(wildcard rtl/wkl_mbist_collar*.sv)) \
  $(filter-out $(TB_CHECKERS),$(wildcard rtl/checkers/wkl_mbist_collar*_checker.sv))
TB_HARNESS_SV := $(TB_MBIST_COLLAR) $(TB_MBIST_MODELS) dv/tb/wkl_tb_insys.sv
TBH_HARNESS_SV := $(TB_MBIST_COLLAR) $(TB_MBIST_MODELS) dv/tb/wkl_tb_hybrid.sv

TBH_FILELISTS := rtl/wkl_hybrid.f
TBH_CHECKERS := $(call build_checkers,rtl/wkl_hybrid.f)
TBH_RTL := $(shell sed -e 's/\/\/.*//' -e 's/\#.*//' $(TBH_FILELISTS) 2>/dev/null | grep -v '^[[:space:]]*[-+]')

# make test builds its harness binaries before any test starts and passes
# TB_PREBUILT=1, so that a failed build fails each of its tests at once instead of being
# retried by every test in parallel. A failed build leaves no binary behind.
ifeq ($(TB_PREBUILT),1)
TB_TEST_DEPS :=
TBH_TEST_DEPS :=
else
TB_TEST_DEPS := $(TB_BIN)
TBH_TEST_DEPS := $(TBH_BIN)
endif

# C++ optimization of the harness, which the mutant copies turn off
TB_CXX_OPT ?= -O2
TB_CXX_OPT_SLOW ?= -O1

# The harness is single-threaded so that two tests can share the two cores.
$(TB_BIN): $(TB_FILELISTS) $(TB_RTL) $(TB_CHECKERS) $(TB_HARNESS_SV) $(TB_SOURCES) $(TB_HEADERS) dv/tests.mk
	@mkdir -p $(TB_OBJ)
	@rm -f $@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_tb_insys --prefix Vwkl_lbist_insys --Mdir $(TB_OBJ) -o wkl_tb $(TB_TRACE_FLAGS) \
	  -CFLAGS "-std=c++17 -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=$(TB_CXX_OPT) OPT_SLOW=$(TB_CXX_OPT_SLOW) OPT_GLOBAL=$(TB_CXX_OPT)" \
	  $(addprefix -f ,$(TB_FILELISTS)) $(TB_CHECKERS) $(TB_HARNESS_SV) $(abspath $(TB_SOURCES))

$(TBH_BIN): $(TBH_FILELISTS) $(TBH_RTL) $(TBH_CHECKERS) $(TBH_HARNESS_SV) $(TBH_SOURCES) $(TB_HEADERS) dv/tests.mk
	@mkdir -p $(TBH_OBJ)
	@rm -f $@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_tb_hybrid --prefix Vwkl_lbist_hybrid --Mdir $(TBH_OBJ) -o wkl_tb_hybrid $(TB_TRACE_FLAGS) \
	  -CFLAGS "-std=c++17 -DWKL_HYBRID -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=$(TB_CXX_OPT) OPT_SLOW=$(TB_CXX_OPT_SLOW) OPT_GLOBAL=$(TB_CXX_OPT)" \
	  $(addprefix -f ,$(TBH_FILELISTS)) $(TBH_CHECKERS) $(TBH_HARNESS_SV) $(abspath $(TBH_SOURCES))

.PHONY: tb-build tb-tests tb-list tbh-build tbh-tests tbh-list

tb-build: $(TB_BIN) $(TBH_BIN)

tb-list: $(TB_BIN)
	@$(TB_BIN) --list

tb-tests: $(TB_BIN)
	$(TB_BIN) +seed=$(TB_SEED) +jobs=$(TB_JOBS) $(VERILATOR_RUN_FLAGS)

tbh-build: $(TBH_BIN)

tbh-list: $(TBH_BIN)
	@$(TBH_BIN) --list

tbh-tests: $(TBH_BIN)
	$(TBH_BIN) +seed=$(TB_SEED) +jobs=$(TB_JOBS) $(VERILATOR_RUN_FLAGS)

# $(1) test name, $(2) binary, $(3) its prerequisite
define tb_test
.PHONY: test-$(1)
test-$(1): $(3)
	@test -x $(2) || { echo "FAIL $(1): $(2) was not built"; exit 1; }
	$(2) +test=$(1) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS)
endef
$(foreach name,$(TB_TESTS),$(eval $(call tb_test,$(name),$(TB_BIN),$(TB_TEST_DEPS))))
$(foreach name,$(HYBRID_TESTS),$(eval $(call tb_test,$(name),$(TBH_BIN),$(TBH_TEST_DEPS))))

# The stage tests run on harnesses of their own at the smallest and largest stage
# counts, each built with those tests alone and without coverage counters, and a run of
# all of them is one test: mbist_stages_kK on the in-system build and
# mbist_hybrid_stages_kK on the hybrid build. They are listed with the unit tests, so
# that make test starts their builds early. The default stage count is covered by the
# other memory BIST tests.
TB_STAGE_COUNTS := 0 8
TB_STAGE_TESTS := $(addprefix mbist_stages_k,$(TB_STAGE_COUNTS)) \
  $(addprefix mbist_hybrid_stages_k,$(TB_STAGE_COUNTS))
TB_STAGE_CXX_OPT ?= -O1
UNIT_TESTS += $(TB_STAGE_TESTS)

# $(1) stage count
define tb_stage_test
$(TB_DIR)/stages_k$(1)/wkl_tb: $(TB_FILELISTS) $(TB_RTL) $(TB_CHECKERS) $(TB_HARNESS_SV) $(TB_COMMON_SOURCES) \
  $(TB_STAGE_SOURCES) $(TB_HEADERS) dv/tests.mk
	@mkdir -p $(TB_DIR)/stages_k$(1)
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_tb_insys --prefix Vwkl_lbist_insys --Mdir $(TB_DIR)/stages_k$(1) -o wkl_tb \
	  -GMBIST_STAGES=$(1) -CFLAGS "-std=c++17 -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=$(TB_STAGE_CXX_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_STAGE_CXX_OPT)" \
	  $(addprefix -f ,$(TB_FILELISTS)) $(TB_CHECKERS) $(TB_HARNESS_SV) \
	  $(abspath $(TB_COMMON_SOURCES) $(TB_STAGE_SOURCES))

.PHONY: test-mbist_stages_k$(1)
test-mbist_stages_k$(1): $(TB_DIR)/stages_k$(1)/wkl_tb
	$$< +seed=$(TB_SEED) +jobs=2 $(VERILATOR_RUN_FLAGS)
endef
$(foreach count,$(TB_STAGE_COUNTS),$(eval $(call tb_stage_test,$(count))))

# $(1) stage count
define tbh_stage_test
$(TB_DIR)/hybrid_stages_k$(1)/wkl_tb_hybrid: $(TBH_FILELISTS) $(TBH_RTL) $(TBH_CHECKERS) $(TBH_HARNESS_SV) \
  $(TB_COMMON_SOURCES) $(TBH_STAGE_SOURCES) $(TB_HEADERS) dv/tests.mk
	@mkdir -p $(TB_DIR)/hybrid_stages_k$(1)
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_tb_hybrid --prefix Vwkl_lbist_hybrid --Mdir $(TB_DIR)/hybrid_stages_k$(1) -o wkl_tb_hybrid \
	  -GMBIST_STAGES=$(1) -CFLAGS "-std=c++17 -DWKL_HYBRID -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=$(TB_STAGE_CXX_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TB_STAGE_CXX_OPT)" \
	  $(addprefix -f ,$(TBH_FILELISTS)) $(TBH_CHECKERS) $(TBH_HARNESS_SV) \
	  $(abspath $(TB_COMMON_SOURCES) $(TBH_STAGE_SOURCES))

.PHONY: test-mbist_hybrid_stages_k$(1)
test-mbist_hybrid_stages_k$(1): $(TB_DIR)/hybrid_stages_k$(1)/wkl_tb_hybrid
	$$< +seed=$(TB_SEED) +jobs=2 $(VERILATOR_RUN_FLAGS)
endef
$(foreach count,$(TB_STAGE_COUNTS),$(eval $(call tbh_stage_test,$(count))))

# The port-level checker on its own: every illegal case must trip its assertion and
# every legal one must run to the end.
TB_CHECKER_DIR := $(TB_DIR)/checker
TB_CHECKER_CASES := 0:END 1:scan_in_stable_a 2:scan_in_stable_a 3:END 4:settle_a \
  5:test_pulse_wblock_a 6:abort_bound_a 7:mbist_functional_a 8:mbist_pe_force_a 9:END
TOP_TESTS += lbist_checker

.PHONY: test-lbist_checker
test-lbist_checker: rtl/wkl_pkg.sv rtl/checkers/wkl_part_pulse_monitor.sv rtl/checkers/wkl_lbist_checker.sv \
  dv/tb/wkl_lbist_checker_tb.sv
	@mkdir -p $(TB_CHECKER_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing -Wno-fatal --Mdir $(TB_CHECKER_DIR) \
	  --top-module wkl_lbist_checker_tb $^
	@failed=0; for case in $(TB_CHECKER_CASES); do \
	  scenario=$${case%%:*}; expected=$${case#*:}; \
	  $(TB_CHECKER_DIR)/Vwkl_lbist_checker_tb +scenario=$$scenario $(VERILATOR_RUN_FLAGS) \
	    >$(TB_CHECKER_DIR)/scenario$$scenario.log 2>&1 || true; \
	  if [ $$expected = END ]; then \
	    seen=$$(grep -c -e "END scenario $$scenario" $(TB_CHECKER_DIR)/scenario$$scenario.log || true); \
	    if grep -q "Assertion failed" $(TB_CHECKER_DIR)/scenario$$scenario.log; then seen=0; fi; \
	  else \
	    seen=$$(grep -c -e "Assertion failed in [A-Za-z_.]*\.$$expected" $(TB_CHECKER_DIR)/scenario$$scenario.log || true); \
	  fi; \
	  if [ "$$seen" -gt 0 ]; then echo "  scenario $$scenario gives $$expected"; \
	  else echo "  scenario $$scenario does not give $$expected"; failed=1; fi; \
	done; \
	if [ $$failed -eq 0 ]; then echo "PASS lbist_checker"; else echo "FAIL lbist_checker"; exit 1; fi
