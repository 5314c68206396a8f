# Tool commands of the flow, included by the Makefile

SIMULATOR ?= poppy
VERILATOR ?= verilator
SLANG ?= slang
SYNTH_TOOL ?= gatesyn
EQUIV_TOOL ?= eqcheck
ROUTER ?= laypnr
C_COMPILER ?= gcc
DPI_CFLAGS ?= -std=c11 -O2 -ffp-contract=off

# Simulated time limit in ticks. The wall-clock limit of the Makefile is the
# one that normally ends a hung test.
SIM_TIME_LIMIT ?= 1000000000000000
SIM_THREADS ?= 1
SIM_ERROR_PATTERN := ^(ERROR|FATAL):

# Verilator build of the testbench for coverage
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
COV_ERROR_PATTERN := %(Error|Fatal)|Assertion failed

# ASAP7 slow corner, standard cells ahead of the macros so that their time
# unit (ps) rules the run
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
CELL_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
CELL_LIBS_SLOW := \
  $(CELL_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(CELL_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(CELL_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(CELL_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(CELL_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(addprefix $(CELL_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
SYNTH_LIBS := $(CELL_LIBS_SLOW) $(MACRO_LIBS)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SCRIPT := tools/synth.tcl
EQUIV_BUDGET ?= 3600
EQUIV_MEMORY_GB ?= 12
# Jobs of an equivalence run, both unless one is to be run again alone
EQUIV_JOBS ?= ref words

empty :=
space := $(empty) $(empty)
comma := ,

# Layout runs the stock flow with our router in place of OpenROAD
ROUTER_EXE := $(shell command -v $(ROUTER) 2>/dev/null)

# Every tool of the flow must be on PATH
FLOW_TOOLS := $(SIMULATOR) $(VERILATOR) $(SLANG) $(SYNTH_TOOL) $(EQUIV_TOOL) $(ROUTER) $(C_COMPILER)
# Proofs of formal/: SymbiYosys, the Yosys it runs, and the solvers of its engines
FLOW_TOOLS += sby yosys yices-smt2 bitwuzla btormc
define check_tools
missing=0; \
for tool in $(FLOW_TOOLS); do \
  if command -v $$tool > /dev/null; then echo "$$tool: $$($$tool --version 2>&1 | head -n 1)"; \
  else echo "$$tool: not found"; missing=1; fi; \
done; \
[ $$missing -eq 0 ]
endef

# Lint with Verilator and slang, any warning fails
# $(1) file lists, $(2) top, $(3) log folder
define lint_rtl
mkdir -p $(3)
$(VERILATOR) --lint-only -Wall --top-module $(2) $(addprefix -f ,$(1)) $(LINT_WAIVERS) \
  > $(3)/verilator.log 2>&1 || { cat $(3)/verilator.log; exit 1; }
! grep -E '^%(Warning|Error)' $(3)/verilator.log
$(SLANG) -q --top $(2) -Werror $(addprefix -f ,$(1)) \
  > $(3)/slang.log 2>&1 || { cat $(3)/slang.log; exit 1; }
! grep -E 'warning:|error:' $(3)/slang.log
endef

# Elaboration of the synthesizable design: no latch, loop, undriven or
# multiply driven net. The macro models are trusted and kept as black boxes.
# $(1) file lists, $(2) top, $(3) log
define elab_rtl
mkdir -p $(dir $(3))
$(SYNTH_TOOL) lint --top $(2) --rules chip --no-latches $(addprefix -f ,$(1)) \
  $(addprefix -I ,$(RAM_MODELS_DIR)) $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(MACRO_NAMES)) > $(3) 2>&1; \
  rc=$$?; cat $(3); \
  if [ $$rc -ne 0 ] || grep -qE '^(Warning|ERROR|Error)' $(3); then \
    echo "elaboration found problems, see $(3)"; exit 1; \
  fi
endef

# Simulator build and run
# A build compiles the testbench and runs it to time 0, and only a refused
# compile fails it. Compiled work stays in the cache folder for later runs.
# $(1) build folder, $(2) file list, $(3) top
define sim_compile
mkdir -p $(1)/tmp; TMPDIR=$(abspath $(1))/tmp timeout $(BUILD_TIMEOUT) $(SIMULATOR) sim -f $(2) $(DPI_SOURCES) \
  $(if $(DPI_SOURCES),$(addprefix --c-include ,$(wildcard $(DPI_INCLUDE)))) \
  --top $(3) --cache $(1)/cache -timeout 0 --status $(1)/build.status \
  > $(1)/build.log 2>&1; \
  if [ ! -s $(1)/build.status ] || grep -q '^refused' $(1)/build.status; then \
    tail -n 30 $(1)/build.log; echo "testbench build failed, see $(1)/build.log"; exit 1; \
  fi
endef

# $(1) build folder, $(2) file list, $(3) top, $(4) seed, $(5) plusargs,
# $(6) log
define sim_execute
mkdir -p $(1)/tmp; TMPDIR=$(abspath $(1))/tmp timeout $(TEST_TIMEOUT) $(SIMULATOR) sim -f $(2) $(DPI_SOURCES) \
  $(if $(DPI_SOURCES),$(addprefix --c-include ,$(wildcard $(DPI_INCLUDE)))) \
  --top $(3) --cache $(1)/cache -timeout $(SIM_TIME_LIMIT) --threads $(SIM_THREADS) \
  --seed $(4) $(if $(filter $(RANDOM_START_PLUSARG),$(5)),--two-state=random:$(4) --two-state-module $(TOP)) \
  $(5) > $(6) 2>&1
endef

# Verilator build with line, branch and covergroup coverage
# $(1) build folder, $(2) file list, $(3) top
define cov_compile
mkdir -p $(1)/dpi
for source in $(DPI_SOURCES); do \
  $(C_COMPILER) $(DPI_CFLAGS) -fPIC $(addprefix -I,$(wildcard $(DPI_INCLUDE))) \
    -I$(VERILATOR_ROOT_DIR)/include/vltstd -c $$source -o $(1)/dpi/$$(basename $$source .c).o || exit 1; \
done
timeout $(BUILD_TIMEOUT) $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
  --top-module $(3) -f $(2) $(abspath $(patsubst %.c,$(1)/dpi/%.o,$(notdir $(DPI_SOURCES)))) \
  -LDFLAGS -lm -Mdir $(1)/obj -o $(3) > $(1)/build.log 2>&1 || { tail -n 30 $(1)/build.log; exit 1; }
endef

# $(1) build folder, $(2) top, $(3) seed, $(4) plusargs, $(5) log
define cov_execute
timeout $(TEST_TIMEOUT) $(1)/obj/$(2) +verilator+seed+$(3) \
  $(if $(filter $(RANDOM_START_PLUSARG),$(4)),+verilator+rand+reset+2) \
  +verilator+coverage+file+$(basename $(5)).dat $(4) > $(5) 2>&1
endef

# Synthesis of the default build at the slow corner. SYNTH_PARAMETERS
# (name=value words) overrides parameters of the top, here and in the
# reference of the equivalence check.
# $(1) top, $(2) file lists, $(3) constraints, $(4) output folder
SYNTH_PARAMETERS ?=

define synth_run
mkdir -p $(4)
SYNTH_TOP='$(1)' SYNTH_LISTS='$(2)' SYNTH_SDC='$(3)' SYNTH_OUT='$(4)' SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' \
  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(JOBS)' \
  $(SYNTH_TOOL) $(SYNTH_SCRIPT) > $(4)/synth.log 2>&1; \
  rc=$$?; grep -E '^(Note: \[FLOW-04|ERROR|Warning)|fakeram7_|^(cells|area|worst slack)' $(4)/synth.log; \
  [ $$rc -eq 0 ] || { tail -n 20 $(4)/synth.log; echo "synthesis failed, see $(4)/synth.log"; exit 1; }
endef

# Equivalence of a netlist with the RTL, in two jobs
# The first compares against an independent reading of the RTL. It runs with
# the control rule off, because that reference has no register names to pair
# the reset synchronizer with. The second pairs every register against the
# synthesizer's word-level view of the RTL, so the rule on clears and clocks
# is checked there.
# $(1) top, $(2) reference under out/, $(3) candidate under out/, $(4) job,
# $(5) further keys
define equiv_job
{ echo "input_paths:"; \
  echo "  - ['out/$(2)', 'out/ref.v.boxes']"; \
  echo "  - ['out/$(3)', 'out/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))]"; \
  echo "golden_x: free"; \
  echo "clock: ['clk']"; \
  echo "hints: ['out/stages']"; \
  echo "report_json: '$(4).json'"; \
  echo "budget_wall_s: $(EQUIV_BUDGET)"; \
  echo "budget_rss_gb: $(EQUIV_MEMORY_GB)"; \
  printf '%s\n' $(5); }
endef

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real synthesis folder with every input in out/. Only exit
# status 0 with an EQUIVALENT verdict passes; no answer within the budget
# (exit 2) fails like a difference.
# $(1) top, $(2) file lists, $(3) synthesis folder holding out/, $(4)
# candidate netlist under out/, $(5) prefix of the job names
define equiv_run
[ -f $(3)/out/$(4) ] && [ -f $(3)/out/words.v ] && [ -f $(3)/out/stages/ladder.txt ] || \
  { echo "no netlist, word-level view or stages in $(3)/out"; exit 1; }
$(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix -G ,$(SYNTH_PARAMETERS)) \
  -o $(3)/out/ref.v --findings $(3)/out/ref_findings.txt $(addprefix -f ,$(2)) \
  > $(3)/ref.log 2>&1 || { cat $(3)/ref.log; exit 1; }
$(call equiv_job,$(1),ref.v,$(4),$(5)_ref,'mode: replace' 'coarse_cells: true' 'control_rule: off') > $(3)/$(5)_ref.yaml
$(call equiv_job,$(1),words.v,$(4),$(5)_words,'mode: strict' 'coarse_cells: words' 'controls: plain') > $(3)/$(5)_words.yaml
cd $$(realpath $(3)) && for job in $(addprefix $(5)_,$(EQUIV_JOBS)); do \
  start=$$(date +%s); \
  $(EQUIV_TOOL) --config $$job.yaml > $$job.log 2>&1; \
  rc=$$?; echo "$$job: exit status $$rc after $$(( $$(date +%s) - start )) s"; \
  grep -h 'Verdict' $$job.log | tail -n 1 | sed 's/^.*Verdict/Verdict/'; \
  if [ $$rc -ne 0 ] || ! grep -q 'Verdict: EQUIVALENT (exit 0)' $$job.log; then \
    tail -n 20 $$job.log; echo "equivalence not proved, see $(3)/$$job.log"; exit 1; \
  fi; \
done
endef

# ---------------------------------------------------------------------------
# Synthesis summary and layout, used by syn/syn.mk
# ---------------------------------------------------------------------------

# Figures of one synthesis run, its macros by type and by unit, and the
# endpoints of its worst paths. A block without macros prints no macro lines.
# $(1) synthesis folder
define synth_summary
[ -f $(1)/synth.log ] && [ -f $(1)/out/net.v ] || { echo "no synthesis in $(1)"; exit 1; }
grep -E '^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ' $(1)/synth.log
grep -E '^Note: \[FLOW-04[0-6]\]' $(1)/synth.log
{ grep -E '^ +[0-9]+ +[0-9.]+ +fakeram7_' $(1)/synth.log || true; } | awk '{ print "macros " $$3 " " $$1 }'
{ grep -oE '^ *fakeram7_[0-9x]+ +\\?([a-z_]+\[[0-9]+\]\.)?u_[a-z]+' $(1)/out/net.v || true; } | \
  awk '{ sub(/^\\/, "", $$2); sub(/^[a-z_]+\[[0-9]+\]\./, "", $$2); count[$$1 " in " $$2]++ } END { for (key in count) print "macros " key " " count[key] }' | sort
grep -E '^Endpoint ' $(1)/synth.log
endef

# Layout by the stock flow, with the router as its OpenROAD and our netlist
# in place of the flow's own synthesis. The netlist and SDC are written as the
# flow's synthesis results and marked old (-o), so make runs none of the
# flow's synthesis steps. Earlier results are removed first because of that.
# A hook after detailed routing repairs timing on extracted wires, with the
# router's own command for it.
# $(1) flow config, $(2) netlist, $(3) layout SDC, $(4) work folder,
# $(5) flow target
LAYOUT_ROUTER_SETTINGS := POST_DETAIL_ROUTE_TCL=$(abspath tools/layout_post_route.tcl)

define layout_run
[ -n "$(ROUTER_EXE)" ] || { echo "$(ROUTER) not found"; exit 1; }
[ -f "$(FLOW_HOME)/Makefile" ] || { echo "FLOW_HOME does not hold the stock flow"; exit 1; }
rm -rf $(addprefix $(4)/,results logs reports objects flow.log)
results=$(abspath $(4))/results/asap7/$(TOP)/base; \
mkdir -p $$results && cp $(2) $$results/1_2_yosys.v && cp $(3) $$results/1_2_yosys.sdc || exit 1; \
start=$$(date +%s); \
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(4) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(4)) OPENROAD_EXE=$(ROUTER_EXE) \
  NUM_CORES=$(JOBS) SYNTH_NETLIST_FILES=$(abspath $(2)) $(LAYOUT_ROUTER_SETTINGS) \
  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc $(5) > $(4)/flow.log 2>&1; \
rc=$$?; echo "layout ran $$(( $$(date +%s) - start )) s, exit status $$rc"; \
[ $$rc -eq 0 ] || { tail -n 30 $(4)/flow.log; echo "layout stopped, see $(4)/flow.log"; exit 1; }
endef

# The flow's final report stage again on a finished layout, with the sign-off
# hook as it is now. It writes the routed results and 6_report.log anew from
# the same filled layout.
# $(1) flow config, $(2) netlist, $(3) work folder
define layout_report_run
[ -n "$(ROUTER_EXE)" ] || { echo "$(ROUTER) not found"; exit 1; }
[ -f $(3)/results/asap7/$(TOP)/base/6_1_fill.odb ] || { echo "no finished layout in $(3)"; exit 1; }
start=$$(date +%s); \
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$(ROUTER_EXE) \
  NUM_CORES=$(JOBS) SYNTH_NETLIST_FILES=$(abspath $(2)) $(LAYOUT_ROUTER_SETTINGS) \
  do-6_report > $(3)/final_report.log 2>&1; \
rc=$$?; echo "final report ran $$(( $$(date +%s) - start )) s, exit status $$rc"; \
[ $$rc -eq 0 ] || { tail -n 30 $(3)/final_report.log; echo "final report stopped, see $(3)/final_report.log"; exit 1; }
endef

# Figures of one layout against the sign-off conditions: stage times, router
# DRC and antenna counts, open nets, ports without a min or max delay, and the
# worst setup, hold, recovery and removal slack at each corner. A missing log,
# a missing figure or one that is not a number fails like a violation.
# $(1) work folder, $(2) corners
LAYOUT_SUMMARY_SCRIPT := tools/layout_summary.awk

layout_logs = $(1)/flow.log $(addprefix $(1)/logs/asap7/$(TOP)/base/,5_2_route.log 6_report.log)

# $(3) the layout SDC, whose reference pin of the port delays every search
# must have counted from
define layout_summary
$(call need_files,$(call layout_logs,$(1)) $(3))
awk -v corners='$(2)' -v reference_pattern="$$(sed -n 's/^set port_reference_pins \[get_pins -quiet {\([^}]*\)}\].*/\1/p' $(3))" \
  -f $(LAYOUT_SUMMARY_SCRIPT) $(call layout_logs,$(1))
endef

# Area and utilization of the final report, and the hold buffers that each
# stage of one layout inserted, with their sum
# $(1) work folder
define layout_area_and_hold
grep -h '^Design area' $(1)/logs/asap7/$(TOP)/base/6_report.log | tail -n 1
{ grep -H 'RSZ-0032' $(1)/logs/asap7/$(TOP)/base/[0-9]_*.log || true; } | \
  awk '{ stage = $$1; sub(/^.*\//, "", stage); sub(/\.log:.*$$/, "", stage); \
    print "hold buffers " stage " " $$4; total += $$4 } END { print "hold buffers total " total + 0 }'
endef

# ---------------------------------------------------------------------------
# Coverage build, runs and merge, used by dv/coverage.mk
# ---------------------------------------------------------------------------

VERILATOR_COVERAGE ?= verilator_coverage
FLOW_TOOLS += $(VERILATOR_COVERAGE)

# The generated C++ is compiled without optimization. That build takes less
# than half the time of the optimized one, and the coverage runs are short
# enough that their slowdown costs less than it saves.
COV_QUICK_MAKEFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# Verilator build with line, branch and covergroup coverage for make coverage
# $(1) build folder, $(2) file list, $(3) top
define cov_compile_quick
mkdir -p $(1)/dpi
for source in $(DPI_SOURCES); do \
  $(C_COMPILER) $(DPI_CFLAGS) -fPIC $(addprefix -I,$(wildcard $(DPI_INCLUDE))) \
    -I$(VERILATOR_ROOT_DIR)/include/vltstd -c $$source -o $(1)/dpi/$$(basename $$source .c).o || exit 1; \
done
timeout $(BUILD_TIMEOUT) $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
  --top-module $(3) -f $(2) $(abspath $(patsubst %.c,$(1)/dpi/%.o,$(notdir $(DPI_SOURCES)))) \
  -LDFLAGS -lm -MAKEFLAGS '$(COV_QUICK_MAKEFLAGS)' -Mdir $(1)/obj -o $(3) > $(1)/build.log 2>&1 || \
  { tail -n 30 $(1)/build.log; exit 1; }
endef

# Merge of the counts of several runs, followed by the output file and then
# the inputs
COV_MERGE_COMMAND = $(VERILATOR_COVERAGE) --write

# ---------------------------------------------------------------------------
# Gate-level simulation, used by dv/gls/gls.mk
# ---------------------------------------------------------------------------

# Cell models of the ASAP7 platform, typical corner. empty.v holds the tap,
# fill and decap cells, which have no function.
GLS_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
GLS_CELL_MODELS := \
  $(GLS_CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
  $(GLS_CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  $(GLS_CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
  $(GLS_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  $(GLS_CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  $(GLS_CELL_DIR)/empty.v

# A netlist in four states from unknown values, compiled and run in one call.
# Paths and timing checks are off, so the cells switch in zero time. The
# testbench files set no time scale and take 1 ns.
# $(1) build folder, $(2) file list, $(3) top, $(4) seed, $(5) plusargs,
# $(6) log
define gls_run
mkdir -p $(1)/tmp; TMPDIR=$(abspath $(1))/tmp timeout $(TEST_TIMEOUT) $(SIMULATOR) sim -f $(2) $(DPI_SOURCES) \
  $(if $(DPI_SOURCES),$(addprefix --c-include ,$(wildcard $(DPI_INCLUDE)))) \
  --top $(3) -nospecify --timescale 1ns/1ps -timeout $(SIM_TIME_LIMIT) --seed $(4) $(5) > $(6) 2>&1
endef
