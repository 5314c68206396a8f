# Line, branch and cover-point coverage of the RTL, included by the Makefile

# Rules below expand SIM_SOURCES and call write_key as they are read
ifeq ($(and $(value write_key),$(value SIM_SOURCES)),)
$(error dv/coverage.mk must be included after write_key and SIM_SOURCES are defined)
endif

# The shipped configuration, two small ones and the runs of the top-level
# list at them. z32_p8 elaborates the P = 8 branches and z16_p16 the flop RAMs
# of brd_ram_sp, which the shipped build does not. A run at the shipped size
# takes 5 to 25 times as long as at z32_p8, so only some tests run there.
COVERAGE_CFGS ?= default z32_p8 z16_p16
COVERAGE_TESTS ?= converge allzero_sat fail_limit zero_syndrome mixed retry corners framing reset_mid \
  reg_update regs random no_converge retry_offset reg_decode counter_timing first_access outcomes
COVERAGE_TESTS_default ?= converge mixed retry framing reset_mid regs
coverage_tests = $(or $(COVERAGE_TESTS_$(1)),$(COVERAGE_TESTS))
COVERAGE_PAIRS = $(foreach cfg,$(COVERAGE_CFGS),$(addprefix $(cfg)/,$(call coverage_tests,$(cfg))))
# Unit benches, by file list, whose lines of the unit list join the merge
COVERAGE_UNIT_LISTS ?= dv/unit/cnu/tb.f dv/unit/vnu/tb.f
# Detector benches as bench:file list, and the runs in each, chosen by the
# +test= name of its lines in the detector's lists (DET_COVERAGE_TESTS_<list
# name>, where * takes every line). The engine bench runs every line of its
# list, because make ci runs it only here.
DET_COVERAGE_BENCHES ?= brd_det_top_tb:dv/det/cfg/default.f brd_det_top_tb:dv/det/cfg/s6_w64_e2.f \
  brd_det_engine_tb:dv/det/unit/engine/tb.f
DET_COVERAGE_TESTS_default ?= random framing saturated gain_change commit_one_beat commit_first_beat \
  commit_pending regs counters reset_mid
DET_COVERAGE_TESTS_s6_w64_e2 ?= random framing saturated commit_one_beat commit_first_beat commit_pending counters \
  reset_mid
DET_COVERAGE_TESTS_tb ?= *
DET_COVERAGE_LISTS ?= dv/tests/det_top.list dv/tests/det_units.list
COVERAGE_MIN ?= 90
# Exclusions and cover waivers of each design, taken only when it runs,
# because a rule that matches nothing fails the report
COVERAGE_EXCLUSIONS ?= $(if $(COVERAGE_CFGS)$(COVERAGE_UNIT_LISTS),dv/coverage/exclusions.txt) \
  $(if $(DET_COVERAGE_BENCHES),dv/coverage/det_exclusions.txt)
# Files of waived cover points, each with its reason, in the format of the
# exclusions
COVERAGE_COVER_WAIVERS ?= dv/coverage/eq_cover_waivers.txt
COVERAGE_RTL_DIR ?= rtl
COVERAGE_BUILD_TIMEOUT ?= 1800
# Builds run side by side, each compiling on JOBS jobs
COVERAGE_BUILD_JOBS ?= 2

COVERAGE_ROOT = $(BUILD_DIR)/coverage
COVERAGE_BUILDS = $(foreach cfg,$(COVERAGE_CFGS),$(COVERAGE_ROOT)/$(cfg)/build.ok)
coverage_key = $(call cfg_list,$(1)) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST) \
  $(TB_TOP) $(DPI_SOURCES) $(DPI_INCLUDE) $(COV_QUICK_MAKEFLAGS)

# A unit bench build is named by its bench and file list, unit-brd_cnu_tb-tb
# for dv/unit/cnu/tb.f, and the list is found again from that name
unit_cov_name = unit-$(1)-$(basename $(notdir $(2)))
unit_cov_bench = $(word 2,$(subst -, ,$(1)))
unit_cov_list = dv/unit/$(patsubst brd_%_tb,%,$(call unit_cov_bench,$(1)))/$(word 3,$(subst -, ,$(1))).f
unit_cov_key = $(RAM_MODELS_LIST) $(call unit_cov_list,$(1)) $(call unit_cov_bench,$(1)) $(DPI_SOURCES) \
  $(DPI_INCLUDE) $(COV_QUICK_MAKEFLAGS)
# A detector build is named by its bench and file list,
# det-brd_det_top_tb-default for brd_det_top_tb:dv/det/cfg/default.f
det_cov_bench = $(word 1,$(subst :, ,$(1)))
det_cov_flist = $(word 2,$(subst :, ,$(1)))
det_cov_name = det-$(call det_cov_bench,$(1))-$(basename $(notdir $(call det_cov_flist,$(1))))
det_cov_pair = $(firstword $(foreach pair,$(DET_COVERAGE_BENCHES),$(if $(filter $(1),$(call det_cov_name,$(pair))),$(pair))))
det_cov_key = $(RAM_MODELS_LIST) $(subst :, ,$(call det_cov_pair,$(1))) $(DPI_SOURCES) $(DPI_INCLUDE) $(COV_QUICK_MAKEFLAGS)
DET_COVERAGE_NAMES = $(foreach pair,$(DET_COVERAGE_BENCHES),$(call det_cov_name,$(pair)))
DET_COVERAGE_BUILDS = $(foreach name,$(DET_COVERAGE_NAMES),$(COVERAGE_ROOT)/$(name)/build.ok)
DET_COVERAGE_FLISTS = $(foreach pair,$(DET_COVERAGE_BENCHES),$(call det_cov_flist,$(pair)))
DET_COVERAGE_PAIRS = $(foreach pair,$(DET_COVERAGE_BENCHES),$(addprefix $(call det_cov_flist,$(pair))/,\
  $(DET_COVERAGE_TESTS_$(basename $(notdir $(call det_cov_flist,$(pair)))))))
clean_list = sed -e 's/\#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $$//' -e '/^$$/d' $(1)

# Unit benches of the list at the chosen file lists
COVERAGE_UNIT_BENCHES := $(if $(wildcard $(UNIT_TESTS)),$(shell $(call clean_list,$(UNIT_TESTS)) | \
  awk -v lists=' $(strip $(COVERAGE_UNIT_LISTS)) ' 'index(lists, " " $$2 " ") { print $$1 "-" $$2 }' | sort -u))
COVERAGE_UNIT_NAMES = $(foreach pair,$(COVERAGE_UNIT_BENCHES),\
  $(call unit_cov_name,$(word 1,$(subst -, ,$(pair))),$(word 2,$(subst -, ,$(pair)))))
COVERAGE_UNIT_BUILDS = $(foreach name,$(COVERAGE_UNIT_NAMES),$(COVERAGE_ROOT)/$(name)/build.ok)

# One run, chosen by these four
COVERAGE_CFG ?= $(firstword $(COVERAGE_CFGS))
COVERAGE_TEST ?=
COVERAGE_SEED ?= 1
COVERAGE_PLUSARGS ?=
COVERAGE_DIR = $(COVERAGE_ROOT)/$(COVERAGE_CFG)
COVERAGE_LOG = $(COVERAGE_DIR)/runs/$(COVERAGE_TEST)_$(COVERAGE_SEED)$(call plusargs_tag,$(COVERAGE_PLUSARGS)).log

# One unit bench run, chosen by TB, FLIST, SEED and PLUSARGS
COVERAGE_UNIT_DIR = $(COVERAGE_ROOT)/$(call unit_cov_name,$(TB),$(FLIST))
COVERAGE_UNIT_LOG = $(COVERAGE_UNIT_DIR)/runs/$(SEED)$(call plusargs_tag,$(PLUSARGS)).log

# One detector run, chosen by TB, FLIST, SEED and PLUSARGS
COVERAGE_DET_DIR = $(COVERAGE_ROOT)/$(call det_cov_name,$(TB):$(FLIST))

# The runs are sub-makes of the makefile that included this one, and they
# take the command line's variables along
COVERAGE_MAKE = $(MAKE) -f $(firstword $(MAKEFILE_LIST))

ifneq ($(filter coverage coverage-build,$(MAKECMDGOALS)),)
$(foreach cfg,$(COVERAGE_CFGS),$(call write_key,$(COVERAGE_ROOT)/$(cfg)/build.key,$(call coverage_key,$(cfg))))
$(foreach name,$(COVERAGE_UNIT_NAMES),$(call write_key,$(COVERAGE_ROOT)/$(name)/build.key,$(call unit_cov_key,$(name))))
$(foreach name,$(DET_COVERAGE_NAMES),$(call write_key,$(COVERAGE_ROOT)/$(name)/build.key,$(call det_cov_key,$(name))))
endif
ifneq ($(filter coverage-unit-build,$(MAKECMDGOALS)),)
$(call write_key,$(COVERAGE_UNIT_DIR)/build.key,$(call unit_cov_key,$(call unit_cov_name,$(TB),$(FLIST))))
endif

.PHONY: coverage coverage-build coverage-run coverage-unit-build coverage-unit-run coverage-det-run coverage-report

# The coverage build takes longer than the simulator's on two cores
$(COVERAGE_ROOT)/%/build.ok: BUILD_TIMEOUT = $(COVERAGE_BUILD_TIMEOUT)

# Unit benches, each from its own file list
$(COVERAGE_ROOT)/unit-%/build.ok: $(SIM_SOURCES) $(COVERAGE_ROOT)/unit-%/build.key
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(call unit_cov_list,unit-$*) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(call unit_cov_list,unit-$*) > $(@D)/files.f
	echo "building the coverage bench unit-$*"
	date +%s > $(@D)/build.start
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(call unit_cov_bench,unit-$*))
	echo "coverage bench unit-$* built in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
	touch $@

# Detector benches, each from its own file list
$(COVERAGE_ROOT)/det-%/build.ok: $(SIM_SOURCES) $(COVERAGE_ROOT)/det-%/build.key
	rm -f $@
	mkdir -p $(@D)
	[ -n "$(call det_cov_pair,det-$*)" ] || { echo "det-$* is not in DET_COVERAGE_BENCHES"; exit 1; }
	$(call need_files,$(call det_cov_flist,$(call det_cov_pair,det-$*)) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(call det_cov_flist,$(call det_cov_pair,det-$*)) > $(@D)/files.f
	echo "building the coverage bench det-$*"
	date +%s > $(@D)/build.start
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(call det_cov_bench,$(call det_cov_pair,det-$*)))
	echo "coverage bench det-$* built in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
	touch $@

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

coverage-build: $(COVERAGE_BUILDS) $(COVERAGE_UNIT_BUILDS) $(DET_COVERAGE_BUILDS)

coverage-unit-build: $(COVERAGE_UNIT_DIR)/build.ok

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

coverage-unit-run:
	[ -n "$(TB)" ] && [ -n "$(FLIST)" ] || { echo "TB and FLIST must be set"; exit 1; }
	[ -f $(COVERAGE_UNIT_DIR)/build.ok ] || { echo "no coverage build of $(TB), see $(COVERAGE_UNIT_DIR)/build.log"; exit 1; }
	mkdir -p $(COVERAGE_UNIT_DIR)/runs
	rm -f $(basename $(COVERAGE_UNIT_LOG)).dat
	$(call cov_execute,$(COVERAGE_UNIT_DIR),$(TB),$(SEED),+seed=$(SEED) $(PLUSARGS),$(COVERAGE_UNIT_LOG)); \
	  rc=$$?; $(call judge_log,$(COVERAGE_UNIT_LOG),$$rc,$(COV_ERROR_PATTERN),$(strip coverage $(TB) $(SEED) $(PLUSARGS)))

# A detector run is a unit bench run in the detector's build folder
coverage-det-run: COVERAGE_UNIT_DIR = $(COVERAGE_DET_DIR)
coverage-det-run: coverage-unit-run

# The chosen runs, one a line as kind, configuration or bench, test or file
# list, seed and plusargs: every line of the top-level list at a coverage
# configuration whose test is chosen, every line of the unit list at a chosen
# file list and the chosen lines of the detector's and equalizer's lists. The
# counts of earlier runs go with it.
coverage-list:
	$(call need_files,$(TOP_TESTS) $(UNIT_TESTS) $(DET_COVERAGE_LISTS) $(EQ_COVERAGE_LISTS) $(COVERAGE_EXCLUSIONS) \
	  $(COVERAGE_COVER_WAIVERS))
	rm -rf $(addsuffix /runs,$(addprefix $(COVERAGE_ROOT)/,$(COVERAGE_BENCH_NAMES)))
	mkdir -p $(COVERAGE_ROOT)
	{ $(call clean_list,$(TOP_TESTS)) | \
	    awk -v pairs=' $(strip $(COVERAGE_PAIRS)) ' 'index(pairs, " " $$1 "/" $$2 " ") { print "top", $$0 }'; \
	  $(call clean_list,$(UNIT_TESTS)) | \
	    awk -v lists=' $(strip $(COVERAGE_UNIT_LISTS)) ' 'index(lists, " " $$2 " ") { print "unit", $$0 }'; \
	  cat $(DET_COVERAGE_LISTS) | $(call clean_list,-) | \
	    awk -v benches=' $(strip $(DET_COVERAGE_BENCHES)) ' -v pairs=' $(strip $(DET_COVERAGE_PAIRS)) ' \
	    '{ test = ""; for (i = 4; i <= NF; i++) if ($$i ~ /^\+test=/) test = substr($$i, 7) } \
	    index(benches, " " $$1 ":" $$2 " ") && (index(pairs, " " $$2 "/" test " ") || index(pairs, " " $$2 "/* ")) \
	    { print "det", $$0 }'; \
	  $(eq_coverage_runs); \
	} > $(COVERAGE_ROOT)/runs.list
	for cfg in $(COVERAGE_CFGS); do \
	  grep -q "^top $$cfg " $(COVERAGE_ROOT)/runs.list || { echo "no chosen run of $(TOP_TESTS) at $$cfg"; exit 1; }; \
	done
	for list in $(COVERAGE_UNIT_LISTS); do \
	  grep -q "^unit [^ ]* $$list " $(COVERAGE_ROOT)/runs.list || { echo "no run of $(UNIT_TESTS) with $$list"; exit 1; }; \
	done
	for pair in $(DET_COVERAGE_BENCHES); do \
	  grep -q "^det $${pair%%:*} $${pair#*:} " $(COVERAGE_ROOT)/runs.list || { echo "no chosen run of $$pair"; exit 1; }; \
	done
	$(eq_coverage_check)
	echo "$$(wc -l < $(COVERAGE_ROOT)/runs.list) coverage runs in $(COVERAGE_ROOT)/runs.list"

# Build folder of a line of the runs list, read into kind, first and second
define coverage_bench_of
case $$kind in top) bench=$$first;; *) bench=$$kind-$$first-$$(basename $$second .f);; esac
endef

# One line of the runs list, by its number
coverage-line:
	line=$$(sed -n '$(LINE)p' $(COVERAGE_ROOT)/runs.list 2>/dev/null); \
	[ -n "$$line" ] || { echo "no line '$(LINE)' in $(COVERAGE_ROOT)/runs.list"; exit 1; }; \
	read -r kind first second seed plusargs <<< "$$line"; \
	case $$kind in \
	  top) $(COVERAGE_MAKE) coverage-run COVERAGE_CFG=$$first COVERAGE_TEST=$$second COVERAGE_SEED=$$seed \
	    COVERAGE_PLUSARGS="$$plusargs";; \
	  unit) $(COVERAGE_MAKE) coverage-unit-run TB=$$first FLIST=$$second SEED=$$seed PLUSARGS="$$plusargs";; \
	  *) $(COVERAGE_MAKE) coverage-$$kind-run TB=$$first FLIST=$$second SEED=$$seed PLUSARGS="$$plusargs";; \
	esac

# Every line of the runs list, JOBS runs at a time
coverage-runs:
	[ -f $(COVERAGE_ROOT)/runs.list ] || { echo "no $(COVERAGE_ROOT)/runs.list, see make coverage-list"; exit 1; }
	echo "running $$(wc -l < $(COVERAGE_ROOT)/runs.list) coverage runs on $(JOBS) jobs"
	start=$$(date +%s); status=0; running=0; \
	for number in $$(seq $$(wc -l < $(COVERAGE_ROOT)/runs.list)); do \
	  if [ $$running -ge $(JOBS) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	  $(COVERAGE_MAKE) coverage-line LINE=$$number < /dev/null & \
	  running=$$((running + 1)); \
	done; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	echo "coverage runs took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# The list, the builds, the runs and the report. A failed run fails the
# target once the report is printed.
coverage:
	$(COVERAGE_MAKE) coverage-list
	start=$$(date +%s); \
	$(COVERAGE_MAKE) -j$(COVERAGE_BUILD_JOBS) coverage-build || exit 1; \
	echo "coverage builds took $$(( $$(date +%s) - start )) s"
	status=0; \
	$(COVERAGE_MAKE) coverage-runs || status=1; \
	$(COVERAGE_MAKE) coverage-report || status=1; \
	[ $$status -eq 0 ] || echo "coverage FAILED"; \
	exit $$status

# Merge and report of the counts that the last runs left. A line of the runs
# list that left no counts fails the report once it is printed.
coverage-report:
	status=0; \
	python3 scripts/coverage_report.py --merge-command '$(COV_MERGE_COMMAND)' --merged $(COVERAGE_ROOT)/merged.dat \
	  --rtl-dir $(COVERAGE_RTL_DIR) $(addprefix --exclusions ,$(COVERAGE_EXCLUSIONS)) --minimum $(COVERAGE_MIN) \
	  $(addprefix --cover-waivers ,$(COVERAGE_COVER_WAIVERS)) \
	  $(if $(COVERAGE_CFGS),--expect decoder) $(if $(DET_COVERAGE_BENCHES),--expect detector) \
	  $(if $(EQ_COVERAGE_BENCHES),--expect equalizer) \
	  --report $(COVERAGE_ROOT)/uncovered.txt \
	  $(sort $(wildcard $(addsuffix /runs/*.dat,$(addprefix $(COVERAGE_ROOT)/,$(COVERAGE_BENCH_NAMES))))) || status=1; \
	if [ ! -f $(COVERAGE_ROOT)/runs.list ]; then echo "no $(COVERAGE_ROOT)/runs.list"; status=1; fi; \
	while read -r kind first second seed plusargs; do \
	  $(coverage_bench_of); \
	  tag=$${plusargs:+_$$(printf '%s' "$$plusargs" | md5sum | cut -c1-8)}; \
	  counts=$(COVERAGE_ROOT)/$$bench/runs/$$([ $$kind != top ] || echo $${second}_)$$seed$$tag.dat; \
	  [ -f $$counts ] || { echo "no counts from coverage run $$kind $$first $$second $$seed $$plusargs"; status=1; }; \
	done < <(cat $(COVERAGE_ROOT)/runs.list 2>/dev/null); \
	exit $$status

# ---------------------------------------------------------------------------
# Equalizer
# ---------------------------------------------------------------------------

# Equalizer benches as bench:file list, and their runs, chosen as for the
# detector by the +test= name of their lines in the equalizer's lists
# (EQ_COVERAGE_TESTS_<list name>, where * takes every line). No line of these
# benches runs in Verilator outside this target. A run takes seconds, so
# every line but perf is taken, and the builds set the time.
EQ_COVERAGE_BENCHES ?= brd_eq_top_tb:dv/eq/cfg/default.f brd_eq_top_tb:dv/eq/cfg/a6_o6_t6_i4_n256.f \
  brd_eq_nco_tb:dv/eq/unit/nco/tb.f brd_eq_core_tb:dv/eq/unit/core/tb.f brd_eq_back_tb:dv/eq/unit/back/tb.f
EQ_COVERAGE_TESTS_default ?= random events phases decision_state offsets mark_offsets end_after_mark back_to_back \
  coef_load regs_mid_read lms regs counters reset_mid
EQ_COVERAGE_TESTS_a6_o6_t6_i4_n256 ?= *
EQ_COVERAGE_TESTS_tb ?= *
EQ_COVERAGE_LISTS ?= dv/tests/eq_top.list dv/tests/eq_units.list
COVERAGE_EXCLUSIONS += $(if $(EQ_COVERAGE_BENCHES),dv/coverage/eq_exclusions.txt)

# A build is named by its bench and file list, eq-brd_eq_top_tb-default for
# brd_eq_top_tb:dv/eq/cfg/default.f
eq_cov_name = eq-$(call det_cov_bench,$(1))-$(basename $(notdir $(call det_cov_flist,$(1))))
eq_cov_pair = $(firstword $(foreach pair,$(EQ_COVERAGE_BENCHES),$(if $(filter $(1),$(call eq_cov_name,$(pair))),$(pair))))
eq_cov_key = $(RAM_MODELS_LIST) $(subst :, ,$(call eq_cov_pair,$(1))) $(DPI_SOURCES) $(DPI_INCLUDE) $(COV_QUICK_MAKEFLAGS)
EQ_COVERAGE_NAMES = $(foreach pair,$(EQ_COVERAGE_BENCHES),$(call eq_cov_name,$(pair)))
EQ_COVERAGE_PAIRS = $(foreach pair,$(EQ_COVERAGE_BENCHES),$(addprefix $(call det_cov_flist,$(pair))/,\
  $(EQ_COVERAGE_TESTS_$(basename $(notdir $(call det_cov_flist,$(pair)))))))
COVERAGE_EQ_DIR = $(COVERAGE_ROOT)/$(call eq_cov_name,$(TB):$(FLIST))

ifneq ($(filter coverage coverage-build,$(MAKECMDGOALS)),)
$(foreach name,$(EQ_COVERAGE_NAMES),$(call write_key,$(COVERAGE_ROOT)/$(name)/build.key,$(call eq_cov_key,$(name))))
endif

coverage-build: $(foreach name,$(EQ_COVERAGE_NAMES),$(COVERAGE_ROOT)/$(name)/build.ok)

$(COVERAGE_ROOT)/eq-%/build.ok: $(SIM_SOURCES) $(COVERAGE_ROOT)/eq-%/build.key
	rm -f $@
	mkdir -p $(@D)
	[ -n "$(call eq_cov_pair,eq-$*)" ] || { echo "eq-$* is not in EQ_COVERAGE_BENCHES"; exit 1; }
	$(call need_files,$(call det_cov_flist,$(call eq_cov_pair,eq-$*)) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(call det_cov_flist,$(call eq_cov_pair,eq-$*)) > $(@D)/files.f
	echo "building the coverage bench eq-$*"
	date +%s > $(@D)/build.start
	$(call cov_compile_quick,$(@D),$(@D)/files.f,$(call det_cov_bench,$(call eq_cov_pair,eq-$*)))
	echo "coverage bench eq-$* built in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
	touch $@

# An equalizer run is a unit bench run in the equalizer's build folder
.PHONY: coverage-eq-run
coverage-eq-run: COVERAGE_UNIT_DIR = $(COVERAGE_EQ_DIR)
coverage-eq-run: coverage-unit-run

# Lines of the runs list, and a check that every bench has one. The runs
# start from zero, not from a random state. From a random state the output of
# brd_rst_sync can start low with no falling edge, so the flops take their
# reset only at the first clock edge, and the port and output checkers fail
# there on their reset values, which a low reset would hold in silicon.
define eq_coverage_runs
cat $(EQ_COVERAGE_LISTS) | $(call clean_list,-) | \
  awk -v benches=' $(strip $(EQ_COVERAGE_BENCHES)) ' -v pairs=' $(strip $(EQ_COVERAGE_PAIRS)) ' \
  '{ test = ""; for (i = 4; i <= NF; i++) if ($$i ~ /^\+test=/) test = substr($$i, 7) } \
  index(benches, " " $$1 ":" $$2 " ") && (index(pairs, " " $$2 "/" test " ") || index(pairs, " " $$2 "/* ")) \
  { sub(/ \+start_random/, ""); print "eq", $$0 }'
endef
define eq_coverage_check
for pair in $(EQ_COVERAGE_BENCHES); do \
  grep -q "^eq $${pair%%:*} $${pair#*:} " $(COVERAGE_ROOT)/runs.list || { echo "no chosen run of $$pair"; exit 1; }; \
done
endef

# Every build, and the key of the one build that make coverage-bench makes
COVERAGE_BENCH_NAMES = $(COVERAGE_CFGS) $(COVERAGE_UNIT_NAMES) $(DET_COVERAGE_NAMES) $(EQ_COVERAGE_NAMES)
coverage_bench_key = $(if $(filter unit-%,$(1)),$(call unit_cov_key,$(1)),$(if $(filter det-%,$(1)),\
  $(call det_cov_key,$(1)),$(if $(filter eq-%,$(1)),$(call eq_cov_key,$(1)),$(call coverage_key,$(1)))))

ifneq ($(filter coverage-bench,$(MAKECMDGOALS)),)
ifeq ($(filter $(COVERAGE_BENCH),$(COVERAGE_BENCH_NAMES)),)
$(error COVERAGE_BENCH must be one of $(COVERAGE_BENCH_NAMES))
endif
$(call write_key,$(COVERAGE_ROOT)/$(COVERAGE_BENCH)/build.key,$(call coverage_bench_key,$(COVERAGE_BENCH)))
endif

.PHONY: coverage-list coverage-line coverage-bench coverage-runs
coverage-bench: $(COVERAGE_ROOT)/$(COVERAGE_BENCH)/build.ok
