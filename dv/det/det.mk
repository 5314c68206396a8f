# Detector targets, included by the Makefile. Tool commands are in
# tools/flow.mk.

DET_TOP ?= brd_det_top
DET_LIST ?= rtl/det/brd_det.f
DET_SDC ?= syn/brd_det_top.sdc
DET_TOP_TESTS ?= dv/tests/det_top.list
DET_UNIT_TESTS ?= dv/tests/det_units.list
# Unit benches of the detector that also run in Verilator, by file list
DET_VERILATOR_LISTS ?= dv/det/unit/engine/tb.f dv/det/unit/engine/tb_s6_w64.f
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

# Equivalence of the synthesized shipped build with its RTL
.PHONY: det-equiv

det-equiv: det-synth
	$(call equiv_run,$(DET_TOP),$(DET_LIST),$(DET_SYN_DIR),net.v,synth)

# Layout of E = 2 with the other parameters at their defaults. The top's
# parameters are read from the testbench package of that configuration, so
# the netlist and the testbench that runs it cannot disagree.
DET_PNR_CFG_PKG ?= dv/det/cfg/brd_det_tb_cfg_s8_w192_e2_pkg.sv
DET_PNR_PARAMETERS = $(shell sed -n 's/^ *localparam int CFG_\([A-Z_]*\) = \([0-9]*\);.*/\1=\2/p' $(DET_PNR_CFG_PKG))
DET_PNR_DIR ?= $(BUILD_DIR)/det_pnr
DET_PNR_CONFIG ?= syn/pnr/det_config.mk
DET_PNR_SDC ?= syn/pnr/brd_det_top.sdc
DET_PNR_TARGET ?= finish
DET_PNR_NETLIST = $(DET_PNR_DIR)/syn/out/net.v
DET_PNR_ROUTED = $(DET_PNR_DIR)/results/asap7/$(DET_TOP)/base/6_final.v

.PHONY: det-synth-pnr det-pnr det-pnr-report det-pnr-signoff det-equiv-routed det-gls

det-synth-pnr det-pnr det-pnr-report det-pnr-signoff det-equiv-routed det-gls: TOP = $(DET_TOP)
det-synth-pnr det-pnr det-equiv-routed: SYNTH_PARAMETERS = $(DET_PNR_PARAMETERS)

# Synthesis of the layout configuration alone, as make det-pnr does it
det-synth-pnr:
	$(call need_files,$(DET_LIST) $(DET_SDC) $(DET_PNR_CFG_PKG))
	[ $(words $(DET_PNR_PARAMETERS)) -eq 5 ] || { echo "expected five parameters in $(DET_PNR_CFG_PKG)"; exit 1; }
	echo "parameters $(DET_PNR_PARAMETERS)"
	$(call synth_run,$(DET_TOP),$(DET_LIST),$(DET_SDC),$(DET_PNR_DIR)/syn)

det-pnr: det-synth-pnr
	$(call need_files,$(DET_PNR_CONFIG) $(DET_PNR_SDC))
	$(call layout_run,$(DET_PNR_CONFIG),$(DET_PNR_NETLIST),$(DET_PNR_SDC),$(DET_PNR_DIR),$(DET_PNR_TARGET))
	$(call layout_area_and_hold,$(DET_PNR_DIR))
	$(call layout_summary,$(DET_PNR_DIR),$(PNR_CORNERS),$(DET_PNR_SDC))

det-pnr-report:
	$(call layout_area_and_hold,$(DET_PNR_DIR))
	$(call layout_summary,$(DET_PNR_DIR),$(PNR_CORNERS),$(DET_PNR_SDC))

det-pnr-signoff:
	$(call need_files,$(DET_PNR_CONFIG) $(DET_PNR_SDC) $(DET_PNR_NETLIST))
	$(call layout_report_run,$(DET_PNR_CONFIG),$(DET_PNR_NETLIST),$(DET_PNR_DIR))
	$(call layout_area_and_hold,$(DET_PNR_DIR))
	$(call layout_summary,$(DET_PNR_DIR),$(PNR_CORNERS),$(DET_PNR_SDC))

# The routed netlist of make det-pnr against the RTL at the same parameters,
# guided by the stages of the synthesis that det-pnr ran
det-equiv-routed:
	$(call need_files,$(DET_PNR_ROUTED) $(DET_LIST) $(DET_PNR_CFG_PKG))
	cp $(DET_PNR_ROUTED) $(DET_PNR_DIR)/syn/out/routed.v
	$(call equiv_run,$(DET_TOP),$(DET_LIST),$(DET_PNR_DIR)/syn,routed.v,routed)

# The routed netlist of make det-pnr through two top-level tests, then from
# unknown values through reset. The netlist has no parameters, so the
# parameters of the layout configuration are written into its module header
# for the testbenches to set. DET_GLS_NETLIST may name another netlist of the
# same configuration, such as that of make det-synth-pnr.
DET_GLS_DIR = $(DET_PNR_DIR)/gls
DET_GLS_NETLIST ?= $(DET_PNR_ROUTED)
DET_GLS_LIST ?= dv/det/gls/gls.f
DET_GLS_X_TB ?= dv/det/gls/brd_det_gls_x_tb.sv
DET_GLS_BENCH ?= brd_det_top_tb
DET_GLS_RUNS ?= random:1 framing:2
DET_GLS_X_SEED ?= 3

det-gls:
	$(call need_files,$(DET_GLS_NETLIST) $(DET_PNR_CFG_PKG) $(DET_GLS_LIST) $(RAM_MODELS_LIST) dv/det/tb/tb.f \
	  $(DET_GLS_X_TB) $(GLS_CELL_MODELS))
	mkdir -p $(DET_GLS_DIR)
	sed -E 's/^module $(DET_TOP) ?\(/module $(DET_TOP) #(parameter $(subst $(space),$(comma) parameter ,$(strip $(DET_PNR_PARAMETERS)))) (/' \
	  $(DET_GLS_NETLIST) > $(DET_GLS_DIR)/netlist.v
	grep -q '^module $(DET_TOP) #(' $(DET_GLS_DIR)/netlist.v || { echo "no module $(DET_TOP) in $(DET_GLS_NETLIST)"; exit 1; }
	{ echo $(DET_PNR_CFG_PKG); \
	  printf -- '-f %s\n' $(DET_GLS_LIST) $(RAM_MODELS_LIST); \
	  printf '%s\n' $(GLS_CELL_MODELS) $(DET_GLS_DIR)/netlist.v; \
	  echo "-f dv/det/tb/tb.f"; } > $(DET_GLS_DIR)/files.f
	{ cat $(DET_GLS_DIR)/files.f; echo $(DET_GLS_X_TB); } > $(DET_GLS_DIR)/files_x.f
	failed=0; \
	for run in $(DET_GLS_RUNS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(DET_GLS_DIR)/$$test.log; start=$$(date +%s); \
	  $(call gls_run,$(DET_GLS_DIR),$(DET_GLS_DIR)/files.f,$(DET_GLS_BENCH),$$seed,+test=$$test +seed=$$seed,$$log); \
	  rc=$$?; ( $(call judge_log,$$log,$$rc,$(SIM_ERROR_PATTERN),netlist $$test $$seed) ) || failed=1; \
	  echo "$$test: $$(grep -hE '^[0-9]+ sectors, ' $$log | tail -n 1), $$(( $$(date +%s) - start )) s"; \
	done; \
	log=$(DET_GLS_DIR)/from_x.log; start=$$(date +%s); \
	$(call gls_run,$(DET_GLS_DIR),$(DET_GLS_DIR)/files_x.f,brd_det_gls_x_tb,$(DET_GLS_X_SEED),+seed=$(DET_GLS_X_SEED),$$log); \
	rc=$$?; ( $(call judge_log,$$log,$$rc,$(SIM_ERROR_PATTERN),netlist from unknown values) ) || failed=1; \
	echo "from unknown values: $$(grep -h 'cycles after reset' $$log), $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]
