# Formal proofs
# Every proof is a SymbiYosys file formal/NAME.sby run from the top folder into
# build/formal/NAME. Only a PASS in its status file counts, so a FAIL, an ERROR, an
# UNKNOWN, a missing tool or a time-out fails the proof.
SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT := 600
FORMAL_PROOFS := fifo4 fifo5 fifo64 quiesce occ cmp_push tap_cdc_access tap_cdc_status collar collar_bank \
  collar_three_spares
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@mkdir -p $(FORMAL_DIR)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if $(MAKE) --no-print-directory formal-$$proof; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

.PHONY: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@test -f formal/$*.sby || { echo "FAIL $*: formal/$*.sby is missing"; exit 1; }
	@command -v $(SBY) > /dev/null || { echo "FAIL $*: $(SBY) is not on PATH"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rc=0; TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* formal/$*.sby \
	  > $(FORMAL_DIR)/$*.log 2>&1 || rc=$$?; \
	status=$$(sed -n '1s/^\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$*/status 2>/dev/null || true); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; fi; \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	  echo "PASS $*"; \
	else \
	  tail -n 15 $(FORMAL_DIR)/$*.log; \
	  echo "FAIL $*: $${status:-no status}, exit code $$rc, log in $(FORMAL_DIR)/$*.log"; \
	  exit 1; \
	fi
