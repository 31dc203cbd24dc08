# Layout of the hybrid build on ASAP7, unit by unit
# Both builds synthesize to well over 40,000 cells, so the stock flow lays out
# each flop-holding unit of the hybrid build on its own, from syn/config.mk
# (WKL_UNIT) and syn/constraints.sdc. Every run starts from a clean flow folder,
# so that a change to the RTL, the configuration or the SDC is never missed.
# A unit fails on any unrouted net, router DRC violation or negative setup or
# hold slack at either corner, and on a missing result or metric. The memory
# collar, which the integrator places outside the builds, is laid out at its
# largest size as unit collar.
PNR_UNITS := occ tap slice slice_shared seq regs cmp stimulus quiesce tester_io mbist fetch collar
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= $(shell nproc)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*) WKL_UNIT=$*

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-check-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@cat $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.txt) > $(PNR_DIR)/summary.txt
	@cat $(PNR_DIR)/summary.txt
	@! grep -qv ' PASS$$' $(PNR_DIR)/summary.txt || { echo "FAIL pnr: units above missed"; exit 1; }
	@echo "DONE pnr, summary in $(PNR_DIR)/summary.txt"

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$${FLOW_HOME:-}" && test -f "$${FLOW_HOME}/Makefile" \
	  || { echo "FAIL pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@rm -f $(PNR_DIR)/$*/summary.txt
	$(PNR_FLOW) clean_all > /dev/null
	TMPDIR=/tmp $(PNR_FLOW) NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "FAIL pnr $*: flow, log in $(PNR_DIR)/$*/flow.log"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check-$*

$(addprefix pnr-check-,$(PNR_UNITS)): pnr-check-%:
	@rm -f $(PNR_DIR)/$*/summary.txt
	@PNR_SUMMARY=$(abspath $(PNR_DIR)/$*/summary.txt) $(PNR_FLOW) \
	  RUN_SCRIPT=$(abspath syn/pnr/report.tcl) RUN_LOG_NAME_STEM=pnr_report run > $(PNR_DIR)/$*/report.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/$*/report.log; echo "FAIL pnr $*: report run, log in $(PNR_DIR)/$*/report.log"; exit 1; }
	@test -s $(PNR_DIR)/$*/summary.txt \
	  || { tail -n 30 $(PNR_DIR)/$*/report.log; echo "FAIL pnr $*: no summary from syn/pnr/report.tcl"; exit 1; }
	@cat $(PNR_DIR)/$*/summary.txt
	@grep -q ' PASS$$' $(PNR_DIR)/$*/summary.txt || { echo "FAIL pnr $*"; exit 1; }
