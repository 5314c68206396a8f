# Detector targets, included by the Makefile. Tool commands are in
# tools/flow.mk.

DET_TOP ?= brd_det_top
DET_LIST ?= rtl/det/brd_det.f
DET_SDC ?= syn/brd_det_top.sdc
DET_TOP_TESTS ?= dv/tests/det_top.list
DET_UNIT_TESTS ?= dv/tests/det_units.list
# Unit benches of the detector that also run in Verilator, by file list
DET_VERILATOR_LISTS ?= dv/det/unit/engine/tb.f
DET_DIR = $(BUILD_DIR)/det
DET_SYN_DIR = $(DET_DIR)/syn

# One Verilator unit bench, chosen by TB, FLIST, SEED and PLUSARGS
DET_VUNIT_DIR = $(DET_DIR)/vunit/$(TB)-$(basename $(notdir $(FLIST)))
DET_VUNIT_LOG = $(DET_VUNIT_DIR)/runs/$(SEED)$(call plusargs_tag,$(PLUSARGS)).log

ifneq ($(filter det-vunit-build,$(MAKECMDGOALS)),)
$(call write_key,$(DET_VUNIT_DIR)/build.key,$(RAM_MODELS_LIST) $(FLIST) $(TB) $(DPI_SOURCES) $(DPI_INCLUDE))
endif

.PHONY: det-lint det-elab det-synth det-synth-report det-vunit-build det-vunit-run

det-lint:
	$(call need_files,$(DET_LIST) $(RAM_MODELS_LIST))
	$(call lint_rtl,$(DET_LIST) $(RAM_MODELS_LIST),$(DET_TOP),$(DET_DIR)/lint)
	echo "detector lint clean"

det-elab:
	$(call need_files,$(DET_LIST))
	$(call elab_rtl,$(DET_LIST),$(DET_TOP),$(DET_DIR)/elab/elab.log)
	echo "detector elaboration clean"

# Synthesis of the shipped build at the slow corner, and its figures
det-synth:
	$(call need_files,$(DET_LIST) $(DET_SDC))
	$(call synth_run,$(DET_TOP),$(DET_LIST),$(DET_SDC),$(DET_SYN_DIR))

det-synth-report:
	$(call synth_summary,$(DET_SYN_DIR))

# Unit benches in Verilator, with the checkers' assertions on
$(DET_DIR)/vunit/%/build.ok: $(SIM_SOURCES) $(DET_DIR)/vunit/%/build.key
	[ -n "$(FLIST)" ] && [ -n "$(TB)" ] || { echo "TB and FLIST must be set"; exit 1; }
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(FLIST) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(FLIST) > $(@D)/files.f
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(TB))
	touch $@

det-vunit-build: $(DET_VUNIT_DIR)/build.ok

det-vunit-run:
	[ -n "$(TB)" ] && [ -n "$(FLIST)" ] || { echo "TB and FLIST must be set"; exit 1; }
	[ -f $(DET_VUNIT_DIR)/build.ok ] || { echo "no Verilator build of $(TB), see $(DET_VUNIT_DIR)/build.log"; exit 1; }
	mkdir -p $(DET_VUNIT_DIR)/runs
	$(call cov_execute,$(DET_VUNIT_DIR),$(TB),$(SEED),+seed=$(SEED) $(PLUSARGS),$(DET_VUNIT_LOG)); \
	  rc=$$?; $(call judge_log,$(DET_VUNIT_LOG),$$rc,$(COV_ERROR_PATTERN),$(strip Verilator $(TB) $(SEED) $(PLUSARGS)))

# Performance run of the shipped build, outside the test list. The list's
# short perf line stays in make test as the pass/fail check.
DET_PERF_SEED ?= 11
DET_PERF_SECTORS ?= 200
DET_PERF_TIMEOUT ?= 3600
DET_PERF_BENCH = brd_det_top_tb
DET_PERF_FLIST = dv/det/cfg/default.f
DET_PERF_PLUSARGS = +test=perf +PERF_SECTORS=$(DET_PERF_SECTORS)
DET_PERF_DIR = $(DET_DIR)/perf
DET_PERF_LOG = $(BUILD_DIR)/unit/$(DET_PERF_BENCH)/$(basename $(notdir $(DET_PERF_FLIST)))/$(DET_PERF_SEED)$(call plusargs_tag,$(DET_PERF_PLUSARGS)).log

.PHONY: det-perf

# Prints the verdict, the figures one a line and the run time
det-perf:
	mkdir -p $(DET_PERF_DIR)
	$(RUN_MAKE) unit-build TB=$(DET_PERF_BENCH) FLIST=$(DET_PERF_FLIST)
	start=$$(date +%s); \
	$(RUN_MAKE) unit-run TB=$(DET_PERF_BENCH) FLIST=$(DET_PERF_FLIST) SEED=$(DET_PERF_SEED) \
	  PLUSARGS='$(DET_PERF_PLUSARGS)' TEST_TIMEOUT=$(DET_PERF_TIMEOUT) > $(DET_PERF_DIR)/perf.out 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	cycles=$$(sed -n 's/^[0-9]* sectors, [0-9]* beats, [0-9]* copies, \([0-9]*\) cycles$$/\1/p' $(DET_PERF_LOG)); \
	cat $(DET_PERF_DIR)/perf.out; \
	sed -n 's/^PERF //p' $(DET_PERF_LOG); \
	echo "det-perf run time: $$seconds s for $${cycles:-an unknown number of} simulated cycles"; \
	exit $$rc

# Error-rate and word-length studies of the detector, outside CI
.PHONY: det-fer det-wordlength

det-fer:
	python3 scripts/det_fer.py --build-dir $(BUILD_DIR)/study

det-wordlength:
	python3 scripts/det_wordlength.py --build-dir $(BUILD_DIR)/study
