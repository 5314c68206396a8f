# Performance runs of the default build, outside the test list
# make perf runs them one after the other, make -j3 perf side by side.

PERF_SEED ?= 1
PERF_SECTORS ?= 200
PERF_TESTS ?= perf_fixed perf_mixed perf_alternating
PERF_TIMEOUT ?= 5400
PERF_PLUSARGS = +start_random +SECTORS=$(PERF_SECTORS)
PERF_DIR = $(BUILD_DIR)/perf
perf_log = $(BUILD_DIR)/sim/default/$(1)_$(PERF_SEED)$(call plusargs_tag,$(PERF_PLUSARGS)).log

PERF_RUNS = $(addprefix perf-run-,$(PERF_TESTS))

.PHONY: perf perf-build $(PERF_RUNS)

perf: $(PERF_RUNS)

perf-build:
	mkdir -p $(PERF_DIR)
	$(RUN_MAKE) sim-build CFG=default

# Each run prints its verdict, its figures one a line and its run time
$(PERF_RUNS): perf-run-%: perf-build
	start=$$(date +%s); \
	$(RUN_MAKE) sim-run CFG=default TEST=$* SEED=$(PERF_SEED) PLUSARGS='$(PERF_PLUSARGS)' \
	  TEST_TIMEOUT=$(PERF_TIMEOUT) > $(PERF_DIR)/$*.out 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cycles=$$(sed -n 's/^[0-9]* sectors, [0-9]* iterations, \([0-9]*\) cycles$$/\1/p' $(call perf_log,$*)); \
	cat $(PERF_DIR)/$*.out; \
	sed -n 's/^PERF //p' $(call perf_log,$*); \
	echo "$* run time: $$seconds s for $${cycles:-an unknown number of} simulated cycles"; \
	exit $$rc
