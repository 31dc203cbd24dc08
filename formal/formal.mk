# Formal proofs
# Every proof is a SymbiYosys file formal/NAME.sby run from the top folder into
# build/formal/NAME. Only a PASS in its status file counts, so a FAIL, an ERROR, an
# UNKNOWN, a missing tool or a time-out fails the proof.
SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT := 600
FORMAL_JOBS ?= 2

# Longest first, so that the short proofs fill the other job slot at the end
FORMAL_PROOFS := collar_three_spares fetch_drain collar_bank collar occ tap_cdc_status tap_cdc_access \
  cmp_push fifo64 quiesce fifo4 fifo5
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

# A proof counts only if its own target wrote its verdict, so a proof that make never
# reached is counted as failed too
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .verdict,$(FORMAL_PROOFS)))
	@rc=0; $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) -Otarget $(FORMAL_TARGETS) || rc=$$?; \
	passed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ "$$(cat $(FORMAL_DIR)/$$proof.verdict 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); fi; \
	done; \
	failed=$$(($(words $(FORMAL_PROOFS)) - passed)); \
	echo "$$passed passed, $$failed failed"; \
	test $$rc -eq 0 && test $$failed -eq 0

.PHONY: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@rm -f $(FORMAL_DIR)/$*.verdict
	@test -f formal/$*.sby || { echo "FAIL $*: formal/$*.sby is missing"; exit 1; }
	@command -v $(SBY) > /dev/null || { echo "FAIL $*: $(SBY) is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rc=0; start=$$SECONDS; TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* formal/$*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1 || rc=$$?; \
	elapsed=$$((SECONDS - start)); \
	status=$$(sed -n '1s/^\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$*/status 2>/dev/null || true); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo pass > $(FORMAL_DIR)/$*.verdict; \
	  echo "PASS $* ($$elapsed s)"; \
	else \
	  tail -n 15 $(FORMAL_DIR)/$*.log; \
	  echo "FAIL $*: $${status:-no status}, exit code $$rc, after $$elapsed s, log in $(FORMAL_DIR)/$*.log"; \
	  exit 1; \
	fi
