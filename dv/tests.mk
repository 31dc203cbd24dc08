# Top-level tests on the C++ harness, included by the Makefile
#
# Every WKL_TEST(name) in dv/tests/*.cpp becomes a target test-NAME and an entry of
# TOP_TESTS. make tb-tests runs all of them in one go, two at a time, with the
# known-issues list applied. TB_TRACE=1 builds a separate binary that takes +trace.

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
TB_BIN := $(TB_OBJ)/wkl_tb

# Checkers come with their bind lines, picked for this build as in lint
TB_FILELISTS := rtl/wkl_insys.f
TB_CHECKERS := $(call build_checkers,rtl/wkl_insys.f)
TB_RTL := $(shell sed -e 's/\/\/.*//' -e 's/\#.*//' $(TB_FILELISTS) 2>/dev/null | grep -v '^[[:space:]]*[-+]')
TB_SOURCES := $(sort $(wildcard dv/tb/*.cpp dv/model/*.cpp dv/tests/*.cpp))
TB_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h dv/tests/*.h sw/*.h)
TB_INCLUDES := $(abspath dv/tb dv/model sw)

TOP_TESTS := $(shell sed -n 's/^WKL_TEST(\([A-Za-z0-9_]*\)).*/\1/p' $(wildcard dv/tests/*.cpp))

# The harness is single-threaded so that two tests can share the two cores.
$(TB_BIN): $(TB_FILELISTS) $(TB_RTL) $(TB_CHECKERS) $(TB_SOURCES) $(TB_HEADERS) dv/tests.mk
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_lbist_insys --Mdir $(TB_OBJ) -o wkl_tb $(TB_TRACE_FLAGS) \
	  -CFLAGS "-std=c++17 -O2 $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
	  $(addprefix -f ,$(TB_FILELISTS)) $(TB_CHECKERS) $(abspath $(TB_SOURCES))

.PHONY: tb-build tb-tests tb-list

tb-build: $(TB_BIN)

tb-list: $(TB_BIN)
	@$(TB_BIN) --list

tb-tests: $(TB_BIN)
	$(TB_BIN) +seed=$(TB_SEED) +jobs=$(TB_JOBS) $(VERILATOR_RUN_FLAGS)

# $(1) test name
define tb_test
.PHONY: test-$(1)
test-$(1): $(TB_BIN)
	$(TB_BIN) +test=$(1) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS)
endef
$(foreach name,$(TOP_TESTS),$(eval $(call tb_test,$(name))))

# The port-level checker on its own: every illegal case must trip its assertion and
# every legal one must run to the end.
TB_CHECKER_DIR := $(TB_DIR)/checker
TB_CHECKER_CASES := 0:END 1:scan_in_stable_a 2:scan_in_stable_a 3:END 4:settle_a \
  5:test_pulse_wblock_a 6:abort_bound_a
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
