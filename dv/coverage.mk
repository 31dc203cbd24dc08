# Line and branch coverage of the RTL, included by the Makefile
#
# Verilator puts a line point on every procedural block and a branch point on both
# arms of every if and ?:. A file of instances and plain assignments has no points.

VERILATOR_COVERAGE ?= verilator_coverage

COV_DIR := $(BUILD_DIR)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_BIN := $(COV_OBJ)/wkl_tb
COV_HYBRID_OBJ := $(COV_DIR)/obj_hybrid
COV_HYBRID_BIN := $(COV_HYBRID_OBJ)/wkl_tb_hybrid
COV_DATA := $(COV_DIR)/data
COV_LOGS := $(COV_DIR)/logs
COV_MERGED := $(COV_DIR)/merged.dat
COV_INFO := $(COV_DIR)/coverage.info
COV_REPORT := $(COV_DIR)/report.txt
COV_POINTS_REPORT := $(COV_DIR)/cover_points.txt
COV_TARGET := 90
COV_JOBS ?= 4
COV_BUILD_JOBS ?= 2

COV_FLAGS := --coverage-line --coverage-user
COV_WAIVERS := dv/coverage/coverage_waivers.vlt
COV_WRITER := dv/coverage/wkl_coverage_writer.sv
COV_WRITER_CPP := dv/coverage/wkl_coverage_writer.cpp

# lbist_checker simulates the port checker alone. The model checks, chain_model,
# macro_model_faults, axi_slave_model and stored_model_reference build no RTL, and
# the reference cluster tests build only the cluster in dv/, so none of them has
# coverage to give. attrib_sample runs short sessions around the cluster netlist in a
# harness of its own without the coverage writer, and so do the collar runs of
# unit_memories and the stage-count runs of mbist_stages_kK and
# mbist_hybrid_stages_kK.
COV_SKIPPED := lbist_checker model_cycle_reference chain_model comp_model_reference macro_model_faults \
  axi_slave_model image_model_example stored_model_reference unit_memories_k0 unit_memories_k8 \
  $(TB_STAGE_TESTS) mbist_model_reference ref_cluster_netlist ref_cluster_function attrib_sample
COV_TOP_TESTS := $(filter-out $(COV_SKIPPED),$(TB_TESTS))
COV_HYBRID_TESTS := $(filter-out $(COV_SKIPPED),$(HYBRID_TESTS))

# Icarus runs have no coverage, so only the Verilator unit tests count
COV_UNIT_TESTS := $(filter-out %_icarus $(COV_SKIPPED),$(UNIT_TESTS))

# A test on the known-issues list still runs. Its failure does not fail the target,
# and its data counts when the run ended by itself, so a time-out or a crash adds
# nothing.
COV_KNOWN := $(shell sed -n 's/^\([A-Za-z0-9_]*\)[[:space:]].*/\1/p' dv/known_issues.txt 2>/dev/null)

# Unit runs go first, because each builds its own testbench and those builds take
# longer than most top-level runs
COV_RUNS := $(addprefix coverage-unit-,$(COV_UNIT_TESTS)) \
  $(addprefix coverage-hybrid-,$(COV_HYBRID_TESTS)) $(addprefix coverage-top-,$(COV_TOP_TESTS))

# make test runs every harness test and every counted unit test once, here, and takes
# its verdict from the same run. The harness tests without coverage run on the coverage
# harness too, so that make test builds no other, and their data is not merged.
COV_CI_TESTS := $(TB_TESTS) $(HYBRID_TESTS) $(COV_UNIT_TESTS)

.PHONY: coverage coverage-build coverage-runs coverage-report coverage-clean \
  $(COV_RUNS) $(addprefix ci-,$(COV_CI_TESTS))

# The harness is built as for the plain binaries, with the coverage counters and the
# writer. The slow code runs once, at start-up, and holds the set-up of every coverage
# point, which takes minutes to compile at -O1, so it is built without optimization.
$(COV_BIN): $(TB_FILELISTS) $(TB_RTL) $(TB_CHECKERS) $(TB_HARNESS_SV) $(TB_SOURCES) $(TB_HEADERS) \
  $(COV_WAIVERS) $(COV_WRITER) $(COV_WRITER_CPP) dv/tests.mk dv/coverage.mk
	@mkdir -p $(COV_OBJ)
	@rm -f $@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) $(COV_WAIVERS) -O2 -Wno-fatal \
	  --top-module wkl_tb_insys --prefix Vwkl_lbist_insys --Mdir $(COV_OBJ) -o wkl_tb \
	  -CFLAGS "-std=c++17 -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  $(addprefix -f ,$(TB_FILELISTS)) $(TB_CHECKERS) $(TB_HARNESS_SV) $(COV_WRITER) \
	  $(abspath $(TB_SOURCES) $(COV_WRITER_CPP))
	@touch $@

$(COV_HYBRID_BIN): $(TBH_FILELISTS) $(TBH_RTL) $(TBH_CHECKERS) $(TBH_HARNESS_SV) $(TBH_SOURCES) $(TB_HEADERS) \
  $(COV_WAIVERS) $(COV_WRITER) $(COV_WRITER_CPP) dv/tests.mk dv/coverage.mk
	@mkdir -p $(COV_HYBRID_OBJ)
	@rm -f $@
	$(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) $(COV_FLAGS) $(COV_WAIVERS) -O2 -Wno-fatal \
	  --top-module wkl_tb_hybrid --prefix Vwkl_lbist_hybrid --Mdir $(COV_HYBRID_OBJ) -o wkl_tb_hybrid \
	  -DWKL_COVERAGE_HYBRID -CFLAGS "-std=c++17 -DWKL_HYBRID -DWKL_MBIST_TB $(addprefix -I,$(TB_INCLUDES))" \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" \
	  $(addprefix -f ,$(TBH_FILELISTS)) $(TBH_CHECKERS) $(TBH_HARNESS_SV) $(COV_WRITER) \
	  $(abspath $(TBH_SOURCES) $(COV_WRITER_CPP))
	@touch $@

coverage-build: $(COV_BIN) $(COV_HYBRID_BIN)

coverage-clean:
	@rm -rf $(COV_DATA) $(COV_LOGS) $(COV_DIR)/annotated
	@rm -f $(COV_DIR)/*.dat $(COV_DIR)/*.info $(COV_DIR)/*.txt

# Every run leaves its log, its data in a folder of its own and a verdict, and never
# stops the others. The verdict is pass, fail, known (a listed test that failed but
# ended by itself, data kept) or known-incomplete (a listed test that timed out or
# crashed, data dropped).
# $(1) run name, $(2) test name, $(3) command
define coverage_run
coverage-$(1):
	@rm -rf $(COV_DATA)/$(1) $(COV_LOGS)/$(1).verdict
	@mkdir -p $(COV_DATA)/$(1) $(COV_LOGS)
	@status=0; timeout $(TEST_TIMEOUT) $(3) > $(COV_LOGS)/$(1).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q '^PASS' $(COV_LOGS)/$(1).log && ! grep -q '^FAIL' $(COV_LOGS)/$(1).log; then \
	  verdict=pass; echo "  ran $(1)"; \
	elif [ -z "$(filter $(2),$(COV_KNOWN))" ]; then \
	  verdict=fail; echo "  FAIL $(1), log in $(COV_LOGS)/$(1).log"; \
	elif [ $$$$status -ne 124 ] && [ $$$$status -lt 128 ] && grep -q '^FAIL' $(COV_LOGS)/$(1).log; then \
	  verdict=known; echo "  known issue $(1) failed, its data is kept"; \
	else \
	  verdict=known-incomplete; rm -rf $(COV_DATA)/$(1); \
	  echo "  known issue $(1) did not complete (exit status $$$$status), its data is dropped"; fi; \
	echo $$$$verdict > $(COV_LOGS)/$(1).verdict

# The same run as a test of make test: the run's own output, and its verdict as the
# exit status
ci-$(2): coverage-$(1)
	@cat $(COV_LOGS)/$(1).log
	@test "$$$$(cat $(COV_LOGS)/$(1).verdict)" = pass
endef

# make test builds both harnesses before any run starts (TB_PREBUILT=1)
ifeq ($(TB_PREBUILT),1)
COV_TEST_DEPS :=
COV_HYBRID_TEST_DEPS :=
else
COV_TEST_DEPS := $(COV_BIN)
COV_HYBRID_TEST_DEPS := $(COV_HYBRID_BIN)
endif

$(foreach name,$(TB_TESTS),$(eval $(call coverage_run,top-$(name),$(name),\
  $(COV_BIN) +test=$(name) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS) \
  +verilator+coverage+file+$(COV_DATA)/top-$(name)/coverage.dat)))
$(addprefix coverage-top-,$(TB_TESTS)): $(COV_TEST_DEPS)

$(foreach name,$(HYBRID_TESTS),$(eval $(call coverage_run,hybrid-$(name),$(name),\
  $(COV_HYBRID_BIN) +test=$(name) +seed=$(TB_SEED) $(VERILATOR_RUN_FLAGS) \
  +verilator+coverage+file+$(COV_DATA)/hybrid-$(name)/coverage.dat)))
$(addprefix coverage-hybrid-,$(HYBRID_TESTS)): $(COV_HYBRID_TEST_DEPS)

# Unit tests go through their own make rules, with the build folder and the flags
# overridden, so that each one is built here with the counters on. Most of their
# simulations take seconds and the C++ compile most of the time, so the C++ is not
# optimized. The TAP crossing's random runs simulate for a minute or more at -O0, and
# -O1 saves more there than it adds to the compile.
COV_UNIT_OPTIMIZED := unit_tap_cdc unit_tap_cdc_seed9
cov_unit_opt = $(if $(filter $(1),$(COV_UNIT_OPTIMIZED)),-O1,-O0)

$(foreach name,$(COV_UNIT_TESTS),$(eval $(call coverage_run,unit-$(name),$(name),\
  $(MAKE) --no-print-directory BUILD_DIR=$(COV_DIR)/unit OPT_FAST=$(call cov_unit_opt,$(name)) \
  OPT_SLOW=$(call cov_unit_opt,$(name)) OPT_GLOBAL=$(call cov_unit_opt,$(name)) \
  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS) $(COV_FLAGS) $(COV_WAIVERS)" \
  VERILATOR_RUN_FLAGS="$(VERILATOR_RUN_FLAGS) +verilator+coverage+file+$(COV_DATA)/unit-$(name)/coverage.dat" \
  test-$(name))))

coverage-runs: $(COV_RUNS)

# Only the data of the counted runs is merged
COV_RUN_DATA := $(foreach run,$(COV_RUNS:coverage-%=%),$(COV_DATA)/$(run)/*.dat)

# Summary per RTL file. Lines come from the lcov file, since its DA records name
# source lines. Branches come from the v_branch points of the merged data, because the
# lcov writer also lists the block points of any line that holds several. A line or a
# branch counts once however many parameterized copies of its module were built, and
# is hit if any copy hit it. With missed_file set, the missed lines and the source lines
# of the missed branches of every file go there as ranges.
define COV_SUMMARY
/^SF:/ { file = substr($$0, 4); keep = (file ~ /^rtl\/[^\/]*\.sv$$/); next }
/^DA:/ && keep { split(substr($$0, 4), field, ","); key = file SUBSEP field[1]
  if (!(key in line)) { lines[file]++; line[key] = 0 }
  if (field[2] > 0 && !line[key]) { line[key] = 1; lines_hit[file]++ }
  next }
/^C '/ { text = $$0; count = text; sub(/.*' /, "", count); sub(/^C '/, "", text); sub(/' [0-9]+$$/, "", text)
  parts = split(text, part, "\001"); delete field
  for (i = 1; i <= parts; i++) { split(part[i], pair, "\002"); field[pair[1]] = pair[2] }
  if (field["f"] !~ /^rtl\/[^\/]*\.sv$$/ || field["page"] !~ /^v_branch\//) next
  key = field["f"] SUBSEP field["l"] SUBSEP field["n"] SUBSEP field["o"]
  if (!(key in branch)) { branches[field["f"]]++; branch[key] = 0 }
  if (count + 0 > 0 && !branch[key]) { branch[key] = 1; branches_hit[field["f"]]++ }
  next }
function percent(hit, total) { return total == 0 ? "-" : sprintf("%.1f", 100 * hit / total) }
function ranges(text,   count, value, i, j, swap, out, first) {
  count = split(text, value, " ")
  for (i = 1; i <= count; i++) value[i] += 0
  for (i = 2; i <= count; i++) for (j = i; j > 1 && value[j-1] > value[j]; j--) {
    swap = value[j]; value[j] = value[j-1]; value[j-1] = swap }
  out = ""
  for (i = 1; i <= count; i++) {
    if (i > 1 && value[i] == value[i-1]) continue
    first = value[i]
    while (i < count && value[i+1] <= value[i] + 1) i++
    out = out (out == "" ? "" : ", ") (value[i] == first ? first : first "-" value[i]) }
  return out }
END {
  printf "%-28s %7s %7s %7s %9s %9s %9s\n", "file", "lines", "hit", "line %", "branches", "hit", "branch %"
  count = 0
  for (file in lines) names[++count] = file
  for (i = 2; i <= count; i++) for (j = i; j > 1 && names[j-1] > names[j]; j--) {
    swap = names[j]; names[j] = names[j-1]; names[j-1] = swap }
  for (i = 1; i <= count; i++) { file = names[i]
    printf "%-28s %7d %7d %7s %9d %9d %9s\n", file, lines[file], lines_hit[file],
      percent(lines_hit[file], lines[file]), branches[file], branches_hit[file],
      percent(branches_hit[file], branches[file])
    total_lines += lines[file]; total_lines_hit += lines_hit[file]
    total_branches += branches[file]; total_branches_hit += branches_hit[file] }
  printf "%-28s %7d %7d %7s %9d %9d %9s\n", "total", total_lines, total_lines_hit,
    percent(total_lines_hit, total_lines), total_branches, total_branches_hit,
    percent(total_branches_hit, total_branches)
  if (missed_file == "") exit
  for (key in line) if (!line[key]) { split(key, where, SUBSEP); missed_lines[where[1]] = missed_lines[where[1]] " " where[2] }
  for (key in branch) if (!branch[key]) { split(key, where, SUBSEP); missed_branches[where[1]] = missed_branches[where[1]] " " where[2] }
  printf "" > missed_file
  for (i = 1; i <= count; i++) { file = names[i]
    if (file in missed_lines) printf "%s lines %s\n", file, ranges(missed_lines[file]) > missed_file
    if (file in missed_branches) printf "%s branches on lines %s\n", file, ranges(missed_branches[file]) > missed_file }
}
endef
export COV_SUMMARY

# Cover points, from the v_user points of the merged data. A point is named by its
# label and counts once, hit if any run hit it.
define COV_POINTS
/^C '/ { text = $$0; count = text; sub(/.*' /, "", count); sub(/^C '/, "", text); sub(/' [0-9]+$$/, "", text)
  parts = split(text, part, "\001"); delete field
  for (i = 1; i <= parts; i++) { split(part[i], pair, "\002"); field[pair[1]] = pair[2] }
  if (field["page"] !~ /^v_user\//) next
  name = field["o"]; sub(/.*\./, "", name)
  key = name " (" field["f"] ":" field["l"] ")"
  if (!(key in hits)) { names[++total] = key; hits[key] = 0 }
  hits[key] += count
  next }
END {
  for (i = 2; i <= total; i++) for (j = i; j > 1 && names[j-1] > names[j]; j--) {
    swap = names[j]; names[j] = names[j-1]; names[j-1] = swap }
  for (i = 1; i <= total; i++) {
    status = hits[names[i]] > 0 ? "hit" : "missed"
    printf "%-60s %10d %s\n", names[i], hits[names[i]], status
    if (status == "hit") hit++ }
  printf "cover points: %d, hit %d, missed %d\n", total, hit, total - hit
}
endef
export COV_POINTS

# A failed or missing run, a missing file or a figure under the target fails the
# target, and the figures are printed either way.
coverage: coverage-clean
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory -j$(COV_BUILD_JOBS) coverage-build > $(COV_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(COV_DIR)/build.log; echo "FAIL coverage: harness build, log in $(COV_DIR)/build.log"; exit 1; }
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@# A failed run is reported at the end, after the figures of the runs that worked
	@# Known issues are listed on their own and fail nothing
	@rm -f $(COV_DIR)/known_runs.txt; touch $(COV_DIR)/known_runs.txt
	@# A listed test whose run was stopped from outside left no verdict, and counts as
	@# one that did not complete
	@for run in $(COV_RUNS:coverage-%=%); do \
	  verdict=$$(cat $(COV_LOGS)/$$run.verdict 2>/dev/null || echo missing); \
	  if [ $$verdict = missing ] && [[ " $(COV_KNOWN) " == *" $${run#*-} "* ]]; then \
	    verdict=known-incomplete; rm -rf $(COV_DATA)/$$run; fi; \
	  case $$verdict in \
	    pass) if ! ls $(COV_DATA)/$$run/*.dat > /dev/null 2>&1; then echo "FAIL coverage: run $$run wrote no coverage data"; fi ;; \
	    known) if ls $(COV_DATA)/$$run/*.dat > /dev/null 2>&1; then echo "known issue $$run failed, data merged"; \
	      else echo "known issue $$run failed and wrote no data"; fi >> $(COV_DIR)/known_runs.txt ;; \
	    known-incomplete) echo "known issue $$run did not complete, data not merged" >> $(COV_DIR)/known_runs.txt ;; \
	    *) echo "FAIL coverage: run $$run $$verdict" ;; \
	  esac; \
	done > $(COV_DIR)/run_failures.txt
	@# A waiver whose line has moved would hide a live line
	@awk '/^\/\/ at [0-9]+: / { line = $$3 + 0; text = $$0; sub(/^\/\/ at [0-9]+: /, "", text); next } \
	  /^coverage_off/ { file = $$3; gsub(/"|\*/, "", file); actual = ""; \
	    for (n = 1; (getline source < file) > 0; n++) if (n == line) actual = source; close(file); \
	    gsub(/^[ \t]+|[ \t]+$$/, "", actual); \
	    if (line == 0 || actual != text) print "FAIL coverage: waiver " $$0 " no longer matches its line"; line = 0 }' \
	  $(COV_WAIVERS) >> $(COV_DIR)/run_failures.txt
	@echo "$(VERILATOR_COVERAGE) --write $(COV_MERGED) with the data of $(words $(COV_RUNS)) runs"
	@$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$(ls $(COV_RUN_DATA) 2>/dev/null)
	$(VERILATOR_COVERAGE) --write-info $(COV_INFO) $(COV_MERGED)
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null
	@awk -v missed_file=$(COV_DIR)/missed.txt "$$COV_SUMMARY" $(COV_INFO) $(COV_MERGED) > $(COV_REPORT)
	@# The top-level tests of both builds alone, for reference only
	@echo "$(VERILATOR_COVERAGE) --write $(COV_DIR)/top_only.dat with the top-level runs"
	@$(VERILATOR_COVERAGE) --write $(COV_DIR)/top_only.dat $$(ls $(filter-out $(COV_DATA)/unit-%,$(COV_RUN_DATA)) 2>/dev/null)
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/top_only.info $(COV_DIR)/top_only.dat
	@awk "$$COV_SUMMARY" $(COV_DIR)/top_only.info $(COV_DIR)/top_only.dat > $(COV_DIR)/report_top_only.txt
	@awk "$$COV_POINTS" $(COV_MERGED) > $(COV_POINTS_REPORT)
	@for source in $$(sed -e 's/\/\/.*//' $(TB_FILELISTS) $(TBH_FILELISTS) | grep '^rtl/' | sort -u); do \
	  if ! awk '{ print $$1 }' $(COV_REPORT) | grep -qx "$$source"; then \
	    if grep -qE '^\s*always' $$source; then echo "FAIL coverage: $$source has no coverage data"; exit 1; fi; \
	    echo "$$source has no always block, so there is nothing to count" >> $(COV_REPORT); fi; done
	@echo "Top-level tests of both builds alone:"
	@sed -n '$$p' $(COV_DIR)/report_top_only.txt
	@echo "Top-level and unit tests:"
	@cat $(COV_REPORT)
	@echo "Missed:"
	@if [ -s $(COV_DIR)/missed.txt ]; then cat $(COV_DIR)/missed.txt; else echo "nothing"; fi
	@echo "Cover points:"
	@cat $(COV_POINTS_REPORT)
	@echo "skipped: $(COV_SKIPPED)"
	@cat $(COV_DIR)/known_runs.txt $(COV_DIR)/run_failures.txt
	@status=0; awk -v target=$(COV_TARGET) -v runs_failed=$$(wc -l < $(COV_DIR)/run_failures.txt) \
	  '$$1 == "total" { total = 1; \
	    if ($$4 >= target && $$7 >= target && runs_failed == 0) { print "PASS coverage: lines " $$4 "%, branches " $$7 "%" } \
	    else { print "FAIL coverage: lines " $$4 "%, branches " $$7 "%, target " target "% each, " runs_failed " other failures"; failed = 1 } } \
	  END { if (!total) { print "FAIL coverage: no total in the report"; exit 1 } exit failed }' $(COV_REPORT) \
	  || status=1; \
	awk '/^cover points:/ { seen = 1; total = $$3 + 0; missed = $$7 + 0; \
	    if (total == 0) { print "FAIL coverage: no cover points in the merged data"; exit 1 } \
	    if (missed > 0) { print "FAIL coverage: " missed " of " total " cover points missed"; exit 1 } \
	    print "PASS coverage: all " total " cover points hit" } \
	  END { if (!seen) { print "FAIL coverage: no cover-point summary"; exit 1 } }' $(COV_POINTS_REPORT) \
	  || status=1; \
	exit $$status
