# Wakatipu-LBIST build and test targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := ci

# Tools
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp
PYTHON3 ?= python3

BUILD_DIR := build
VENV := $(BUILD_DIR)/venv
PYTHON := $(VENV)/bin/python
RESULTS_DIR := $(BUILD_DIR)/results

# Shipped builds and their file lists
BUILDS := wkl_lbist_insys wkl_lbist_hybrid
FILELIST_wkl_lbist_insys := rtl/wkl_insys.f
FILELIST_wkl_lbist_hybrid := rtl/wkl_hybrid.f

LINT_WAIVERS := rtl/lint/verilator_waivers.vlt
CHECKER_FILES := $(sort $(wildcard rtl/checkers/*.sv))

# Checkers whose bind target is in the file list $(1), so that a hybrid-only
# checker does not break the in-system build. One awk reads them all, because every
# make run of a test expands this, and three processes per checker took most of a second.
build_checkers = $(shell awk -v list=$(1) ' \
  BEGIN { while ((getline line < list) > 0) listed[line] = 1 } \
  FNR == 1 && NR > 1 { keep(checker, target) } \
  FNR == 1 { checker = FILENAME; target = "" } \
  target == "" && match($$0, /^bind [A-Za-z0-9_]*/) { target = substr($$0, 6, RLENGTH - 5) } \
  END { if (NR > 0) keep(checker, target) } \
  function keep(file, name) { if (name == "" || ("rtl/" name ".sv") in listed) print file }' \
  $(CHECKER_FILES))

# Verilator settings for every simulation
# Tests start from random flop and memory contents. The C++ build uses two jobs
# and the compiler's default target, never -march=native.
VERILATOR_SIM_FLAGS := --assert -x-initial unique -x-assign unique -j 2 $(LINT_WAIVERS)
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1
TEST_TIMEOUT := 900

# Compiler cache for the C++ of every Verilator build, kept in the build folder. The
# mutant copies share it through the environment, so each one recompiles only the
# files that its changed line touches.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

# Generated constant tables
TABLES_GENERATOR := scripts/gen_tables.py
CUBE_ENCODER := scripts/encode_cubes.py

.PHONY: ci lint elab test tables encode venv synth mutants coverage formal clean test-reset_crossing

# Lint and elaboration run side by side, and the tests after them
ci:
	@status=0; $(MAKE) --no-print-directory -k -j$(TEST_JOBS) -Otarget lint elab || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status

# Lint
# The collar ships beside the builds and is placed by the integrator, so it is
# linted and elaborated alone at its default, smallest and largest parameters.
COLLAR_FILES := rtl/wkl_pkg.sv rtl/wkl_mbist_collar.sv rtl/checkers/wkl_mbist_collar_checker.sv
COLLAR_PARAMS_default :=
COLLAR_PARAMS_smallest := DEPTH=2 WIDTH=1 SPARES=0 SINGLE_PORT=1
COLLAR_PARAMS_largest := DEPTH=4096 WIDTH=64 SPARES=4 WORDS_PER_ROW=16
COLLAR_LINT_SIZES := default smallest largest

# The controller is also linted and elaborated alone at the smallest, default and largest
# stage counts, since the builds hold it at their own parameter only
MBIST_FILES := rtl/wkl_pkg.sv rtl/wkl_fifo.sv rtl/wkl_mbist_march.sv rtl/wkl_mbist_log.sv \
  rtl/wkl_mbist_chain.sv rtl/wkl_mbist.sv
MBIST_CHECKERS := rtl/checkers/wkl_fifo_checker.sv rtl/checkers/wkl_mbist_checker.sv
MBIST_LINT_STAGES := 0 2 8

# The pattern fetch unit is linted and elaborated alone too, at the default size, at the
# smallest size of its proofs and at the widest address
FETCH_FILES := rtl/wkl_pkg.sv rtl/wkl_sync.sv rtl/wkl_reset_sync.sv rtl/wkl_fifo.sv rtl/wkl_regfile_1r1w.sv \
  rtl/wkl_fetch_drain.sv rtl/wkl_fetch_issue.sv rtl/wkl_fetch_check.sv rtl/wkl_fetch.sv
FETCH_CHECKERS := rtl/checkers/wkl_fifo_checker.sv rtl/checkers/wkl_regfile_checker.sv \
  rtl/checkers/wkl_fetch_checker.sv
FETCH_PARAMS_default :=
FETCH_PARAMS_small := ADDR_WIDTH=32 BUFFER_DEPTH=8 BURST_BEATS=4 BURSTS_OWED=2
FETCH_PARAMS_wide := ADDR_WIDTH=64
FETCH_LINT_SIZES := default small wide

lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-collar-,$(COLLAR_LINT_SIZES)) \
  $(addprefix lint-mbist-,$(MBIST_LINT_STAGES)) $(addprefix lint-fetch-,$(FETCH_LINT_SIZES))

lint-fetch-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module wkl_fetch \
	  $(addprefix -G,$(FETCH_PARAMS_$*)) $(FETCH_FILES) $(FETCH_CHECKERS)
	$(SLANG) -q -Werror --top wkl_fetch $(addprefix -G ,$(FETCH_PARAMS_$*)) $(FETCH_FILES) $(FETCH_CHECKERS)
	@echo "PASS lint wkl_fetch $*"

lint-mbist-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module wkl_mbist -GMBIST_STAGES=$* \
	  $(MBIST_FILES) $(MBIST_CHECKERS)
	$(SLANG) -q -Werror --top wkl_mbist -G MBIST_STAGES=$* $(MBIST_FILES) $(MBIST_CHECKERS)
	@echo "PASS lint wkl_mbist MBIST_STAGES=$*"

lint-collar-%:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module wkl_mbist_collar \
	  $(addprefix -G,$(COLLAR_PARAMS_$*)) $(COLLAR_FILES)
	$(SLANG) -q -Werror --top wkl_mbist_collar $(addprefix -G ,$(COLLAR_PARAMS_$*)) $(COLLAR_FILES)
	@echo "PASS lint wkl_mbist_collar $*"

lint-%:
	@test -f "$(FILELIST_$*)" || { echo "FAIL lint $*: file list '$(FILELIST_$*)' is missing"; exit 1; }
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $* -f $(FILELIST_$*) \
	  $(call build_checkers,$(FILELIST_$*))
	$(SLANG) -q -Werror --top $* -f $(FILELIST_$*) $(call build_checkers,$(FILELIST_$*))
	@echo "PASS lint $*"

# Elaboration
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-collar-,$(COLLAR_LINT_SIZES)) \
  $(addprefix elab-mbist-,$(MBIST_LINT_STAGES)) $(addprefix elab-fetch-,$(FETCH_LINT_SIZES))

elab-fetch-%:
	@mkdir -p $(BUILD_DIR)/elab/fetch_$*
	@{ $(foreach param,$(FETCH_PARAMS_$*),echo "-G $(param)";) printf '%s\n' $(FETCH_FILES); } \
	  > $(BUILD_DIR)/elab/wkl_fetch_$*.f
	ELAB_TOP=wkl_fetch ELAB_FILELIST=$(BUILD_DIR)/elab/wkl_fetch_$*.f \
	  ELAB_DIR=$(BUILD_DIR)/elab/fetch_$* TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/wkl_fetch_$*.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/wkl_fetch_$*.log; echo "FAIL elab wkl_fetch $*"; exit 1; }
	@echo "PASS elab wkl_fetch $*"

elab-mbist-%:
	@mkdir -p $(BUILD_DIR)/elab/mbist_$*
	@{ echo "-G MBIST_STAGES=$*"; printf '%s\n' $(MBIST_FILES); } > $(BUILD_DIR)/elab/wkl_mbist_$*.f
	ELAB_TOP=wkl_mbist ELAB_FILELIST=$(BUILD_DIR)/elab/wkl_mbist_$*.f \
	  ELAB_DIR=$(BUILD_DIR)/elab/mbist_$* TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/wkl_mbist_$*.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/wkl_mbist_$*.log; echo "FAIL elab wkl_mbist $*"; exit 1; }
	@echo "PASS elab wkl_mbist MBIST_STAGES=$*"

elab-collar-%:
	@mkdir -p $(BUILD_DIR)/elab/collar_$*
	@{ $(foreach param,$(COLLAR_PARAMS_$*),echo "-G $(param)";) cat rtl/wkl_mbist_collar.f; } \
	  > $(BUILD_DIR)/elab/wkl_mbist_collar_$*.f
	ELAB_TOP=wkl_mbist_collar ELAB_FILELIST=$(BUILD_DIR)/elab/wkl_mbist_collar_$*.f \
	  ELAB_DIR=$(BUILD_DIR)/elab/collar_$* TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/wkl_mbist_collar_$*.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/wkl_mbist_collar_$*.log; echo "FAIL elab wkl_mbist_collar $*"; exit 1; }
	@echo "PASS elab wkl_mbist_collar $*"

elab-%:
	@test -f "$(FILELIST_$*)" || { echo "FAIL elab $*: file list '$(FILELIST_$*)' is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/elab
	ELAB_TOP=$* ELAB_FILELIST=$(FILELIST_$*) ELAB_DIR=$(BUILD_DIR)/elab TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl \
	  || { tail -n 30 $(BUILD_DIR)/elab/$*.log; echo "FAIL elab $*"; exit 1; }
	@echo "PASS elab $*"

# Python environment
venv: $(VENV)/.installed

$(VENV)/.installed: scripts/requirements.txt
	rm -rf $(VENV)
	$(PYTHON3) -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r scripts/requirements.txt
	touch $@

# Constant tables for the RTL, the model and the specification, and the encoded
# cube cases that depend on them, regenerated in place
tables: venv
	@test -f $(TABLES_GENERATOR) || { echo "FAIL tables: $(TABLES_GENERATOR) is missing"; exit 1; }
	$(PYTHON) $(TABLES_GENERATOR)
	$(PYTHON) $(CUBE_ENCODER) --write-cases

# Encoding of random test cubes through the decompressor, outside CI because it needs
# about 23 CPU minutes. galois solves every cube on ENCODE_JOBS workers and the packed
# elimination must agree with it cube by cube. It fails below the target or on any
# disagreement.
ENCODE_JOBS ?= $(shell nproc)

encode: venv
	@test -f $(CUBE_ENCODER) || { echo "FAIL encode: $(CUBE_ENCODER) is missing"; exit 1; }
	@mkdir -p $(BUILD_DIR)/encode
	$(PYTHON) $(CUBE_ENCODER) --jobs $(ENCODE_JOBS) --fail-list $(BUILD_DIR)/encode/failing_cubes.txt

# Tests
# Every test is a target test-NAME that exits non-zero on failure and prints a
# line starting with PASS when it passes. scripts/run_tests.sh runs them in the
# order below and prints the summary.
GF2_TESTS := check_gf2

test-check_gf2: venv
	@test -f scripts/check_gf2.py || { echo "FAIL check_gf2: scripts/check_gf2.py is missing"; exit 1; }
	$(PYTHON) scripts/check_gf2.py

# Reset crossings of the pattern fetch unit, checked on its flattened netlist: no
# core side flop or port reads the bus reset or a flop on it except through the first
# stage of a synchronizer, and no drain stage flop reads a flop that the core reset
# clears
STRUCTURE_TESTS := reset_crossing
CROSSING_DIR := $(BUILD_DIR)/reset_crossing

test-reset_crossing:
	@test -f syn/reset_crossing.tcl || { echo "FAIL reset_crossing: syn/reset_crossing.tcl is missing"; exit 1; }
	@mkdir -p $(CROSSING_DIR)
	@rm -f $(CROSSING_DIR)/wkl_fetch.log
	@printf '%s\n' $(FETCH_FILES) > $(CROSSING_DIR)/wkl_fetch.f
	CROSSING_FILELIST=$(CROSSING_DIR)/wkl_fetch.f CROSSING_DIR=$(CROSSING_DIR) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(CROSSING_DIR)/wkl_fetch.log -c syn/reset_crossing.tcl \
	  || { echo "FAIL reset_crossing: log in $(CROSSING_DIR)/wkl_fetch.log"; exit 1; }
	@grep -q "RESET CROSSING PASS wkl_fetch" $(CROSSING_DIR)/wkl_fetch.log \
	  || { echo "FAIL reset_crossing: no verdict in $(CROSSING_DIR)/wkl_fetch.log"; exit 1; }
	@echo "PASS reset_crossing"

# Unit tests of the wrappers
FIFO_SOURCES := rtl/wkl_fifo.sv rtl/checkers/wkl_fifo_checker.sv dv/unit/wkl_fifo_tb.sv
REGFILE_SOURCES := rtl/wkl_regfile_1r1w.sv rtl/checkers/wkl_regfile_checker.sv dv/unit/wkl_regfile_tb.sv
CLOCK_GATE_SOURCES := rtl/wkl_clock_gate.sv dv/unit/wkl_clock_gate_tb.sv
SYNC_SOURCES := rtl/wkl_sync.sv rtl/wkl_reset_sync.sv dv/unit/wkl_sync_tb.sv

# $(1) test name, $(2) testbench top, $(3) options, $(4) sources
define verilator_unit_test
UNIT_TESTS += $(1)
test-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --binary --timing --Mdir $(BUILD_DIR)/$(1) \
	  --top-module $(2) $(3) $(4)
	$(BUILD_DIR)/$(1)/V$(2) $(VERILATOR_RUN_FLAGS)
endef

UNIT_TESTS :=
$(eval $(call verilator_unit_test,unit_fifo_64x8,wkl_fifo_tb,-GDEPTH=64 -GWIDTH=8,$(FIFO_SOURCES)))
$(eval $(call verilator_unit_test,unit_fifo_5x3,wkl_fifo_tb,-GDEPTH=5 -GWIDTH=3,$(FIFO_SOURCES)))
$(eval $(call verilator_unit_test,unit_fifo_1x4,wkl_fifo_tb,-GDEPTH=1 -GWIDTH=4,$(FIFO_SOURCES)))
$(eval $(call verilator_unit_test,unit_regfile_16x8,wkl_regfile_tb,-GDEPTH=16 -GWIDTH=8,$(REGFILE_SOURCES)))
$(eval $(call verilator_unit_test,unit_regfile_24x20,wkl_regfile_tb,-GDEPTH=24 -GWIDTH=20,$(REGFILE_SOURCES)))
$(eval $(call verilator_unit_test,unit_regfile_128x64,wkl_regfile_tb,-GDEPTH=128 -GWIDTH=64,$(REGFILE_SOURCES)))
$(eval $(call verilator_unit_test,unit_regfile_128x64_macro,wkl_regfile_tb,-GDEPTH=128 -GWIDTH=64 -DWKL_ASAP7,$(REGFILE_SOURCES) dv/models/fakeregfile_128x64.v))
$(eval $(call verilator_unit_test,unit_clock_gate,wkl_clock_gate_tb,,$(CLOCK_GATE_SOURCES)))
$(eval $(call verilator_unit_test,unit_sync,wkl_sync_tb,,$(SYNC_SOURCES)))

# Icarus runs the same testbenches with four-state values, so an X that leaves
# reset or reaches an output fails the comparison. It has no concurrent
# assertions, so the checkers are left out.
# $(1) test name, $(2) testbench top, $(3) options, $(4) sources
define icarus_unit_test
UNIT_TESTS += $(1)
test-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)
	$(IVERILOG) -g2012 -o $(BUILD_DIR)/$(1)/sim.vvp -s $(2) $(3) $(4)
	$(VVP) -n $(BUILD_DIR)/$(1)/sim.vvp
endef

$(eval $(call icarus_unit_test,unit_clock_gate_icarus,wkl_clock_gate_tb,,$(CLOCK_GATE_SOURCES)))
$(eval $(call icarus_unit_test,unit_sync_icarus,wkl_sync_tb,,$(SYNC_SOURCES)))
$(eval $(call icarus_unit_test,unit_fifo_64x8_icarus,wkl_fifo_tb,,rtl/wkl_fifo.sv dv/unit/wkl_fifo_tb.sv))
$(eval $(call icarus_unit_test,unit_regfile_128x64_macro_icarus,wkl_regfile_tb,-DWKL_ASAP7 -Pwkl_regfile_tb.DEPTH=128 -Pwkl_regfile_tb.WIDTH=64,rtl/wkl_regfile_1r1w.sv dv/models/fakeregfile_128x64.v dv/unit/wkl_regfile_tb.sv))

# Unit tests of other units add their names to UNIT_TESTS and their rules in
# dv/unit/*/unit.mk, and can use the two macros above.
include $(sort $(wildcard dv/unit/*/unit.mk))

# Reference PE cluster, its netlist and fault grading
include dv/ref_cluster/ref_cluster.mk

# Fault attribution on the reference cluster netlist
include dv/attrib/attrib.mk

# Top-level tests
# dv/tests.mk sets TOP_TESTS to the test names and gives a rule test-NAME for
# each one, built with VERILATOR_SIM_FLAGS and run with VERILATOR_RUN_FLAGS.
# Once the in-system top exists, a missing dv/tests.mk is a failure.
TOP_TESTS :=
ifneq ($(wildcard dv/tests.mk),)
include dv/tests.mk
else ifneq ($(wildcard rtl/wkl_lbist_insys.sv),)
TOP_TESTS := top_level_tests
test-top_level_tests:
	@echo "FAIL top_level_tests: dv/tests.mk is missing"
	@exit 1
endif

# Coverage and formal rules
include $(wildcard dv/coverage.mk formal/formal.mk)
include dv/gls/gls.mk
include syn/pnr.mk

# Mutants
# Every row of dv/mutants.tsv is a deliberate one-line RTL bug. The runner applies each
# one to its own copy of the repository and runs the test the row names. make mutants
# runs every row, and make test-mutants every row but the proven equivalent ones. make
# test runs those rows as one test for each test that they name (mutants_NAME), each
# with its own unmutated run, so that the time-out bounds a few builds and not all.
MUTANT_RUNNER = $(PYTHON3) scripts/run_mutants.py --jobs $(MUTANT_JOBS) --timeout 300
MUTANT_JOBS := 2
MUTANT_EQUIVALENT := M22 M40
MUTANT_ROWS := $(shell awk -F '\t' '$$1 ~ /^M[0-9]+$$/ { print $$1 ":" $$8 }' dv/mutants.tsv)
MUTANT_CI_ROWS := $(filter-out $(addsuffix :%,$(MUTANT_EQUIVALENT)),$(MUTANT_ROWS))
MUTANT_CI_IDS := $(foreach row,$(MUTANT_CI_ROWS),$(firstword $(subst :, ,$(row))))
mutant_ids = $(foreach row,$(filter %:$(1),$(MUTANT_CI_ROWS)),$(firstword $(subst :, ,$(row))))
MUTANT_TESTS := $(or $(addprefix mutants_,$(sort $(foreach row,$(MUTANT_CI_ROWS),$(lastword $(subst :, ,$(row)))))),mutants)

# The formal proofs and the coverage report are one test each once their rules are
# there
FORMAL_TESTS := $(if $(FORMAL_PROOFS),formal)
COVERAGE_TESTS := $(if $(wildcard dv/coverage.mk),coverage)

test-formal: formal

test-coverage: coverage

# make test runs every test as ci-NAME. The harness tests and the unit tests that count
# for coverage have their own ci-NAME in dv/coverage.mk, which runs them once on the
# coverage build, and the coverage report comes last and reads the data they left.
# Every other test runs as test-NAME.
ci-%: test-% ;

# ci-coverage needs a recipe of its own, or make takes the pattern rule above for it
# and runs the whole coverage flow a second time
ci-coverage:
	@$(MAKE) --no-print-directory coverage-report

# The longest runs start first, roughly in the order of their CPU time, then the other
# unit tests, which build their own testbench, and the short harness runs last, so that
# every core stays busy to the end
LONG_TESTS := $(filter session_full_%,$(TOP_TESTS)) $(filter attrib_%,$(UNIT_TESTS)) $(FORMAL_TESTS) \
  $(filter ref_cluster_netlist,$(UNIT_TESTS)) $(MUTANT_TESTS) \
  $(filter unit_datapath unit_tap_cdc unit_tap_cdc_seed9,$(UNIT_TESTS)) $(GF2_TESTS)
ALL_TESTS := $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(UNIT_TESTS) $(TOP_TESTS) $(HYBRID_TESTS) \
  $(STRUCTURE_TESTS))

# The top-level tests share the harness binaries, the coverage ones once dv/coverage.mk
# is there, so they are built before the tests start in parallel, one test per core.
# The reference cluster netlist and its pattern exporter are built there too, because
# ref_cluster_netlist and attrib_sample both read them.
TEST_BUILD := $(if $(COVERAGE_TESTS),coverage-build,tb-build)
TEST_SHARED_BUILD := $(REF_NETLIST) $(REF_PATTERNS)
TEST_JOBS ?= $(shell nproc)

test:
	@mkdir -p $(BUILD_DIR)
	@if [ -n "$(filter-out top_level_tests,$(TOP_TESTS))" ]; then \
	  $(MAKE) --no-print-directory -k -j2 $(TEST_BUILD) $(TEST_SHARED_BUILD) >$(BUILD_DIR)/tb-build.log 2>&1 \
	    || { tail -n 30 $(BUILD_DIR)/tb-build.log; echo "FAIL tb-build"; }; fi
	@$(if $(COVERAGE_TESTS),$(MAKE) --no-print-directory coverage-clean)
	@MAKE="$(MAKE)" TEST_MAKE_ARGS="TB_PREBUILT=1" TEST_TARGET_PREFIX=ci- RESULTS_DIR=$(RESULTS_DIR) \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) TEST_JOBS=$(TEST_JOBS) \
	  scripts/run_tests.sh $(ALL_TESTS) $(if $(COVERAGE_TESTS),--then $(COVERAGE_TESTS))

# Synthesis of both builds on ASAP7 and their pre-placement timing
# The flow runs from a clean synthesis stage every time, so that a change to
# the configuration or the SDC is never missed. Negative slack is printed, and
# a failed run, a missing report section or a merged stimulus register, MBIST
# command register, clock controller output stage or quiesce output copy fails the
# target.
SYN_DIR := $(BUILD_DIR)/syn
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_DIR)/$*) WKL_TOP=$*
SYN_SECTIONS := "Cell count:" "Area:" "Worst setup slack (WC):" \
  "Worst hold slack (BC):" "Ten worst setup paths (WC):" \
  "Ten worst setup paths between flops (WC):" "Stimulus register copies:" \
  "MBIST command register copies:" "Clock controller output stage copies:" \
  "Quiesce output copies:"
SYN_STIMULUS_COPIES := 17
SYN_COMMAND_COPIES := 17
SYN_OCC_COPIES := 17
SYN_QUIESCE_COPIES := 17

synth: $(addprefix synth-,$(BUILDS))

synth-%:
	@test -n "$${FLOW_HOME:-}" && test -f "$${FLOW_HOME}/Makefile" \
	  || { echo "FAIL synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@command -v sta > /dev/null || { echo "FAIL synth: sta is not on PATH"; exit 1; }
	@mkdir -p $(SYN_DIR)/$*
	@rm -f $(SYN_DIR)/$*/report.txt
	$(SYN_FLOW) clean_synth > /dev/null
	TMPDIR=/tmp $(SYN_FLOW) NUM_CORES=4 synth > $(SYN_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$*/flow.log; echo "FAIL synth $*: flow, log in $(SYN_DIR)/$*/flow.log"; exit 1; }
	WC_LIB_FILES="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	BC_LIB_FILES="$$($(SYN_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	SYN_NETLIST=$(SYN_DIR)/$*/results/asap7/$*/base/1_2_yosys.v SYN_SDC=syn/constraints.sdc \
	SYN_REPORT=$(SYN_DIR)/$*/report.txt SYN_TOP=$* \
	  sta -no_init -exit syn/report.tcl > $(SYN_DIR)/$*/sta.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$*/sta.log; echo "FAIL synth $*: timing run, log in $(SYN_DIR)/$*/sta.log"; exit 1; }
	@# Library warnings are expected, any other warning or error is a failure
	@if grep -E '^(Warning|Error)' $(SYN_DIR)/$*/sta.log | grep -vE '^Warning (1111|1212)\b'; then \
	  echo "FAIL synth $*: timing run reported the problems above"; exit 1; fi
	@for section in $(SYN_SECTIONS); do \
	  grep -qF "$$section" $(SYN_DIR)/$*/report.txt \
	    || { echo "FAIL synth $*: section '$$section' missing from $(SYN_DIR)/$*/report.txt"; exit 1; }; done
	@grep -qE '^ +-?[0-9.]+  \S+ -> \S+$$' $(SYN_DIR)/$*/report.txt \
	  || { echo "FAIL synth $*: no timed setup path in $(SYN_DIR)/$*/report.txt"; exit 1; }
	@sed -n '1,5p;/^Stimulus register copies:/p;/^MBIST command register copies:/p;/^Clock controller output stage copies:/p;/^Quiesce output copies:/p' \
	  $(SYN_DIR)/$*/report.txt
	@grep -qx "Stimulus register copies: $(SYN_STIMULUS_COPIES) of $(SYN_STIMULUS_COPIES) intact" $(SYN_DIR)/$*/report.txt \
	  || { echo "FAIL synth $*: stimulus register copies were merged"; exit 1; }
	@grep -qx "MBIST command register copies: $(SYN_COMMAND_COPIES) of $(SYN_COMMAND_COPIES) intact" $(SYN_DIR)/$*/report.txt \
	  || { echo "FAIL synth $*: MBIST command register copies were merged"; exit 1; }
	@grep -qx "Clock controller output stage copies: $(SYN_OCC_COPIES) of $(SYN_OCC_COPIES) intact" $(SYN_DIR)/$*/report.txt \
	  || { echo "FAIL synth $*: clock controller output stage copies were merged"; exit 1; }
	@grep -qx "Quiesce output copies: $(SYN_QUIESCE_COPIES) of $(SYN_QUIESCE_COPIES) intact" $(SYN_DIR)/$*/report.txt \
	  || { echo "FAIL synth $*: quiesce output copies were merged"; exit 1; }
	@awk '/^Worst (setup|hold) slack/ && $$(NF-1) < 0 \
	  { print "NEGATIVE SLACK: " $$0 }' $(SYN_DIR)/$*/report.txt
	@echo "DONE synth $*, report in $(SYN_DIR)/$*/report.txt"

# Synthesis of the memory collar alone at its largest size (4,096 words of 64 bits,
# four spares) through the layout unit collar of syn/config.mk, with the same
# checks as a build except those of the replicated copies, which it has none of.
# make gls runs the same recipe at the harness's collar sizes, each in a folder of its
# own, by setting the four SYN_COLLAR variables.
SYN_COLLAR_DIR := $(SYN_DIR)/collar
SYN_COLLAR_UNIT := collar
SYN_COLLAR_TOP := wkl_pnr_collar
SYN_COLLAR_PARAMS :=
SYN_COLLAR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_COLLAR_DIR)) WKL_UNIT=$(SYN_COLLAR_UNIT) \
  WKL_COLLAR_PARAMS="$(SYN_COLLAR_PARAMS)"

synth-collar:
	@test -n "$${FLOW_HOME:-}" && test -f "$${FLOW_HOME}/Makefile" \
	  || { echo "FAIL synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@command -v sta > /dev/null || { echo "FAIL synth: sta is not on PATH"; exit 1; }
	@mkdir -p $(SYN_COLLAR_DIR)
	@rm -f $(SYN_COLLAR_DIR)/report.txt
	$(SYN_COLLAR_FLOW) clean_synth > /dev/null
	TMPDIR=/tmp $(SYN_COLLAR_FLOW) NUM_CORES=2 synth > $(SYN_COLLAR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(SYN_COLLAR_DIR)/flow.log; echo "FAIL synth collar: flow, log in $(SYN_COLLAR_DIR)/flow.log"; exit 1; }
	WC_LIB_FILES="$$($(SYN_COLLAR_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	BC_LIB_FILES="$$($(SYN_COLLAR_FLOW) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	SYN_NETLIST=$(SYN_COLLAR_DIR)/results/asap7/$(SYN_COLLAR_TOP)/base/1_2_yosys.v SYN_SDC=syn/constraints.sdc \
	SYN_REPORT=$(SYN_COLLAR_DIR)/report.txt SYN_TOP=$(SYN_COLLAR_TOP) \
	  sta -no_init -exit syn/report.tcl > $(SYN_COLLAR_DIR)/sta.log 2>&1 \
	  || { tail -n 30 $(SYN_COLLAR_DIR)/sta.log; echo "FAIL synth collar: timing run, log in $(SYN_COLLAR_DIR)/sta.log"; exit 1; }
	@if grep -E '^(Warning|Error)' $(SYN_COLLAR_DIR)/sta.log | grep -vE '^Warning (1111|1212)\b'; then \
	  echo "FAIL synth collar: timing run reported the problems above"; exit 1; fi
	@for section in "Cell count:" "Area:" "Worst setup slack (WC):" "Worst hold slack (BC):" \
	  "Ten worst setup paths (WC):" "Ten worst setup paths between flops (WC):"; do \
	  grep -qF "$$section" $(SYN_COLLAR_DIR)/report.txt \
	    || { echo "FAIL synth collar: section '$$section' missing from $(SYN_COLLAR_DIR)/report.txt"; exit 1; }; done
	@grep -qE '^ +-?[0-9.]+  \S+ -> \S+$$' $(SYN_COLLAR_DIR)/report.txt \
	  || { echo "FAIL synth collar: no timed setup path in $(SYN_COLLAR_DIR)/report.txt"; exit 1; }
	@sed -n '1,5p' $(SYN_COLLAR_DIR)/report.txt
	@awk '/^Worst (setup|hold) slack/ && $$(NF-1) < 0 \
	  { print "NEGATIVE SLACK: " $$0 }' $(SYN_COLLAR_DIR)/report.txt
	@echo "DONE synth collar, report in $(SYN_COLLAR_DIR)/report.txt"

# Mutants
mutants:
	$(MUTANT_RUNNER) --work $(BUILD_DIR)/mutants/all

test-mutants:
	@test -n "$(MUTANT_CI_IDS)" || { echo "FAIL mutants: no rows in dv/mutants.tsv"; exit 1; }
	$(MUTANT_RUNNER) --work $(BUILD_DIR)/mutants/ci $(MUTANT_CI_IDS)

# make test runs one copy at a time. The unmutated copy then fills the compiler cache
# before the first mutant builds, and every mutant recompiles only what its line changed.
test-mutants_%: MUTANT_JOBS := 1
test-mutants_%:
	@test -n "$(call mutant_ids,$*)" || { echo "FAIL mutants_$*: no live row names $*"; exit 1; }
	$(MUTANT_RUNNER) --work $(BUILD_DIR)/mutants/ci/$* $(call mutant_ids,$*)

clean:
	rm -rf $(BUILD_DIR)
