# Equalizer sign-off targets, included by the Makefile after dv/eq/eq.mk.
# Tool commands are in tools/flow.mk.

.PHONY: eq-equiv eq-synth-pnr eq-pnr eq-pnr-report eq-pnr-signoff eq-equiv-routed eq-gls

# Equivalence of the synthesized shipped build with its RTL
eq-equiv: eq-synth
	$(call equiv_run,$(EQ_TOP),$(EQ_LIST),$(EQ_SYN_DIR),net.v,synth)

# Layout of the smallest tested configuration. The shipped build is far past
# the 40,000 cells that the flow takes whole. The top's parameters are read
# from the testbench package of that configuration, so the netlist and the
# testbench that runs it cannot disagree.
EQ_PNR_CFG = a6_o6_t6_i4_n256
EQ_PNR_CFG_PKG ?= dv/eq/cfg/brd_eq_tb_cfg_$(EQ_PNR_CFG)_pkg.sv
EQ_PNR_PARAMETERS = $(shell sed -n 's/^ *localparam int CFG_\([A-Z_]*\) = \([0-9]*\);.*/\1=\2/p' $(EQ_PNR_CFG_PKG))
EQ_PNR_DIR ?= $(BUILD_DIR)/eq_pnr
EQ_PNR_CONFIG ?= syn/pnr/eq_config.mk
EQ_PNR_SDC ?= syn/pnr/brd_eq_top.sdc
EQ_PNR_TARGET ?= finish
EQ_PNR_NETLIST = $(EQ_PNR_DIR)/syn/out/net.v
EQ_PNR_ROUTED = $(EQ_PNR_DIR)/results/asap7/$(EQ_TOP)/base/6_final.v

eq-synth-pnr eq-pnr eq-pnr-report eq-pnr-signoff eq-equiv-routed eq-gls: TOP = $(EQ_TOP)
eq-synth-pnr eq-pnr eq-equiv-routed: SYNTH_PARAMETERS = $(EQ_PNR_PARAMETERS)

# Synthesis of the layout configuration alone, as make eq-pnr does it
eq-synth-pnr:
	$(call need_files,$(EQ_LIST) $(EQ_SDC) $(EQ_PNR_CFG_PKG))
	[ $(words $(EQ_PNR_PARAMETERS)) -eq 5 ] || { echo "expected five parameters in $(EQ_PNR_CFG_PKG)"; exit 1; }
	echo "parameters $(EQ_PNR_PARAMETERS)"
	$(call synth_run,$(EQ_TOP),$(EQ_LIST),$(EQ_SDC),$(EQ_PNR_DIR)/syn)

eq-pnr: eq-synth-pnr
	$(call need_files,$(EQ_PNR_CONFIG) $(EQ_PNR_SDC))
	$(call layout_run,$(EQ_PNR_CONFIG),$(EQ_PNR_NETLIST),$(EQ_PNR_SDC),$(EQ_PNR_DIR),$(EQ_PNR_TARGET))
	$(call layout_area_and_hold,$(EQ_PNR_DIR))
	$(call layout_summary,$(EQ_PNR_DIR),$(PNR_CORNERS),$(EQ_PNR_SDC))

eq-pnr-report:
	$(call layout_area_and_hold,$(EQ_PNR_DIR))
	$(call layout_summary,$(EQ_PNR_DIR),$(PNR_CORNERS),$(EQ_PNR_SDC))

eq-pnr-signoff:
	$(call need_files,$(EQ_PNR_CONFIG) $(EQ_PNR_SDC) $(EQ_PNR_NETLIST))
	$(call layout_report_run,$(EQ_PNR_CONFIG),$(EQ_PNR_NETLIST),$(EQ_PNR_DIR))
	$(call layout_area_and_hold,$(EQ_PNR_DIR))
	$(call layout_summary,$(EQ_PNR_DIR),$(PNR_CORNERS),$(EQ_PNR_SDC))

# The routed netlist of make eq-pnr against the RTL at the same parameters,
# guided by the stages of the synthesis that eq-pnr ran
eq-equiv-routed:
	$(call need_files,$(EQ_PNR_ROUTED) $(EQ_LIST) $(EQ_PNR_CFG_PKG))
	cp $(EQ_PNR_ROUTED) $(EQ_PNR_DIR)/syn/out/routed.v
	$(call equiv_run,$(EQ_TOP),$(EQ_LIST),$(EQ_PNR_DIR)/syn,routed.v,routed)

# The routed netlist of make eq-pnr through one top-level test, then from
# unknown values through reset. The netlist has no parameters, so those of
# the layout configuration are written into its module header for the
# testbenches to set. EQ_GLS_NETLIST may name another netlist of the same
# configuration, such as that of make eq-synth-pnr.
EQ_GLS_DIR = $(EQ_PNR_DIR)/gls
EQ_GLS_NETLIST ?= $(EQ_PNR_ROUTED)
EQ_GLS_LIST ?= dv/eq/gls/gls.f
EQ_GLS_X_TB ?= dv/eq/gls/brd_eq_gls_x_tb.sv
EQ_GLS_BENCH ?= brd_eq_top_tb
EQ_GLS_RUNS ?= random:21
EQ_GLS_X_SEED ?= 3

eq-gls:
	$(call need_files,$(EQ_GLS_NETLIST) $(EQ_PNR_CFG_PKG) $(EQ_GLS_LIST) dv/eq/tb/tb.f $(EQ_GLS_X_TB) \
	  $(GLS_CELL_MODELS))
	mkdir -p $(EQ_GLS_DIR)
	sed -E 's/^module $(EQ_TOP) ?\(/module $(EQ_TOP) #(parameter $(subst $(space),$(comma) parameter ,$(strip $(EQ_PNR_PARAMETERS)))) (/' \
	  $(EQ_GLS_NETLIST) > $(EQ_GLS_DIR)/netlist.v
	grep -q '^module $(EQ_TOP) #(' $(EQ_GLS_DIR)/netlist.v || { echo "no module $(EQ_TOP) in $(EQ_GLS_NETLIST)"; exit 1; }
	{ echo $(EQ_PNR_CFG_PKG); \
	  printf -- '-f %s\n' $(EQ_GLS_LIST); \
	  printf '%s\n' $(GLS_CELL_MODELS) $(EQ_GLS_DIR)/netlist.v; \
	  echo "-f dv/eq/tb/tb.f"; } > $(EQ_GLS_DIR)/files.f
	{ cat $(EQ_GLS_DIR)/files.f; echo $(EQ_GLS_X_TB); } > $(EQ_GLS_DIR)/files_x.f
	failed=0; \
	for run in $(EQ_GLS_RUNS); do \
	  test=$${run%:*}; seed=$${run#*:}; log=$(EQ_GLS_DIR)/$$test.log; start=$$(date +%s); \
	  $(call gls_run,$(EQ_GLS_DIR),$(EQ_GLS_DIR)/files.f,$(EQ_GLS_BENCH),$$seed,+test=$$test +seed=$$seed,$$log); \
	  rc=$$?; ( $(call judge_log,$$log,$$rc,$(SIM_ERROR_PATTERN),netlist $$test $$seed) ) || failed=1; \
	  echo "$$test: $$(grep -hE '^[0-9]+ reads, ' $$log | tail -n 1), $$(( $$(date +%s) - start )) s"; \
	done; \
	log=$(EQ_GLS_DIR)/from_x.log; start=$$(date +%s); \
	$(call gls_run,$(EQ_GLS_DIR),$(EQ_GLS_DIR)/files_x.f,brd_eq_gls_x_tb,$(EQ_GLS_X_SEED),+seed=$(EQ_GLS_X_SEED),$$log); \
	rc=$$?; ( $(call judge_log,$$log,$$rc,$(SIM_ERROR_PATTERN),netlist from unknown values) ) || failed=1; \
	echo "from unknown values: $$(grep -h 'cycles after reset' $$log), $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]
