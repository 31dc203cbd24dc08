# Reference PE cluster: lint, gate netlist, session patterns and kyupy fault grading,
# included by the Makefile
#
# make fault-coverage grades the 4,096 patterns of the session in wkl_ref_chains.h and
# fails when a coverage target of the requirements is missed. It runs outside CI, as
# does make ref-gate-check. make test runs test-ref_cluster_netlist, the same flow on 64
# patterns with kyupy's own fault injection cross-checked on a fault sample, and
# test-ref_cluster_function.

REF_DIR := $(BUILD_DIR)/ref_cluster
REF_FILELIST := dv/ref_cluster/wkl_ref_cluster.f
REF_CHECKERS := $(sort $(wildcard dv/ref_cluster/checkers/*.sv))
REF_RTL := $(shell sed -e 's/\/\/.*//' $(REF_FILELIST) 2>/dev/null)
REF_NETLIST := $(REF_DIR)/wkl_ref_cluster.v
REF_SIM_NETLIST := $(REF_DIR)/wkl_ref_cluster_sim.v
REF_EXPORTER := $(REF_DIR)/wkl_ref_patterns
REF_EXPORTER_SOURCES := dv/ref_cluster/wkl_ref_patterns.cpp dv/model/wkl_model.cpp dv/tb/env.cpp
REF_RESEED ?= 0
REF_PATTERNS := $(REF_DIR)/patterns_r$(REF_RESEED).bin
REF_GRADE = PYTHONHASHSEED=0 PYTHONDONTWRITEBYTECODE=1 NUMBA_CACHE_DIR=$(abspath $(REF_DIR))/numba \
  $(PYTHON) scripts/grade_coverage.py --netlist $(REF_NETLIST) --patterns $(REF_PATTERNS) \
  --chains dv/ref_cluster/wkl_ref_chains.h

.PHONY: ref-lint ref-netlist ref-patterns fault-coverage ref-gate-check

lint: ref-lint

ref-lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module wkl_ref_cluster -f $(REF_FILELIST) \
	  $(REF_CHECKERS)
	$(SLANG) -q -Werror --top wkl_ref_cluster -f $(REF_FILELIST) $(REF_CHECKERS)
	@echo "PASS lint wkl_ref_cluster"

ref-netlist: $(REF_NETLIST)

$(REF_NETLIST) $(REF_SIM_NETLIST) &: $(REF_FILELIST) $(REF_RTL) dv/ref_cluster/ref_netlist.tcl
	@mkdir -p $(REF_DIR)
	REF_NETLIST=$(REF_NETLIST) REF_SIM_NETLIST=$(REF_SIM_NETLIST) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(REF_DIR)/netlist.log -c dv/ref_cluster/ref_netlist.tcl \
	  > /dev/null || { tail -n 30 $(REF_DIR)/netlist.log; echo "FAIL ref-netlist"; exit 1; }

ref-patterns: $(REF_PATTERNS)

$(REF_EXPORTER): $(REF_EXPORTER_SOURCES) dv/ref_cluster/wkl_ref_chains.h $(wildcard dv/model/*.h dv/tb/env.h)
	@mkdir -p $(REF_DIR)
	$(CXX) -std=c++17 -O2 -Idv/tb -Idv/model -Idv/ref_cluster -o $@ $(REF_EXPORTER_SOURCES)

$(REF_PATTERNS): $(REF_EXPORTER)
	$(REF_EXPORTER) --out $@ --reseed $(REF_RESEED)

fault-coverage: venv $(REF_NETLIST) $(REF_PATTERNS)
	$(REF_GRADE) --out $(REF_DIR)/coverage_r$(REF_RESEED) --cross-check 200 --targets

# The netlist check also runs the RTL capture test on the vectors it writes, so that
# the RTL, the netlist and the chain header are known to agree.
UNIT_TESTS += ref_cluster_netlist
REF_CAPTURE_DIR := $(REF_DIR)/capture

test-ref_cluster_netlist: venv $(REF_NETLIST) $(REF_PATTERNS)
	@mkdir -p $(REF_CAPTURE_DIR)
	$(REF_GRADE) --out $(REF_DIR)/netlist_check --count 64 --cross-check 12 \
	  --vectors $(REF_CAPTURE_DIR)/vectors.hex --label ref_cluster_netlist
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing --Mdir $(REF_CAPTURE_DIR) \
	  --top-module wkl_ref_capture_tb -f $(REF_FILELIST) $(REF_CHECKERS) dv/ref_cluster/wkl_ref_capture_tb.sv
	$(REF_CAPTURE_DIR)/Vwkl_ref_capture_tb $(VERILATOR_RUN_FLAGS) +vectors=$(REF_CAPTURE_DIR)/vectors.hex

# The same capture test on the simulation netlist, with the Yosys cell models, outside
# CI
REF_GATE_DIR := $(REF_DIR)/gate_capture
REF_GATE_MODELS := $(shell $(YOSYS)-config --datdir 2>/dev/null)/simcells.v

ref-gate-check: test-ref_cluster_netlist $(REF_SIM_NETLIST)
	@mkdir -p $(REF_GATE_DIR)
	@test -f $(REF_GATE_MODELS) || { echo "FAIL ref-gate-check: no Yosys cell models"; exit 1; }
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-fatal -Wno-lint -Wno-style --binary --timing \
	  --Mdir $(REF_GATE_DIR) --top-module wkl_ref_capture_tb dv/ref_cluster/wkl_ref_pkg.sv \
	  rtl/wkl_clock_gate.sv dv/ref_cluster/wkl_ref_scan_flop.sv dv/ref_cluster/wkl_ref_rf_array.sv \
	  dv/ref_cluster/wkl_ref_rf_macro.sv \
	  $(REF_GATE_MODELS) $(REF_SIM_NETLIST) dv/ref_cluster/wkl_ref_capture_tb.sv \
	  > $(REF_GATE_DIR)/build.log 2>&1 || { tail -n 30 $(REF_GATE_DIR)/build.log; exit 1; }
	$(REF_GATE_DIR)/Vwkl_ref_capture_tb $(VERILATOR_RUN_FLAGS) +vectors=$(REF_CAPTURE_DIR)/vectors.hex

# Functional test of the cluster: convolution rows through the PE column
UNIT_TESTS += ref_cluster_function
REF_FUNCTION_DIR := $(REF_DIR)/function

test-ref_cluster_function:
	@mkdir -p $(REF_FUNCTION_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing --Mdir $(REF_FUNCTION_DIR) \
	  --top-module wkl_ref_cluster_tb -f $(REF_FILELIST) $(REF_CHECKERS) dv/ref_cluster/wkl_ref_cluster_tb.sv
	$(REF_FUNCTION_DIR)/Vwkl_ref_cluster_tb $(VERILATOR_RUN_FLAGS) +seed=1
