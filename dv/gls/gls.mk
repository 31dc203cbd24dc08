# Simulation of the synthesized netlists of both builds, included by the Makefile
#
# make gls synthesizes the collar at the five sizes that the harness places and both
# builds, one synthesis at a time, then runs compare_one_fault, mbist_stuck_at and
# stored_smoke of the C++ harness on each build's netlist with the collar netlists in
# Verilator, and the reset check from unknown values on each build's netlist with the
# collar netlists in Icarus. It runs outside CI because the two builds take far longer
# to synthesize than CI allows.

GLS_DIR := $(BUILD_DIR)/gls
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# Verilator takes our own models of the flops and clock gates in place of the library's
# sequential file. It turns the library's UDP tables into blocking updates in no fixed
# order within a clock edge, so one flop can see its neighbour's new value. Icarus keeps
# the library models. A netlist with a sequential cell that our file lacks fails the
# Verilator build on the unknown module, and the cell must then be added there.
GLS_SEQ_MODELS := dv/gls/asap7_seq_models.v
GLS_VERILATOR_CELLS = $(filter-out $(wildcard $(GLS_CELL_DIR)/*_SEQ_RVT_*.v),$(GLS_CELLS)) $(GLS_SEQ_MODELS)
GLS_MACROS := dv/models/fakeregfile_128x64.v

# Collar netlists
# The harness places the collar at five sizes (dv/tb/wkl_tb_memories.sv), named here by
# depth and width. Each is synthesized once per run by the synth-collar recipe in a
# folder of its own, and its module is renamed per size, so that the five can share one
# simulation. dv/gls/wkl_gls_collar.sv takes the collar's module name and places the
# netlist whose parameters match, so the harness sources build unchanged. Both builds
# run with the collar netlists.
GLS_COLLAR_SIZES := 32x16 12x16 24x32 64x64 48x64
GLS_COLLAR_PARAMS_32x16 := DEPTH 32 WIDTH 16 SINGLE_PORT 0 WORDS_PER_ROW 2 SPARES 2 POSITION 0
GLS_COLLAR_PARAMS_12x16 := DEPTH 12 WIDTH 16 SINGLE_PORT 0 WORDS_PER_ROW 1 SPARES 0 POSITION 1
GLS_COLLAR_PARAMS_24x32 := DEPTH 24 WIDTH 32 SINGLE_PORT 0 WORDS_PER_ROW 4 SPARES 4 POSITION 2
GLS_COLLAR_PARAMS_64x64 := DEPTH 64 WIDTH 64 SINGLE_PORT 1 WORDS_PER_ROW 4 SPARES 2 POSITION 0
GLS_COLLAR_PARAMS_48x64 := DEPTH 48 WIDTH 64 SINGLE_PORT 1 WORDS_PER_ROW 8 SPARES 3 POSITION 3
GLS_COLLAR_SHIM := dv/gls/wkl_gls_collar.sv
GLS_COLLAR_NETLIST_DIR := $(GLS_DIR)/collars
GLS_COLLAR_NETLISTS := $(foreach size,$(GLS_COLLAR_SIZES),$(GLS_COLLAR_NETLIST_DIR)/wkl_gls_collar_$(size).v)
GLS_COLLAR_SV := rtl/wkl_pkg.sv $(GLS_COLLAR_SHIM) $(GLS_COLLAR_NETLISTS)

# The harness has no spare-word fault hooks on a collar netlist, and the collar checkers
# are left out with the rest of the assertions.
GLS_HARNESS_SV_wkl_lbist_insys := $(GLS_COLLAR_SV) $(TB_MBIST_MODELS) dv/tb/wkl_tb_insys.sv
GLS_HARNESS_SV_wkl_lbist_hybrid := $(GLS_COLLAR_SV) $(TB_MBIST_MODELS) dv/tb/wkl_tb_hybrid.sv
GLS_HARNESS_TOP_wkl_lbist_insys := wkl_tb_insys
GLS_HARNESS_TOP_wkl_lbist_hybrid := wkl_tb_hybrid
GLS_WAIVERS := dv/gls/gls_waivers.vlt

# The reset check places the collar netlists as the harness does, behind the harness's
# register stages
GLS_RESET_SV := $(GLS_COLLAR_SV) dv/tb/wkl_tb_stages.sv dv/gls/wkl_gls_reset_tb.sv

# Harness tests run on each netlist, and their sources, built alone into each binary.
# All three are plain tests, which the hybrid harness runs as well. The stored-pattern
# session reads its image through the harness's AXI memory.
GLS_SIM_TEST := compare_one_fault
GLS_MBIST_TEST := mbist_stuck_at
GLS_STORED_TEST := stored_smoke
GLS_TEST_SOURCES := dv/tests/compare_tests.cpp dv/tests/mbist_tests.cpp \
  dv/tests/stored_smoke_tests.cpp
GLS_HARNESS_SOURCES := $(sort $(wildcard dv/tb/*.cpp dv/model/*.cpp) $(GLS_TEST_SOURCES))

# The cell models trip many style and timing warnings that say nothing about the design.
# The generated C++ is compiled without optimization. Its functions run to about ten
# thousand lines each, gcc takes several times longer on them at -O1, and the test runs
# for seconds either way.
GLS_VERILATOR_FLAGS := -O2 -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
  -x-initial unique -x-assign unique -j 2 -DWKL_GLS_COLLARS
GLS_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2
GLS_CFLAGS_wkl_lbist_insys := -DWKL_MBIST_TB
GLS_CFLAGS_wkl_lbist_hybrid := -DWKL_HYBRID -DWKL_MBIST_TB
GLS_IVERILOG_FLAGS_wkl_lbist_insys :=
GLS_IVERILOG_FLAGS_wkl_lbist_hybrid := -DWKL_GLS_HYBRID

GLS_TESTS := $(foreach build,$(BUILDS),gls_sim_$(build) gls_mbist_$(build) gls_stored_$(build) \
  gls_reset_$(build))
GLS_TEST_TIMEOUT := 3600

.PHONY: gls gls-collars gls-build gls-tests

gls:
	$(MAKE) --no-print-directory gls-collars
	$(MAKE) --no-print-directory synth-wkl_lbist_insys
	$(MAKE) --no-print-directory synth-wkl_lbist_hybrid
	$(MAKE) --no-print-directory gls-build
	$(MAKE) --no-print-directory gls-tests

# The collar at every harness size, one after the other
gls-collars:
	for size in $(GLS_COLLAR_SIZES); do $(MAKE) --no-print-directory synth-collar-$$size; done

# The netlist tests alone, on netlists that make synth, make gls-collars or an earlier
# make gls has left. The binaries are built first, so that the time-out covers the runs
# only.
gls-build: $(foreach build,$(BUILDS),$(GLS_DIR)/$(build)/obj/wkl_gls_tb)

gls-tests:
	@MAKE="$(MAKE)" RESULTS_DIR=$(GLS_DIR)/results TEST_TIMEOUT=$(GLS_TEST_TIMEOUT) TEST_JOBS=1 \
	  scripts/run_tests.sh $(GLS_TESTS)

.PHONY: gls-check-cells
gls-check-cells:
	@test -n "$${FLOW_HOME:-}" && test -f "$(GLS_CELL_DIR)/empty.v" \
	  || { echo "FAIL gls: FLOW_HOME does not point to the OpenROAD flow with the ASAP7 cell models"; exit 1; }

# $(1) collar size
define gls_collar_rules
GLS_COLLAR_SYN_$(1) := $(BUILD_DIR)/syn/collar_$(1)
GLS_COLLAR_SYN_NETLIST_$(1) := $(BUILD_DIR)/syn/collar_$(1)/results/asap7/wkl_mbist_collar/base/1_2_yosys.v

.PHONY: synth-collar-$(1)
synth-collar-$(1):
	$(MAKE) --no-print-directory synth-collar SYN_COLLAR_DIR=$$(GLS_COLLAR_SYN_$(1)) SYN_COLLAR_UNIT=collar_sized \
	  SYN_COLLAR_TOP=wkl_mbist_collar SYN_COLLAR_PARAMS="$(GLS_COLLAR_PARAMS_$(1))"

$$(GLS_COLLAR_SYN_NETLIST_$(1)) $$(GLS_COLLAR_SYN_$(1))/report.txt:
	@echo "FAIL gls collar $(1): no $$@, run make synth-collar-$(1) or make gls"
	@exit 1

$(GLS_COLLAR_NETLIST_DIR)/wkl_gls_collar_$(1).v: $$(GLS_COLLAR_SYN_NETLIST_$(1)) $$(GLS_COLLAR_SYN_$(1))/report.txt
	@mkdir -p $$(@D)
	sed -e 's/^module wkl_mbist_collar(/module wkl_gls_collar_$(1)(/' $$< > $$@.tmp
	@test "$$$$(grep -c '^module ' $$@.tmp)" = 1 && grep -q '^module wkl_gls_collar_$(1)(' $$@.tmp \
	  || { rm -f $$@.tmp; echo "FAIL gls collar $(1): $$< is not the one module wkl_mbist_collar"; exit 1; }
	@mv $$@.tmp $$@
endef

$(foreach size,$(GLS_COLLAR_SIZES),$(eval $(call gls_collar_rules,$(size))))

# $(1) build
define gls_rules
GLS_NETLIST_$(1) := $(BUILD_DIR)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GLS_BIN_$(1) := $(GLS_DIR)/$(1)/obj/wkl_gls_tb

$$(GLS_NETLIST_$(1)):
	@echo "FAIL gls $(1): no netlist at $$@, run make synth-$(1) or make gls"
	@exit 1

$$(GLS_BIN_$(1)): $$(GLS_NETLIST_$(1)) $(GLS_MACROS) $(GLS_SEQ_MODELS) $(GLS_WAIVERS) \
  $(GLS_HARNESS_SV_$(1)) $(GLS_HARNESS_SOURCES) $(TB_HEADERS) dv/gls/gls.mk | gls-check-cells
	@mkdir -p $(GLS_DIR)/$(1)/obj
	@rm -f $$@
	$(VERILATOR) --cc --exe --build $(GLS_VERILATOR_FLAGS) \
	  --top-module $(GLS_HARNESS_TOP_$(1)) --prefix V$(1) --Mdir $(GLS_DIR)/$(1)/obj -o wkl_gls_tb \
	  -CFLAGS "-std=c++17 $(GLS_CFLAGS_$(1)) $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "$(GLS_CXX_OPT)" \
	  $(GLS_WAIVERS) $(GLS_HARNESS_SV_$(1)) $$(GLS_NETLIST_$(1)) $(GLS_MACROS) $$(GLS_VERILATOR_CELLS) \
	  $(abspath $(GLS_HARNESS_SOURCES)) \
	  > $(GLS_DIR)/$(1)/build.log 2>&1 \
	  || { grep -E '^%Error' $(GLS_DIR)/$(1)/build.log | head -n 20; tail -n 20 $(GLS_DIR)/$(1)/build.log; \
	       echo "FAIL gls $(1): Verilator build, log in $(GLS_DIR)/$(1)/build.log"; exit 1; }

.PHONY: test-gls_sim_$(1) test-gls_mbist_$(1) test-gls_stored_$(1) test-gls_reset_$(1)
test-gls_sim_$(1): $$(GLS_BIN_$(1))
	$$(GLS_BIN_$(1)) +test=$(GLS_SIM_TEST) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS)
	@echo "PASS gls_sim_$(1): $(GLS_SIM_TEST) on the synthesized netlist"

test-gls_mbist_$(1): $$(GLS_BIN_$(1))
	$$(GLS_BIN_$(1)) +test=$(GLS_MBIST_TEST) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS)
	@echo "PASS gls_mbist_$(1): $(GLS_MBIST_TEST) on the synthesized netlist"

test-gls_stored_$(1): $$(GLS_BIN_$(1))
	$$(GLS_BIN_$(1)) +test=$(GLS_STORED_TEST) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS)
	@echo "PASS gls_stored_$(1): $(GLS_STORED_TEST) on the synthesized netlist"

# Icarus starts every net at X, and the run takes no initial values from anywhere.
test-gls_reset_$(1): $$(GLS_NETLIST_$(1)) $(GLS_MACROS) $(GLS_RESET_SV) | gls-check-cells
	@mkdir -p $(GLS_DIR)/$(1)
	$(IVERILOG) -g2012 -o $(GLS_DIR)/$(1)/reset.vvp -s wkl_gls_reset_tb $(GLS_IVERILOG_FLAGS_$(1)) \
	  $(GLS_RESET_SV) $$(GLS_NETLIST_$(1)) $(GLS_MACROS) $$(GLS_CELLS) \
	  > $(GLS_DIR)/$(1)/reset_build.log 2>&1 \
	  || { tail -n 30 $(GLS_DIR)/$(1)/reset_build.log; echo "FAIL gls_reset_$(1): Icarus build"; exit 1; }
	$(VVP) -n $(GLS_DIR)/$(1)/reset.vvp
endef

$(foreach build,$(BUILDS),$(eval $(call gls_rules,$(build))))
