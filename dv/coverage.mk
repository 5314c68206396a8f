# Line, branch and cover-point coverage of the RTL, included by the Makefile

# Rules below expand SIM_SOURCES and call write_key as they are read
ifeq ($(and $(value write_key),$(value SIM_SOURCES)),)
$(error dv/coverage.mk must be included after write_key and SIM_SOURCES are defined)
endif

# Two small configurations and the runs of the top-level list at them. z16_p16
# adds the P = 16 branches of the shipped build that z32_p8 does not elaborate.
COVERAGE_CFGS ?= z32_p8 z16_p16
COVERAGE_TESTS ?= converge allzero_sat fail_limit zero_syndrome mixed retry corners framing reset_mid \
  reg_update regs random no_converge retry_offset reg_decode
COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVERAGE_RTL_DIR ?= rtl
COVERAGE_BUILD_TIMEOUT ?= 1800

COVERAGE_ROOT = $(BUILD_DIR)/coverage
COVERAGE_BUILDS = $(foreach cfg,$(COVERAGE_CFGS),$(COVERAGE_ROOT)/$(cfg)/build.ok)
coverage_key = $(call cfg_list,$(1)) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST) \
  $(TB_TOP) $(DPI_SOURCES) $(DPI_INCLUDE) $(COV_QUICK_MAKEFLAGS)

# One run, chosen by these four
COVERAGE_CFG ?= $(firstword $(COVERAGE_CFGS))
COVERAGE_TEST ?=
COVERAGE_SEED ?= 1
COVERAGE_PLUSARGS ?=
COVERAGE_DIR = $(COVERAGE_ROOT)/$(COVERAGE_CFG)
COVERAGE_LOG = $(COVERAGE_DIR)/runs/$(COVERAGE_TEST)_$(COVERAGE_SEED)$(call plusargs_tag,$(COVERAGE_PLUSARGS)).log

# The runs are sub-makes of the makefile that included this one, and they
# take the command line's variables along
COVERAGE_MAKE = $(MAKE) -f $(firstword $(MAKEFILE_LIST))

ifneq ($(filter coverage coverage-build,$(MAKECMDGOALS)),)
$(foreach cfg,$(COVERAGE_CFGS),$(call write_key,$(COVERAGE_ROOT)/$(cfg)/build.key,$(call coverage_key,$(cfg))))
endif

.PHONY: coverage coverage-build coverage-run coverage-report

# The coverage build takes longer than the simulator's on two cores
$(COVERAGE_ROOT)/%/build.ok: BUILD_TIMEOUT = $(COVERAGE_BUILD_TIMEOUT)

$(COVERAGE_ROOT)/%/build.ok: $(SIM_SOURCES) $(COVERAGE_ROOT)/%/build.key
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST))
	printf -- '-f %s\n' $(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) \
	  $(TB_LIST) > $(@D)/files.f
	echo "building the coverage testbench of $*"
	date +%s > $(@D)/build.start
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(TB_TOP))
	echo "coverage testbench of $* built in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
	touch $@

coverage-build: $(COVERAGE_BUILDS)

# A failed run stops before its counts are written
coverage-run:
	[ -n "$(COVERAGE_TEST)" ] || { echo "COVERAGE_TEST is not set"; exit 1; }
	[ -f $(COVERAGE_DIR)/build.ok ] || { echo "no coverage build of $(COVERAGE_CFG), see $(COVERAGE_DIR)/build.log"; exit 1; }
	mkdir -p $(COVERAGE_DIR)/runs
	rm -f $(basename $(COVERAGE_LOG)).dat
	$(call cov_execute,$(COVERAGE_DIR),$(TB_TOP),$(COVERAGE_SEED),+test=$(COVERAGE_TEST) +seed=$(COVERAGE_SEED) \
	  $(COVERAGE_PLUSARGS),$(COVERAGE_LOG)); \
	  rc=$$?; $(call judge_log,$(COVERAGE_LOG),$$rc,$(COV_ERROR_PATTERN),$(strip coverage $(COVERAGE_CFG) \
	  $(COVERAGE_TEST) $(COVERAGE_SEED) $(COVERAGE_PLUSARGS)))

# Every line of the top-level list at a coverage configuration whose test is
# chosen, JOBS runs at a time, then the report. A failed run fails the target
# once the report is printed.
coverage: coverage-build
	$(call need_files,$(TOP_TESTS) $(COVERAGE_EXCLUSIONS))
	rm -rf $(addsuffix /runs,$(addprefix $(COVERAGE_ROOT)/,$(COVERAGE_CFGS)))
	sed -e 's/#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $$//' -e '/^$$/d' $(TOP_TESTS) | \
	  awk -v cfgs=' $(strip $(COVERAGE_CFGS)) ' -v tests=' $(strip $(COVERAGE_TESTS)) ' \
	  'index(cfgs, " " $$1 " ") && index(tests, " " $$2 " ")' > $(COVERAGE_ROOT)/runs.list
	for cfg in $(COVERAGE_CFGS); do \
	  grep -q "^$$cfg " $(COVERAGE_ROOT)/runs.list || { echo "no chosen run of $(TOP_TESTS) at $$cfg"; exit 1; }; \
	done
	echo "running $$(wc -l < $(COVERAGE_ROOT)/runs.list) coverage runs on $(JOBS) jobs"
	start=$$(date +%s); status=0; running=0; \
	while read -r cfg test seed plusargs; do \
	  if [ $$running -ge $(JOBS) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	  $(COVERAGE_MAKE) coverage-run COVERAGE_CFG=$$cfg COVERAGE_TEST=$$test COVERAGE_SEED=$$seed \
	    COVERAGE_PLUSARGS="$$plusargs" < /dev/null & \
	  running=$$((running + 1)); \
	done < $(COVERAGE_ROOT)/runs.list; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s"; \
	$(COVERAGE_MAKE) coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage FAILED"; \
	exit $$status

# Merge and report of the counts that the last runs left
coverage-report:
	python3 scripts/coverage_report.py --merge-command '$(COV_MERGE_COMMAND)' --merged $(COVERAGE_ROOT)/merged.dat \
	  --rtl-dir $(COVERAGE_RTL_DIR) --exclusions $(COVERAGE_EXCLUSIONS) --minimum $(COVERAGE_MIN) \
	  --report $(COVERAGE_ROOT)/uncovered.txt \
	  $(sort $(wildcard $(addsuffix /runs/*.dat,$(addprefix $(COVERAGE_ROOT)/,$(COVERAGE_CFGS)))))
