# Formal proofs at the formal configuration, included by the Makefile.
# `make formal` runs every proof, prints one PASS or FAIL line each and a
# closing count, and fails if any proof fails.

FORMAL_MAKEFILE := $(lastword $(MAKEFILE_LIST))
SBY ?= sby
FORMAL_SRC_DIR ?= formal
FORMAL_BUILD_DIR ?= $(or $(BUILD_DIR),build)/formal
FORMAL_JOBS ?= 2

# Proof name and wall-clock limit in seconds. A proof that runs past its
# limit is undecided, and undecided is a failure.
FORMAL_PROOFS ?= \
  vnu_list:300 \
  vnu_compare:300 \
  vnu_rank:300 \
  vnu_key:600 \
  vnu_order:300 \
  cnu_gen:400 \
  sched_hazard:600 \
  sched_bound:900 \
  sched_shift:120 \
  ingest_order:300 \
  term_order:600 \
  term_bounds:300 \
  out_order:300 \
  sched_contract:300 \
  det_acs_bound:600

-include $(FORMAL_SRC_DIR)/det/det_formal.mk

FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))
formal_limit = $(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))
formal_sby = $(firstword $(wildcard $(FORMAL_SRC_DIR)/$(1).sby $(FORMAL_SRC_DIR)/det/$(1).sby) $(FORMAL_SRC_DIR)/$(1).sby)

FORMAL_TARGETS := formal formal-run formal-summary $(addprefix formal-,$(FORMAL_NAMES))
FORMAL_SUBMAKE = $(MAKE) -f $(FORMAL_MAKEFILE) SHELL=/bin/bash FORMAL_BUILD_DIR=$(FORMAL_BUILD_DIR)

.PHONY: $(FORMAL_TARGETS)
ifndef VERBOSE
.SILENT:
endif

# The proofs run in a make of this file alone, so that this file also works
# without the Makefile around it
formal:
	mkdir -p $(FORMAL_BUILD_DIR)
	rm -f $(FORMAL_BUILD_DIR)/*.result
	$(FORMAL_SUBMAKE) -k -j$(FORMAL_JOBS) formal-run || true
	$(FORMAL_SUBMAKE) formal-summary

formal-run: $(addprefix formal-,$(FORMAL_NAMES))

# sby copies the sources it lists into its work folders, so it runs from the
# repository root. Its verdict goes to a result file, and the summary fails
# the run. A proof has a check task and, for most, a cover task that
# shows its assumptions leave the checked events reachable. It passes when
# sby exits cleanly and every task ends in PASS.
$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	mkdir -p $(FORMAL_BUILD_DIR)
	rm -rf $(FORMAL_BUILD_DIR)/$*_*
	start=$$(date +%s); \
	log=$(FORMAL_BUILD_DIR)/$*.log; \
	if [ ! -f $(call formal_sby,$*) ]; then \
	  verdict=FAIL; reason="missing file $(call formal_sby,$*)"; \
	elif ! command -v $(SBY) > /dev/null; then \
	  verdict=FAIL; reason="$(SBY) not found"; \
	else \
	  TMPDIR=/tmp timeout -s INT -k 30 $(call formal_limit,$*) \
	    $(SBY) -f --prefix $(FORMAL_BUILD_DIR)/$* $(call formal_sby,$*) > $$log 2>&1; \
	  rc=$$?; \
	  verdicts=$$(grep -oE '\] DONE \([A-Z]+' $$log | sed 's/.*(//' | sort -u | tr '\n' ' '); \
	  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
	    verdict=FAIL; reason="undecided after $(call formal_limit,$*) s"; \
	  elif [ $$rc -eq 0 ] && [ "$$verdicts" = "PASS " ]; then \
	    verdict=PASS; reason=""; \
	  elif [ -n "$$verdicts" ]; then \
	    verdict=FAIL; reason="$${verdicts% }"; \
	    failed=$$(grep -oE '(failed assertion|unreached cover statement) [^ ]*' $$log | \
	      sed 's/.* //' | sort -u | head -n 3 | tr '\n' ' '); \
	    [ -z "$$failed" ] || reason="$$reason, $${failed% }"; \
	  else \
	    verdict=FAIL; reason="no verdict, exit status $$rc"; \
	  fi; \
	fi; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$verdict $*$${reason:+ ($$reason)} [$$seconds s]" | tee $(FORMAL_BUILD_DIR)/$*.result; \
	[ $$verdict = PASS ]

formal-summary:
	passed=0; failed=0; \
	for name in $(FORMAL_NAMES); do \
	  if [ -f $(FORMAL_BUILD_DIR)/$$name.result ] && grep -q '^PASS ' $(FORMAL_BUILD_DIR)/$$name.result; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    [ -f $(FORMAL_BUILD_DIR)/$$name.result ] || echo "FAIL $$name (no result)"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
