# Equalizer targets, included by the Makefile. Tool commands are in
# tools/flow.mk.

EQ_TOP ?= brd_eq_top
EQ_LIST ?= rtl/eq/brd_eq.f
EQ_SDC ?= syn/brd_eq_top.sdc
EQ_DIR = $(BUILD_DIR)/eq
EQ_SYN_DIR = $(EQ_DIR)/syn
EQ_UNIT_TESTS ?= dv/tests/eq_units.list

.PHONY: eq-lint eq-elab eq-synth eq-synth-report

eq-lint:
	$(call need_files,$(EQ_LIST))
	$(call lint_rtl,$(EQ_LIST),$(EQ_TOP),$(EQ_DIR)/lint)
	echo "equalizer lint clean"

eq-elab:
	$(call need_files,$(EQ_LIST))
	$(call elab_rtl,$(EQ_LIST),$(EQ_TOP),$(EQ_DIR)/elab/elab.log)
	echo "equalizer elaboration clean"

# Synthesis of the shipped build at the slow corner, and its figures
eq-synth:
	$(call need_files,$(EQ_LIST) $(EQ_SDC))
	$(call synth_run,$(EQ_TOP),$(EQ_LIST),$(EQ_SDC),$(EQ_SYN_DIR))

eq-synth-report:
	$(call synth_summary,$(EQ_SYN_DIR))

# Top-level tests of the equalizer, in make test and make ci
EQ_TOP_TESTS ?= dv/tests/eq_top.list

# Performance run of the shipped build, outside the test list: 200
# back-to-back reads at each ADC offset. The list's short perf line stays in
# make test as the pass/fail check.
EQ_PERF_SEED ?= 11
EQ_PERF_READS ?= 200
EQ_PERF_TIMEOUT ?= 14400
EQ_PERF_BENCH = brd_eq_top_tb
EQ_PERF_FLIST = dv/eq/cfg/default.f
EQ_PERF_PLUSARGS = +test=perf +PERF_READS=$(EQ_PERF_READS)
EQ_PERF_DIR = $(EQ_DIR)/perf
EQ_PERF_LOG = $(BUILD_DIR)/unit/$(EQ_PERF_BENCH)/$(basename $(notdir $(EQ_PERF_FLIST)))/$(EQ_PERF_SEED)$(call plusargs_tag,$(EQ_PERF_PLUSARGS)).log

.PHONY: eq-perf

# Prints the verdict, the figures one a line and the run time
eq-perf:
	mkdir -p $(EQ_PERF_DIR)
	$(RUN_MAKE) unit-build TB=$(EQ_PERF_BENCH) FLIST=$(EQ_PERF_FLIST)
	start=$$(date +%s); \
	$(RUN_MAKE) unit-run TB=$(EQ_PERF_BENCH) FLIST=$(EQ_PERF_FLIST) SEED=$(EQ_PERF_SEED) \
	  PLUSARGS='$(EQ_PERF_PLUSARGS)' TEST_TIMEOUT=$(EQ_PERF_TIMEOUT) > $(EQ_PERF_DIR)/perf.out 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cycles=$$(sed -n 's/^[0-9]* reads, [0-9]* input beats, [0-9]* output beats, \([0-9]*\) cycles$$/\1/p' $(EQ_PERF_LOG)); \
	cat $(EQ_PERF_DIR)/perf.out; \
	sed -n 's/^PERF //p' $(EQ_PERF_LOG); \
	echo "eq-perf run time: $$seconds s for $${cycles:-an unknown number of} simulated cycles"; \
	exit $$rc
