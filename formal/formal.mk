# Formal proofs at the formal configuration, included by the Makefile.
# `make formal` runs every proof, its cover and its planted bug, prints one
# PASS or FAIL line each and a closing count, and fails if any line fails.

FORMAL_MAKEFILE := $(lastword $(MAKEFILE_LIST))
SBY ?= sby
FORMAL_SRC_DIR ?= formal
FORMAL_BUILD_DIR ?= $(or $(BUILD_DIR),build)/formal
FORMAL_JOBS ?= 2
FORMAL_SBY_JOBS ?= 2
FORMAL_PLANTED ?= scripts/formal_planted.py

# Proof name and wall-clock limit in seconds. A run past its limit is
# undecided, and undecided is a failure. The cover and the planted run of a
# proof have the same limit.
FORMAL_PROOFS ?= \
  vnu_list:300 \
  vnu_compare:300 \
  vnu_rank:900 \
  vnu_key:1200 \
  vnu_order:600 \
  cnu_gen:600 \
  sched_hazard:600 \
  sched_bound:1200 \
  sched_shift:120 \
  ingest_order:300 \
  term_order:900 \
  term_bounds:300 \
  out_order:300 \
  sched_contract:600 \
  det_acs_bound:1200

# Expanded late, so that proofs added below by an include count too
FORMAL_NAMES = $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))
# The runs of the proofs with the longest limits start first
FORMAL_RUNS = $(foreach name,$(shell printf '%s\n' $(FORMAL_PROOFS) | sort -s -t: -k2,2nr | cut -d: -f1), \
  formal-$(name) formal-planted-$(name) formal-cover-$(name))
formal_limit = $(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))

# The .sby file of a proof, in formal/ or, for the detector, formal/det/
formal_sby_file = $(firstword $(wildcard $(FORMAL_SRC_DIR)/$(1).sby $(FORMAL_SRC_DIR)/det/$(1).sby) \
  $(FORMAL_SRC_DIR)/$(1).sby)

# Tasks of a .sby file: $(call formal_tasks,name,cover) lists the cover
# tasks, $(call formal_tasks,name,check) the others
formal_tasks = $$(awk '/^\[/ { in_tasks = ($$0 ~ /^\[tasks\]/); next } \
  in_tasks && NF { cover = 0; for (i = 1; i <= NF; i++) if ($$i == "cover") cover = 1; \
  if (("$(2)" == "cover") == cover) print $$1 }' $(call formal_sby_file,$(1)) | tr '\n' ' ')

FORMAL_SUBMAKE = $(MAKE) -f $(FORMAL_MAKEFILE) SHELL=/bin/bash FORMAL_BUILD_DIR=$(FORMAL_BUILD_DIR)

ifndef VERBOSE
.SILENT:
endif

# The runs go to a make of this file alone, so that this file also works
# without the Makefile around it
formal:
	mkdir -p $(FORMAL_BUILD_DIR)
	rm -f $(FORMAL_BUILD_DIR)/*/*.result
	$(FORMAL_SUBMAKE) -k -j$(FORMAL_JOBS) $(FORMAL_RUNS) || true
	$(FORMAL_SUBMAKE) formal-summary

formal-run:
	$(FORMAL_SUBMAKE) -k -j$(FORMAL_JOBS) $(FORMAL_RUNS)

# sby copies the sources it lists into its work folders, so it runs from the
# repository root. One run is the check tasks of a proof or its cover tasks,
# and passes when sby exits cleanly and every task ends in PASS. Its line
# goes to a result file, which the summary counts.
define formal_sby
mkdir -p $(FORMAL_BUILD_DIR)/$(1)
rm -rf $(FORMAL_BUILD_DIR)/$(1)/$(2)_*
start=$$(date +%s); \
log=$(FORMAL_BUILD_DIR)/$(1)/$(2).log; \
label="$(1)$(if $(filter cover,$(2)), cover)"; \
tasks="$(call formal_tasks,$(1),$(2))"; \
if [ ! -f $(call formal_sby_file,$(1)) ]; then \
  verdict=FAIL; reason="missing file $(call formal_sby_file,$(1))"; \
elif ! command -v $(SBY) > /dev/null; then \
  verdict=FAIL; reason="$(SBY) not found"; \
elif [ -z "$${tasks// }" ]; then \
  verdict=FAIL; reason="no $(2) task in $(call formal_sby_file,$(1))"; \
else \
  TMPDIR=/tmp timeout -s INT -k 30 $(call formal_limit,$(1)) \
    $(SBY) -f -j $(FORMAL_SBY_JOBS) --prefix $(FORMAL_BUILD_DIR)/$(1)/$(2) $(call formal_sby_file,$(1)) $$tasks > $$log 2>&1; \
  rc=$$?; \
  verdicts=$$(grep -oE '\] DONE \([A-Z]+' $$log | sed 's/.*(//' | sort -u | tr '\n' ' '); \
  if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then \
    verdict=FAIL; reason="undecided after $(call formal_limit,$(1)) s"; \
  elif [ $$rc -eq 0 ] && [ "$$verdicts" = "PASS " ]; then \
    verdict=PASS; \
    reason=$$({ grep -oE 'reached cover statement [^ ]+ at [^ ]+ step [0-9]+' $$log | \
        sed -E 's/.* statement ([^ ]+) at [^ ]+ (step [0-9]+)/\1 \2/; s/^[^ ]*\.//'; \
      grep -oE 'reachable at bound k = [0-9]+' $$log | sed -E 's/.* = /step /'; } | \
      sort -u | tr '\n' ',' | sed 's/,$$//; s/,/, /g'); \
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
echo "$$verdict $$label$${reason:+ ($$reason)} [$$seconds s]" | tee $(FORMAL_BUILD_DIR)/$(1)/$(2).result; \
[ $$verdict = PASS ]
endef

# Pattern rules, so that proofs added after this point get them too. The
# shorter stem wins, so formal-cover-x never runs as a proof named cover-x.
formal-%:
	$(call formal_sby,$*,check)

formal-cover-%:
	$(call formal_sby,$*,cover)

# The proof on a copy of its sources with its deliberate test bug, which
# must fail with a counterexample
formal-planted-%:
	mkdir -p $(FORMAL_BUILD_DIR)/$*
	python3 $(FORMAL_PLANTED) $* --build $(FORMAL_BUILD_DIR) --sby $(call formal_sby_file,$*) \
	  --limit $(call formal_limit,$*) --jobs $(FORMAL_SBY_JOBS) | tee $(FORMAL_BUILD_DIR)/$*/planted.result; \
	[ $${PIPESTATUS[0]} -eq 0 ]

formal-summary:
	passed=0; failed=0; \
	for name in $(FORMAL_NAMES); do \
	  for run in check cover planted; do \
	    result=$(FORMAL_BUILD_DIR)/$$name/$$run.result; \
	    if [ -f $$result ] && grep -q '^PASS ' $$result; then \
	      passed=$$((passed + 1)); \
	    else \
	      failed=$$((failed + 1)); \
	      [ -f $$result ] || echo "FAIL $$name $$run (no result)"; \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Detector proofs add themselves to FORMAL_PROOFS here
-include $(FORMAL_SRC_DIR)/det/det_formal.mk
# and the equalizer proofs in formal/eq/eq_formal.mk
-include $(FORMAL_SRC_DIR)/eq/eq_formal.mk

.PHONY: formal formal-run formal-summary
