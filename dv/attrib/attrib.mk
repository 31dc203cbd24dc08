# Fault attribution on the reference cluster netlist, included by the Makefile

ATTRIB_DIR := $(BUILD_DIR)/attrib
ATTRIB_SEED ?= 1
ATTRIB_FAULTS ?= 2000
ATTRIB_SHARDS ?= 2
ATTRIB_SETUP = PYTHONHASHSEED=0 PYTHONDONTWRITEBYTECODE=1 NUMBA_CACHE_DIR=$(abspath $(ATTRIB_DIR))/numba \
  $(PYTHON) dv/attrib/attrib_faults.py --chains dv/ref_cluster/wkl_ref_chains.h --seed $(ATTRIB_SEED)
ATTRIB_RUN_FLAGS = +seed=$(ATTRIB_SEED) $(VERILATOR_RUN_FLAGS)

# Harness around the top with the netlist, Verilated under the in-system top's class
# name so that the harness sources build unchanged
ATTRIB_MODELS := dv/ref_cluster/wkl_ref_pkg.sv dv/ref_cluster/wkl_ref_scan_flop.sv \
  dv/ref_cluster/wkl_ref_rf_array.sv dv/ref_cluster/wkl_ref_rf_macro.sv
ATTRIB_GATE_MODELS = $(shell $(YOSYS)-config --datdir)/simcells.v
ATTRIB_TB_SOURCES := $(sort $(wildcard dv/tb/*.cpp dv/model/*.cpp)) dv/attrib/wkl_attrib_tests.cpp
ATTRIB_TB_HEADERS := $(wildcard dv/tb/*.h dv/model/*.h dv/tests/session_util.h sw/*.h) \
  dv/ref_cluster/wkl_ref_chains.h
ATTRIB_TB_INCLUDES := $(abspath dv/tb dv/model dv/tests dv/ref_cluster sw)
ATTRIB_RTL := $(shell sed -e 's/\/\/.*//' -e 's/\#.*//' rtl/wkl_insys.f 2>/dev/null | grep -v '^[[:space:]]*[-+]')

# The slow code only sets up the netlist's state, once, so it is built without
# optimization. An -O in CFLAGS would override OPT_SLOW, since it comes later on the
# compiler's command line.
# $(1) folder holding wkl_attrib_cluster.v
define attrib_harness
$(1)/obj/wkl_attrib_tb: $(1)/wkl_attrib_cluster.v dv/attrib/wkl_attrib_top.sv $(ATTRIB_MODELS) rtl/wkl_insys.f \
  $(ATTRIB_RTL) $(ATTRIB_TB_SOURCES) $(ATTRIB_TB_HEADERS) dv/attrib/attrib.mk
	@mkdir -p $(1)/obj
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -O2 -Wno-fatal \
	  --top-module wkl_attrib_top --prefix Vwkl_lbist_insys --Mdir $(1)/obj -o wkl_attrib_tb \
	  -CFLAGS "-std=c++17 $(addprefix -I,$(ATTRIB_TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  -f rtl/wkl_insys.f $(call build_checkers,rtl/wkl_insys.f) $(ATTRIB_MODELS) $(ATTRIB_GATE_MODELS) \
	  $(1)/wkl_attrib_cluster.v dv/attrib/wkl_attrib_top.sv $(abspath $(ATTRIB_TB_SOURCES)) \
	  > $(1)/obj/build.log 2>&1 || { tail -n 30 $(1)/obj/build.log; echo "FAIL attribution harness build"; exit 1; }
endef

# Sample for make test
# Twelve faults first detected within 256 patterns, three per interval, graded here
# with the coverage run's kernel. The netlist and the pattern exporter are those of the
# reference cluster tests. make test builds them before any test starts, so that this
# test and ref_cluster_netlist never build them side by side.
ATTRIB_CI := $(ATTRIB_DIR)/ci

$(ATTRIB_CI)/patterns.bin: $(REF_EXPORTER)
	@mkdir -p $(ATTRIB_CI)
	$(REF_EXPORTER) --out $@ --patterns 320 --reseed 0

$(ATTRIB_CI)/wkl_attrib_cluster.v: dv/attrib/attrib_faults.py dv/ref_cluster/ref_faultsim.py \
  dv/ref_cluster/wkl_ref_chains.h $(REF_NETLIST) $(REF_SIM_NETLIST) $(ATTRIB_CI)/patterns.bin | venv
	$(ATTRIB_SETUP) --netlist $(REF_NETLIST) --sim-netlist $(REF_SIM_NETLIST) \
	  --patterns $(ATTRIB_CI)/patterns.bin --out $(ATTRIB_CI) --grade 256 --faults 12

$(eval $(call attrib_harness,$(ATTRIB_CI)))

UNIT_TESTS += attrib_sample

test-attrib_sample: $(ATTRIB_CI)/obj/wkl_attrib_tb
	$(ATTRIB_CI)/obj/wkl_attrib_tb +test=attribution $(ATTRIB_RUN_FLAGS) \
	  +attrib_faults=$(ATTRIB_CI)/faults.txt +attrib_captures=$(ATTRIB_CI)/captures.bin

# Full measurement outside CI
# A fixed random sample of the faults that make fault-coverage detects, run in shards
# side by side, which fails below the target
ATTRIB_FULL := $(ATTRIB_DIR)/full
ATTRIB_FIRST_DETECT := $(REF_DIR)/coverage_r$(REF_RESEED)/first_detect.txt

.PHONY: attribution

$(ATTRIB_FIRST_DETECT): $(REF_NETLIST) $(REF_PATTERNS)
	$(MAKE) --no-print-directory fault-coverage

$(ATTRIB_FULL)/wkl_attrib_cluster.v: dv/attrib/attrib_faults.py dv/ref_cluster/ref_faultsim.py \
  dv/ref_cluster/wkl_ref_chains.h $(ATTRIB_FIRST_DETECT) | venv
	$(ATTRIB_SETUP) --netlist $(REF_NETLIST) --sim-netlist $(REF_SIM_NETLIST) --patterns $(REF_PATTERNS) \
	  --out $(ATTRIB_FULL) --first-detect $(ATTRIB_FIRST_DETECT) --faults $(ATTRIB_FAULTS) --full-control

$(eval $(call attrib_harness,$(ATTRIB_FULL)))

attribution: $(ATTRIB_FULL)/obj/wkl_attrib_tb
	@for shard in $$(seq 0 $$(($(ATTRIB_SHARDS) - 1))); do \
	  $(ATTRIB_FULL)/obj/wkl_attrib_tb +test=attribution $(ATTRIB_RUN_FLAGS) \
	    +attrib_faults=$(ATTRIB_FULL)/faults.txt +attrib_captures=$(ATTRIB_FULL)/captures.bin \
	    +attrib_shard=$$shard/$(ATTRIB_SHARDS) > $(ATTRIB_FULL)/shard$$shard.log 2>&1 & \
	done; wait
	@grep -h -e 'MISS' -e 'control' $(ATTRIB_FULL)/shard*.log || true
	@awk '/faults attributed to the right cluster/ { attributed += $$2; runs += $$4; shards++ } \
	  END { if (shards != $(ATTRIB_SHARDS)) { print "FAIL attribution: " shards " of $(ATTRIB_SHARDS) shards finished"; exit 1 } \
	        percent = 100 * attributed / runs; \
	        printf "%d of %d detected faults attributed to the right cluster and interval (%.2f%%, target 98%%)\n", \
	          attributed, runs, percent; \
	        if (percent < 98) { print "FAIL attribution"; exit 1 } }' $(ATTRIB_FULL)/shard*.log
	@if grep -h '^FAIL' $(ATTRIB_FULL)/shard*.log | grep -v 'attribution below the target'; then \
	  echo "FAIL attribution"; exit 1; fi
	@echo "PASS attribution"
