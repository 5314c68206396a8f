# Build, lint and test of the decoder. Tool commands are in tools/flow.mk.

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:
MAKEFLAGS += --no-print-directory
ifndef VERBOSE
.SILENT:
endif

# Design and testbench
TOP ?= brd_top
TB_TOP ?= brd_tb
BUILD_DIR ?= build

DEFAULT_CFG_LIST ?= rtl/brd_cfg.f
UNITS_LIST ?= rtl/brd_units.f
CFG_DIR ?= dv/cfg
TB_LIST ?= dv/tb/tb.f
CHECKERS_LIST ?= dv/checkers/checkers.f
RAM_MODELS_LIST ?= dv/ram_models/models.f
RAM_MODELS_DIR ?= dv/ram_models
MACRO_MODELS ?= $(sort $(wildcard $(RAM_MODELS_DIR)/fakeram7_*.sv))
MACRO_NAMES ?= $(basename $(notdir $(MACRO_MODELS)))
MODEL_DIR ?= dv/model
DPI_SOURCES ?= $(sort $(wildcard $(MODEL_DIR)/src/*.c))
DPI_INCLUDE ?= $(MODEL_DIR)/include
TABLES_CHECK ?= python3 scripts/gen_tables.py --check
LINT_WAIVERS ?= $(wildcard rtl/brd_lint.vlt)
SYN_SDC ?= syn/brd_top.sdc

DEFAULT_RTL_LISTS = $(DEFAULT_CFG_LIST) $(UNITS_LIST)
cfg_list = $(if $(filter default,$(1)),$(DEFAULT_CFG_LIST),$(CFG_DIR)/$(1).f)

# One test
CFG ?= default
TEST ?= converge
SEED ?= 1
PLUSARGS ?=
TB ?=
FLIST ?=

# Test lists and limits
TOP_TESTS ?= dv/tests/top.list
UNIT_TESTS ?= dv/tests/units.list
KNOWN_ISSUES ?= dv/tests/known_issues.list
MUTANT_TABLE ?= dv/mutants/mutants.tsv
# Units whose share of the mutant table runs in make test
MUTANT_UNITS ?= in mem vnu cnu sched term out
DET_MUTANT_TABLE ?= dv/mutants/det_mutants.tsv
DET_MUTANT_UNITS ?= in bmu acs engine out regs
EQ_MUTANT_TABLE ?= dv/mutants/eq_mutants.tsv
EQ_MUTANT_UNITS ?= in nco interp fir lms ted zps sync out regs
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
BUILD_TIMEOUT ?= 900
RANDOM_START_PLUSARG := +start_random

include tools/flow.mk

# Testbench sources, for rebuilds
SOURCE_DIRS := $(sort rtl dv $(dir $(DEFAULT_CFG_LIST) $(UNITS_LIST) $(TB_LIST) $(CHECKERS_LIST) $(FLIST)))
SIM_SOURCES := $(sort $(shell find $(SOURCE_DIRS) -type f \( -name '*.sv' -o -name '*.svh' \
  -o -name '*.v' -o -name '*.f' -o -name '*.c' -o -name '*.h' \) -not -name study.c -not -name det_study.c 2>/dev/null)) \
  Makefile tools/flow.mk

plusargs_tag = $(if $(strip $(1)),_$(shell printf '%s' '$(strip $(1))' | md5sum | cut -c1-8))

# A build also depends on its key, the lists and sources it was made from,
# which is rewritten only when it changes
SIM_KEY = $(call cfg_list,$(CFG)) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST) \
  $(TB_TOP) $(DPI_SOURCES) $(DPI_INCLUDE)
UNIT_KEY = $(RAM_MODELS_LIST) $(FLIST) $(TB) $(DPI_SOURCES) $(DPI_INCLUDE)
write_key = $(shell mkdir -p $(dir $(1)) && { printf '%s\n' '$(strip $(2))' | cmp -s - $(1) || \
  printf '%s\n' '$(strip $(2))' > $(1); })

SIM_DIR = $(BUILD_DIR)/sim/$(CFG)
SIM_LOG = $(SIM_DIR)/$(TEST)_$(SEED)$(call plusargs_tag,$(PLUSARGS)).log
COV_DIR = $(BUILD_DIR)/cov/$(CFG)
COV_LOG = $(COV_DIR)/$(TEST)_$(SEED)$(call plusargs_tag,$(PLUSARGS)).log
UNIT_DIR = $(BUILD_DIR)/unit/$(TB)/$(basename $(notdir $(FLIST)))
UNIT_LOG = $(UNIT_DIR)/$(SEED)$(call plusargs_tag,$(PLUSARGS)).log

ifneq ($(filter sim sim-build,$(MAKECMDGOALS)),)
$(call write_key,$(SIM_DIR)/build.key,$(SIM_KEY))
endif
ifneq ($(filter sim-cov,$(MAKECMDGOALS)),)
$(call write_key,$(COV_DIR)/build.key,$(SIM_KEY))
endif
ifneq ($(filter unit unit-build,$(MAKECMDGOALS)),)
$(call write_key,$(UNIT_DIR)/build.key,$(UNIT_KEY))
endif

.PHONY: help mutants wordlength fer tools-check lint elab tables-check model sim sim-build sim-run sim-cov unit unit-build \
  unit-run synth equiv test ci run-items summary ci-times clean

help:
	echo "make tools-check     every tool of the flow on PATH, with its version"
	echo "make lint            Verilator and slang on the default build"
	echo "make elab            synthesis read of the default build (latches, loops, drivers)"
	echo "make tables-check    generated tables against the code properties"
	echo "make model           C reference model"
	echo "make sim CFG=default TEST=name SEED=n [PLUSARGS=...]"
	echo "make sim-cov CFG=default TEST=name SEED=n [PLUSARGS=...]   coverage build"
	echo "make unit TB=top FLIST=list.f SEED=n [PLUSARGS=...]"
	echo "make test            every check, unit and top-level test, in parallel"
	echo "make ci              lint, elab, coverage, proofs and test, with the wall time of each stage"
	echo "make ci-times        item times of a make ci log into .ci/item_times.txt, for the start order"
	echo "make synth           synthesis of the default build at the slow corner"
	echo "make equiv           synthesis, then equivalence of the netlist with the RTL"
	echo "make synth-report    figures of the last synthesis"
	echo "make pnr             synthesis and layout of Z = 32, P = 8 at both corners"
	echo "make pnr-report      figures of the last make pnr, checked again"
	echo "make pnr-signoff     final report and sign-off hook again on the last make pnr, then its figures"
	echo "make equiv-routed    equivalence of the routed netlist of make pnr with the RTL"
	echo "make mutants         every row of the decoder's, detector's and equalizer's mutant tables against its test"
	echo "make wordlength      C2V error of W_m = 5, 6 and 7 against the float model"
	echo "make fer             sector failure rate of the fixed and float models"
	echo "make coverage        line, branch and cover-point coverage of the RTL"
	echo "make perf            200-sector cycle and throughput runs of the default build"
	echo "make formal          every proof of formal/, its cover and its deliberate test bug"
	echo "make gls             netlist of Z = 32, P = 8 through a top-level test and from unknown values"
	echo "make det-lint        Verilator and slang on the detector's shipped build"
	echo "make det-elab        synthesis read of the detector (latches, loops, drivers)"
	echo "make det-vunit-build TB=bench FLIST=list.f, then det-vunit-run SEED=n   detector unit bench in Verilator"
	echo "make det-synth       synthesis of the detector at the slow corner (det-synth-report for its figures)"
	echo "make det-equiv       detector synthesis, then equivalence of its netlist with the RTL"
	echo "make det-pnr         detector synthesis and layout at E = 2 at both corners (det-pnr-report for its figures, det-pnr-signoff to report again)"
	echo "make det-equiv-routed  equivalence of the routed netlist of make det-pnr with the RTL"
	echo "make det-gls         routed netlist of make det-pnr through two top-level tests and from unknown values"
	echo "make det-perf        200 back-to-back detector sectors: cycles a sector and latency"
	echo "make det-fer         sector failure rate of the detector chains through the decoder's model"
	echo "make det-wordlength  detector word lengths against its float model"
	echo "make eq-lint         Verilator and slang on the equalizer's shipped build"
	echo "make eq-elab         synthesis read of the equalizer (latches, loops, drivers)"
	echo "make eq-synth        synthesis of the equalizer at the slow corner (eq-synth-report for its figures)"
	echo "make eq-equiv        equalizer synthesis, then equivalence of its netlist with the RTL"
	echo "make eq-pnr          equalizer synthesis and layout of its smallest test configuration at both corners"
	echo "make eq-pnr-signoff  final report and sign-off hook again on the last make eq-pnr, then its figures"
	echo "make eq-equiv-routed equivalence of the routed netlist of make eq-pnr with the RTL"
	echo "make eq-gls          routed netlist of make eq-pnr through a top-level test and from unknown values"
	echo "make eq-perf         200 back-to-back equalizer reads at +0.2% and -0.2%: throughput and latency"
	echo "make eq-fer          sector failure rate of the equalizers through the detector and decoder models"
	echo "make eq-wordlength   equalizer word lengths and loop step response against its float model"

# Fails on a missing file, naming every one
define need_files
missing=0; \
for file in $(1); do \
  [ -f "$$file" ] || { echo "missing file $$file"; missing=1; }; \
done; \
[ $$missing -eq 0 ]
endef

# Verdict of one simulation log
# $(1) log, $(2) exit status, $(3) error pattern of the simulator, $(4) name
define judge_log
if [ $(2) -eq 124 ] || [ $(2) -eq 137 ]; then reason="time-out after $(TEST_TIMEOUT) s"; \
elif grep -qE '^TEST FAILED|$(3)' $(1); then reason="failure reported"; \
elif [ $(2) -ne 0 ]; then reason="simulator exit status $(2)"; \
elif ! grep -qE '^TEST PASSED[[:space:]]*$$' $(1); then reason="no TEST PASSED line"; \
else reason=""; fi; \
if [ -n "$$reason" ]; then \
  grep -E '^TEST FAILED|$(3)' $(1) | head -n 10; \
  echo "FAILED $(4): $$reason, see $(1)"; exit 1; \
fi; \
echo "PASSED $(4)"
endef

# Static checks
tools-check:
	$(check_tools)

lint:
	$(call need_files,$(DEFAULT_RTL_LISTS) $(RAM_MODELS_LIST))
	$(call lint_rtl,$(DEFAULT_RTL_LISTS) $(RAM_MODELS_LIST),$(TOP),$(BUILD_DIR)/lint)
	echo "lint clean"

elab:
	$(call need_files,$(DEFAULT_RTL_LISTS))
	$(call elab_rtl,$(DEFAULT_RTL_LISTS),$(TOP),$(BUILD_DIR)/elab/elab.log)
	echo "elaboration clean"

tables-check:
	$(TABLES_CHECK)

model:
	$(MAKE) -C $(MODEL_DIR)

# Top-level testbench, built once for each configuration
$(BUILD_DIR)/sim/%/build.ok: $(SIM_SOURCES) $(BUILD_DIR)/sim/%/build.key
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST))
	printf -- '-f %s\n' $(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) \
	  $(TB_LIST) > $(@D)/files.f
	$(call sim_compile,$(@D),$(@D)/files.f,$(TB_TOP))
	touch $@

sim-build: $(SIM_DIR)/build.ok

sim: sim-build
	$(MAKE) sim-run

sim-run:
	[ -f $(SIM_DIR)/build.ok ] || { echo "no testbench build for CFG=$(CFG), see $(SIM_DIR)/build.log"; exit 1; }
	$(call sim_execute,$(SIM_DIR),$(SIM_DIR)/files.f,$(TB_TOP),$(SEED),+test=$(TEST) +seed=$(SEED) $(PLUSARGS),$(SIM_LOG)); \
	  rc=$$?; $(call judge_log,$(SIM_LOG),$$rc,$(SIM_ERROR_PATTERN),$(strip $(CFG) $(TEST) $(SEED) $(PLUSARGS)))

# The same testbench with coverage
$(BUILD_DIR)/cov/%/build.ok: $(SIM_SOURCES) $(BUILD_DIR)/cov/%/build.key
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) $(TB_LIST))
	printf -- '-f %s\n' $(call cfg_list,$*) $(UNITS_LIST) $(RAM_MODELS_LIST) $(CHECKERS_LIST) \
	  $(TB_LIST) > $(@D)/files.f
	$(call cov_compile,$(@D),$(@D)/files.f,$(TB_TOP))
	touch $@

sim-cov: $(COV_DIR)/build.ok
	$(call cov_execute,$(COV_DIR),$(TB_TOP),$(SEED),+test=$(TEST) +seed=$(SEED) $(PLUSARGS),$(COV_LOG)); \
	  rc=$$?; $(call judge_log,$(COV_LOG),$$rc,$(COV_ERROR_PATTERN),$(strip $(CFG) $(TEST) $(SEED) $(PLUSARGS)))

# Unit testbenches, each with its own file list
$(BUILD_DIR)/unit/%/build.ok: $(SIM_SOURCES) $(BUILD_DIR)/unit/%/build.key
	[ -n "$(FLIST)" ] || { echo "FLIST is not set"; exit 1; }
	rm -f $@
	mkdir -p $(@D)
	$(call need_files,$(FLIST) $(RAM_MODELS_LIST))
	printf -- '-f %s\n' $(RAM_MODELS_LIST) $(FLIST) > $(@D)/files.f
	$(call sim_compile,$(@D),$(@D)/files.f,$(TB))
	touch $@

unit-build: $(UNIT_DIR)/build.ok

unit: unit-build
	$(MAKE) unit-run

# A random start state goes to the unit under test, named by its bench
unit-run: TOP = $(patsubst %_tb,%,$(TB))
unit-run:
	[ -n "$(TB)" ] || { echo "TB is not set"; exit 1; }
	[ -f $(UNIT_DIR)/build.ok ] || { echo "no build of $(TB), see $(UNIT_DIR)/build.log"; exit 1; }
	$(call sim_execute,$(UNIT_DIR),$(UNIT_DIR)/files.f,$(TB),$(SEED),+seed=$(SEED) $(PLUSARGS),$(UNIT_LOG)); \
	  rc=$$?; $(call judge_log,$(UNIT_LOG),$$rc,$(SIM_ERROR_PATTERN),$(strip $(TB) $(SEED) $(PLUSARGS)))

# Synthesis and equivalence of the default build
synth:
	$(call need_files,$(DEFAULT_RTL_LISTS) $(SYN_SDC))
	$(call synth_run,$(TOP),$(DEFAULT_RTL_LISTS),$(SYN_SDC),$(BUILD_DIR)/syn)

equiv: synth
	$(call equiv_run,$(TOP),$(DEFAULT_RTL_LISTS),$(BUILD_DIR)/syn,net.v,synth)

mutants:
	status=0; \
	python3 scripts/mutants.py run --jobs $(JOBS) || status=1; \
	python3 scripts/mutants.py run --design det --jobs $(JOBS) || status=1; \
	python3 scripts/mutants.py run --design eq --jobs $(JOBS) || status=1; \
	exit $$status

# Studies of the fixed-point model against the float model, outside CI
include dv/model/study.mk

wordlength:
	python3 scripts/wordlength.py

fer:
	python3 scripts/fer.py

# Test runner
# Every check becomes an item file under build/test/items: its label, command,
# known flag, time limit, stage and the items it waits for. scripts/ci_order.py
# ranks the items by the longest chain of expected time that each one starts,
# with the times of ITEM_TIMES, and a second make runs them in that order. The
# summary counts the results and gives the wall time of each stage. The unit
# benches of the coverage merge also run in Verilator in make test. make ci
# leaves those items out, because its coverage items build and run the same
# benches in the same folders, and it leaves out the detector's Verilator
# unit runs that coverage makes.
TEST_DIR := $(BUILD_DIR)/test
ITEM_DIR := $(TEST_DIR)/items
ITEM_TIMES ?= .ci/item_times.txt
# Verilator builds compile on HEAVY_ITEM_JOBS cores each, and only
# HEAVY_LANES of them run at once, because a compile job of a decoder build
# takes up to 1 GB
HEAVY_LANES ?= 3
HEAVY_ITEM_JOBS ?= 4
# The items run in makes of their own, without the jobserver, but with the
# variables of the command line
RUN_MAKE := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory $(MAKEOVERRIDES)

test: ITEM_GROUPS := checks
ci: ITEM_GROUPS := static checks

define write_items
item_stage() { \
  case $$1 in 0[012]-*) echo builds;; 03-*|5*) echo coverage;; 2*) echo unit tests;; 3[01]-*) echo top tests;; \
    39-*|4*) echo mutants;; 6*) echo proofs;; *) echo static checks;; esac; \
}; \
item() { printf '%s\n' "$$2" "$$3" "$$4" "$$5" "$$(item_stage $$1)" "$$6" > $(ITEM_DIR)/$$1.item; }; \
clean_list() { sed -e 's/#.*//' -e 's/[[:space:]]\+/ /g' -e 's/^ //' -e 's/ $$//' -e '/^$$/d' "$$1"; }; \
run_limit=$$(( $(TEST_TIMEOUT) + 60 )); \
build_limit=$$(( $(BUILD_TIMEOUT) + 60 )); \
verilator_limit=$$(( $(COVERAGE_BUILD_TIMEOUT) + 60 )); \
if [[ " $(ITEM_GROUPS) " == *" static "* ]]; then \
  item 09-tools "tools-check" "$(RUN_MAKE) tools-check" "" 60; \
  item 10-lint "lint" "$(RUN_MAKE) lint" "" $$build_limit; \
  item 11-elab "elab" "$(RUN_MAKE) elab" "" $$build_limit; \
  item 14-det-lint "detector lint" "$(RUN_MAKE) det-lint" "" $$build_limit; \
  item 15-det-elab "detector elab" "$(RUN_MAKE) det-elab" "" $$build_limit; \
  item 16-eq-lint "equalizer lint" "$(RUN_MAKE) eq-lint" "" $$build_limit; \
  item 17-eq-elab "equalizer elab" "$(RUN_MAKE) eq-elab" "" $$build_limit; \
  if $(RUN_MAKE) coverage-list > $(TEST_DIR)/coverage-list.log 2>&1; then \
    item 50-coverage-list "coverage run list" "cat $(TEST_DIR)/coverage-list.log" "" 10; \
    for bench in $(COVERAGE_BENCH_NAMES); do \
      item 03-covbuild-$$bench "coverage build $$bench" \
        "$(RUN_MAKE) coverage-bench COVERAGE_BENCH=$$bench JOBS=$(HEAVY_ITEM_JOBS)" "" $$verilator_limit; \
    done; \
    number=0; runs=""; \
    while read -r kind first second seed plusargs; do \
      number=$$((number + 1)); tag=$$(printf '%03d' $$number); \
      $(coverage_bench_of); \
      item 51-cov-$$tag "coverage $$kind $$first $$second $$seed$${plusargs:+ $$plusargs}" \
        "$(RUN_MAKE) coverage-line LINE=$$number" "" $$run_limit 03-covbuild-$$bench; \
      runs="$$runs 51-cov-$$tag"; \
    done < $(COVERAGE_ROOT)/runs.list; \
    item 59-coverage-report "coverage report" "$(RUN_MAKE) coverage-report" "" $$build_limit "$$runs"; \
  else \
    item 50-coverage-list "coverage run list" "cat $(TEST_DIR)/coverage-list.log; exit 1" "" 10; \
  fi; \
  $(foreach name,$(FORMAL_NAMES),item 60-formal-$(name) "formal $(name)" "$(RUN_MAKE) formal-$(name)" "" \
    $$(( $(call formal_limit,$(name)) + 120 )); \
    item 61-formal-cover-$(name) "formal $(name) cover" "$(RUN_MAKE) formal-cover-$(name)" "" \
    $$(( $(call formal_limit,$(name)) + 120 )); \
    item 62-formal-planted-$(name) "formal $(name) planted" "$(RUN_MAKE) formal-planted-$(name)" "" \
    $$(( $(call formal_limit,$(name)) + 120 ));) \
fi; \
item 12-tables "tables-check" "$(RUN_MAKE) tables-check" "" $$build_limit; \
item 12-eq-interp-tables "equalizer interpolator tables" "python3 scripts/gen_eq_interp.py --check" "" $$build_limit; \
item 13-model "model self-tests" "$(RUN_MAKE) -C $(MODEL_DIR) check" "" $$build_limit; \
known_lines=""; \
if [ -f $(KNOWN_ISSUES) ]; then known_lines=$$(clean_list $(KNOWN_ISSUES)); fi; \
cfgs=""; \
if [ -f $(TOP_TESTS) ]; then \
  number=0; \
  while read -r cfg test seed plusargs; do \
    number=$$((number + 1)); tag=$$(printf '%03d' $$number); \
    known=""; \
    if [ -n "$$known_lines" ] && grep -qxF "$$cfg $$test $$seed$${plusargs:+ $$plusargs}" <<< "$$known_lines"; then known=known; fi; \
    item 30-top-$$tag "top $$cfg $$test $$seed$${plusargs:+ $$plusargs}" \
      "$(RUN_MAKE) sim-run CFG=$$cfg TEST=$$test SEED=$$seed PLUSARGS='$$plusargs'" "$$known" $$run_limit 00-build-$$cfg; \
    cfgs="$$cfgs $$cfg"; \
  done < <(clean_list $(TOP_TESTS)); \
else \
  item 19-top-list "top-level test list" "echo missing file $(TOP_TESTS); exit 1" "" 10; \
fi; \
if [ -n "$$known_lines" ]; then \
  number=0; \
  while read -r cfg test seed plusargs; do \
    number=$$((number + 1)); tag=$$(printf '%03d' $$number); \
    if [ "$$cfg $$test" = "equalizer mutant" ]; then continue; fi; \
    if [[ $$test == *.f ]]; then \
      if cat $(wildcard $(UNIT_TESTS) $(DET_UNIT_TESTS) $(DET_TOP_TESTS) $(EQ_UNIT_TESTS) $(EQ_TOP_TESTS)) /dev/null | \
        clean_list - | grep -qxF "$$cfg $$test $$seed$${plusargs:+ $$plusargs}"; then continue; fi; \
      build=$$cfg-$$(basename $$test .f); \
      item 01-build-unit-$$build "build unit $$cfg $$test" "$(RUN_MAKE) unit-build TB=$$cfg FLIST=$$test" "" $$build_limit; \
      item 22-known-$$tag "unit $$cfg $$(basename $$test .f) $$seed$${plusargs:+ $$plusargs}" \
        "$(RUN_MAKE) unit-run TB=$$cfg FLIST=$$test SEED=$$seed PLUSARGS='$$plusargs'" known $$run_limit 01-build-unit-$$build; \
      continue; \
    fi; \
    if [ -f $(TOP_TESTS) ] && clean_list $(TOP_TESTS) | grep -qxF "$$cfg $$test $$seed$${plusargs:+ $$plusargs}"; then continue; fi; \
    item 31-known-$$tag "top $$cfg $$test $$seed$${plusargs:+ $$plusargs}" \
      "$(RUN_MAKE) sim-run CFG=$$cfg TEST=$$test SEED=$$seed PLUSARGS='$$plusargs'" known $$run_limit 00-build-$$cfg; \
    cfgs="$$cfgs $$cfg"; \
  done <<< "$$known_lines"; \
fi; \
for cfg in $$(tr ' ' '\n' <<< "$$cfgs" | sort -u); do \
  item 00-build-$$cfg "build $$cfg" "$(RUN_MAKE) sim-build CFG=$$cfg" "" $$build_limit; \
done; \
number=0; \
for unit_list in $(UNIT_TESTS) $(DET_UNIT_TESTS) $(DET_TOP_TESTS) $(EQ_UNIT_TESTS) $(EQ_TOP_TESTS); do \
  if [ ! -f $$unit_list ]; then \
    item 18-unit-list-$$(basename $$unit_list .list) "unit test list $$unit_list" "echo missing file $$unit_list; exit 1" "" 10; \
    continue; \
  fi; \
  while read -r bench list seed plusargs; do \
    number=$$((number + 1)); tag=$$(printf '%03d' $$number); \
    build=$$bench-$$(basename $$list .f); \
    known=""; \
    if [ -n "$$known_lines" ] && grep -qxF "$$bench $$list $$seed$${plusargs:+ $$plusargs}" <<< "$$known_lines"; then known=known; fi; \
    item 01-build-unit-$$build "build unit $$bench $$list" "$(RUN_MAKE) unit-build TB=$$bench FLIST=$$list" "" $$build_limit; \
    item 20-unit-$$tag "unit $$bench $$(basename $$list .f) $$seed$${plusargs:+ $$plusargs}" \
      "$(RUN_MAKE) unit-run TB=$$bench FLIST=$$list SEED=$$seed PLUSARGS='$$plusargs'" "$$known" $$run_limit 01-build-unit-$$build; \
    if [[ " $(ITEM_GROUPS) " != *" static "* && " $(COVERAGE_UNIT_LISTS) " == *" $$list "* ]]; then \
      item 02-build-vunit-$$build "Verilator build unit $$bench $$list" \
        "$(RUN_MAKE) coverage-unit-build TB=$$bench FLIST=$$list JOBS=$(HEAVY_ITEM_JOBS)" "" $$verilator_limit; \
      item 21-vunit-$$tag "Verilator unit $$bench $$seed$${plusargs:+ $$plusargs}" \
        "$(RUN_MAKE) coverage-unit-run TB=$$bench FLIST=$$list SEED=$$seed PLUSARGS='$$plusargs'" "$$known" $$run_limit \
        02-build-vunit-$$build; \
    fi; \
    if [[ " $(DET_VERILATOR_LISTS) " == *" $$list "* && \
          ( " $(ITEM_GROUPS) " != *" static "* || " $(DET_COVERAGE_FLISTS) " != *" $$list "* ) ]]; then \
      item 02-build-dvunit-$$build "Verilator build unit $$bench $$list" \
        "$(RUN_MAKE) det-vunit-build TB=$$bench FLIST=$$list JOBS=$(HEAVY_ITEM_JOBS)" "" $$verilator_limit; \
      item 21-dvunit-$$tag "Verilator unit $$bench $$(basename $$list .f) $$seed$${plusargs:+ $$plusargs}" \
        "$(RUN_MAKE) det-vunit-run TB=$$bench FLIST=$$list SEED=$$seed PLUSARGS='$$plusargs'" "$$known" $$run_limit \
        02-build-dvunit-$$build; \
    fi; \
  done < <(clean_list $$unit_list); \
done; \
if [ -f $(MUTANT_TABLE) ]; then \
  while IFS=$$'\t' read -r id unit rest; do \
    case "$$id" in ''|id|\#*) continue;; esac; \
    if [[ " $(MUTANT_UNITS) " != *" $$unit "* ]]; then continue; fi; \
    item 40-mutant-$$(printf '%03d' $$id) "mutant $$id ($$unit)" \
      "python3 scripts/mutants.py run --ids $$id --jobs 1 --timeout $$(( $$run_limit + $$build_limit - 60 ))" "" $$(( $$run_limit + $$build_limit )); \
  done < $(MUTANT_TABLE); \
else \
  item 39-mutant-table "mutant table" "echo missing file $(MUTANT_TABLE); exit 1" "" 10; \
fi; \
if [ -f $(DET_MUTANT_TABLE) ]; then \
  while IFS=$$'\t' read -r id unit rest; do \
    case "$$id" in ''|id|\#*) continue;; esac; \
    if [[ " $(DET_MUTANT_UNITS) " != *" $$unit "* ]]; then continue; fi; \
    item 41-det-mutant-$$(printf '%03d' $$id) "detector mutant $$id ($$unit)" \
      "python3 scripts/mutants.py run --design det --ids $$id --jobs 1 --timeout $$(( $$run_limit + $$build_limit - 60 ))" "" $$(( $$run_limit + $$build_limit )); \
  done < $(DET_MUTANT_TABLE); \
else \
  item 39-det-mutant-table "detector mutant table" "echo missing file $(DET_MUTANT_TABLE); exit 1" "" 10; \
fi; \
if [ -f $(EQ_MUTANT_TABLE) ]; then \
  while IFS=$$'\t' read -r id unit rest; do \
    case "$$id" in ''|id|\#*) continue;; esac; \
    if [[ " $(EQ_MUTANT_UNITS) " != *" $$unit "* ]]; then continue; fi; \
    known=""; \
    if [ -n "$$known_lines" ] && grep -qxF "equalizer mutant $$id" <<< "$$known_lines"; then known=known; fi; \
    item 42-eq-mutant-$$(printf '%03d' $$id) "equalizer mutant $$id ($$unit)" \
      "python3 scripts/mutants.py run --design eq --ids $$id --jobs 1 --timeout $$(( $$run_limit + $$build_limit - 60 ))" "$$known" $$(( $$run_limit + $$build_limit )); \
  done < $(EQ_MUTANT_TABLE); \
else \
  item 39-eq-mutant-table "equalizer mutant table" "echo missing file $(EQ_MUTANT_TABLE); exit 1" "" 10; \
fi
endef

# A missing times file only leaves the items ranked by their stage
test ci:
	rm -rf $(TEST_DIR)
	mkdir -p $(ITEM_DIR)
	date +%s > $(TEST_DIR)/start
	$(write_items)
	[ -f $(ITEM_TIMES) ] || echo "no file $(ITEM_TIMES), so the items are ranked by their stage"
	python3 scripts/ci_order.py $(ITEM_DIR) $(addprefix --times ,$(wildcard $(ITEM_TIMES))) --heavy 02- --heavy 03- \
	  --lanes $(HEAVY_LANES) > $(TEST_DIR)/order.mk || { echo "the items could not be ordered"; echo "0 passed, 1 failed"; exit 1; }
	echo "running $$(ls $(ITEM_DIR) | wc -l) items on $(JOBS) jobs"
	$(RUN_MAKE) -k -j$(JOBS) run-items || true
	$(RUN_MAKE) summary

ITEM_IDS := $(sort $(basename $(notdir $(wildcard $(ITEM_DIR)/*.item))))
ifneq ($(filter run-items,$(MAKECMDGOALS)),)
include $(TEST_DIR)/order.mk
endif

run-items: $(patsubst %,$(TEST_DIR)/%.res,$(ITEM_ORDER) $(filter-out $(ITEM_ORDER),$(ITEM_IDS)))

# A result line holds the verdict, the known flag, the start and end times
# and the CPU seconds of the item and everything it ran
$(TEST_DIR)/%.res:
	label=$$(sed -n 1p $(ITEM_DIR)/$*.item); \
	command=$$(sed -n 2p $(ITEM_DIR)/$*.item); \
	known=$$(sed -n 3p $(ITEM_DIR)/$*.item); \
	limit=$$(sed -n 4p $(ITEM_DIR)/$*.item); \
	start=$$(date +%s); \
	timeout -k 30 $$limit bash -c "$$command" > $(TEST_DIR)/$*.log 2>&1; \
	rc=$$?; \
	end=$$(date +%s); \
	seconds=$$(( end - start )); \
	times > $(TEST_DIR)/$*.times; \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, /[ms]/); total += part[1] * 60 + part[2] } \
	  printf "%d", total + 0.5 }' $(TEST_DIR)/$*.times); \
	rm -f $(TEST_DIR)/$*.times; \
	if [ $$rc -eq 0 ]; then verdict=PASS; note=""; \
	elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then verdict=FAIL; note=", time-out"; \
	else verdict=FAIL; note=", exit status $$rc"; fi; \
	if [ "$$known" = known ]; then echo "KNOWN $$label ($$verdict$$note, $$seconds s)"; \
	else echo "$$verdict $$label ($$seconds s$$note)"; fi; \
	echo "$$verdict $${known:--} $$start $$end $$cpu" > $@

STAGES := static checks,builds,unit tests,top tests,coverage,proofs,mutants

# Stage times run from the first start to the last end of the stage's items,
# so stages that overlap add up to more than the total. The mutant counts add
# one failure only when a row without a verdict has no failed item of its own
# (their exit status 3 says that every such row has one), so that no row is
# counted twice.
summary:
	passed=0; failed=0; known_passed=0; known_failed=0; \
	declare -A stage_items stage_first stage_last stage_work stage_cpu; \
	first=$$(cat $(TEST_DIR)/start 2>/dev/null); last=0; work=0; cpu_total=0; \
	for item in $(ITEM_DIR)/*.item; do \
	  id=$$(basename $$item .item); \
	  label=$$(sed -n 1p $$item); \
	  known=$$(sed -n 3p $$item); \
	  stage=$$(sed -n 5p $$item); \
	  verdict=FAIL; \
	  if [ -f $(TEST_DIR)/$$id.res ]; then \
	    read -r verdict flag start end cpu < $(TEST_DIR)/$$id.res; \
	    stage_items[$$stage]=$$(( $${stage_items[$$stage]:-0} + 1 )); \
	    [ $${stage_first[$$stage]:-$$start} -lt $$start ] || stage_first[$$stage]=$$start; \
	    [ $${stage_last[$$stage]:-0} -gt $$end ] || stage_last[$$stage]=$$end; \
	    stage_work[$$stage]=$$(( $${stage_work[$$stage]:-0} + end - start )); \
	    stage_cpu[$$stage]=$$(( $${stage_cpu[$$stage]:-0} + cpu )); \
	    : $${first:=$$start}; [ $$first -lt $$start ] || first=$$start; [ $$last -gt $$end ] || last=$$end; \
	    work=$$(( work + end - start )); cpu_total=$$(( cpu_total + cpu )); \
	  else echo "FAIL $$label (no result)"; fi; \
	  if [ "$$known" = known ]; then \
	    if [ $$verdict = PASS ]; then known_passed=$$((known_passed + 1)); else known_failed=$$((known_failed + 1)); fi; \
	  elif [ $$verdict = PASS ]; then passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "---- $$label, last lines of $(TEST_DIR)/$$id.log"; \
	    tail -n 15 $(TEST_DIR)/$$id.log 2>/dev/null | sed 's/^/    /'; \
	  fi; \
	done; \
	if compgen -G '$(ITEM_DIR)/4[0-2]-*mutant-*.item' > /dev/null || \
	  compgen -G '$(ITEM_DIR)/39-*mutant-table.item' > /dev/null; then \
	  python3 scripts/mutants.py counts --logs $(TEST_DIR); \
	  counts_status=$$?; \
	  if [ $$counts_status -ne 0 ] && [ $$counts_status -ne 3 ]; then \
	    failed=$$((failed + 1)); \
	    echo "FAIL mutant counts (exit status $$counts_status), see the rows not run above"; \
	  fi; \
	fi; \
	printf '%-14s %6s %8s %10s %10s\n' stage items wall "item time" CPU; \
	IFS=, read -ra stages <<< "$(STAGES)"; \
	for stage in "$${stages[@]}"; do \
	  [ -n "$${stage_items[$$stage]}" ] || continue; \
	  printf '%-14s %6d %6d s %8d s %8d s\n' "$$stage" $${stage_items[$$stage]} \
	    $$(( stage_last[$$stage] - stage_first[$$stage] )) $${stage_work[$$stage]} $${stage_cpu[$$stage]}; \
	done; \
	printf '%-14s %6d %6d s %8d s %8d s\n' total $$(ls $(ITEM_DIR) | wc -l) $$(( last - $${first:-$$last} )) $$work $$cpu_total; \
	if [ $$((known_passed + known_failed)) -gt 0 ]; then \
	  echo "known issues: $$known_passed of $$((known_passed + known_failed)) now pass"; \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Expected item times for the order of later runs, from the item lines of
# make ci logs (the one that .ci/run writes unless CI_LOG names others, a
# later log winning). A failed item can stop early or at a limit, so only the
# passed and the known ones count.
CI_LOG ?= $(BUILD_DIR)/ci.log
ci-times:
	$(call need_files,$(CI_LOG))
	{ echo "# Wall seconds and label of make ci items, tab-separated, written by make ci-times from the"; \
	  echo "# item lines of make ci logs. Only the start order of the items depends on it."; \
	  cat $(CI_LOG) | sed -nE -e 's/^PASS (.*) \(([0-9]+) s\)$$/\2\t\1/p' \
	    -e 's/^KNOWN (.*) \((PASS|FAIL).*, ([0-9]+) s\)$$/\3\t\1/p' | \
	    awk -F'\t' '{ seconds[$$2] = $$1 } END { for (label in seconds) printf "%d\t%s\n", seconds[label], label }' | \
	    sort -t$$'\t' -k1,1nr -k2,2; \
	} > $(ITEM_TIMES)
	echo "wrote $$(grep -vc '^#' $(ITEM_TIMES)) item times to $(ITEM_TIMES)"

clean:
	rm -rf $(BUILD_DIR)

# Line and branch coverage, after the definitions it builds on
include dv/coverage.mk

# Synthesis summary and the layout of the Z = 32, P = 8 configuration
include syn/syn.mk

# Performance runs of the default build
include dv/perf.mk

# Proofs at the formal configuration
include formal/formal.mk

# Equivalence and gate-level runs of the netlists
include dv/gls/gls.mk

# Detector lint, elaboration and Verilator unit runs
include dv/det/det.mk

# Equalizer lint, elaboration, synthesis and tests
include dv/eq/eq.mk
include dv/eq/signoff.mk
include dv/eq/study.mk
