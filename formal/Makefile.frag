# Formal proofs: one SymbiYosys script per proof in formal/, run in parallel.
# A proof that fails, errors or runs out of time fails the target.
FORMAL_PROOFS ?= $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 480
FORMAL_DIR = $(abspath $(BUILD))/formal

.PHONY: formal formal-proofs

formal:
	@rm -f $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-proofs || true
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo "FAIL  $$proof  no result"); \
	  echo "$$result"; \
	  case "$$result" in \
	    PASS*) passed=$$((passed + 1));; \
	    *) failed=$$((failed + 1)); tail -n 15 $(FORMAL_DIR)/$$proof.log 2>/dev/null | sed 's/^/    /';; \
	  esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 -a $$passed -gt 0

formal-proofs: $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result)

# sby exits 0 only for PASS; TMPDIR is short because abc can hang on a long one
$(FORMAL_DIR)/%.result: formal-force
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	if (cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* $*.sby > $(FORMAL_DIR)/$*.log 2>&1); then \
	  status=PASS; else status=FAIL; fi; \
	summary=$$(grep -h -o 'DONE (.*' $(FORMAL_DIR)/$*.log | tail -n 1); \
	echo "$$status  $*  $$(( $$(date +%s) - start )) s  $${summary:-no verdict, see $*.log}" > $@

.PHONY: formal-force
formal-force:
