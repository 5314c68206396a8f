# Equivalence and gate-level targets, included by the Makefile after
# syn/syn.mk. Tool commands are in tools/flow.mk.

GLS_DIR ?= $(BUILD_DIR)/gls
GLS_LIST ?= dv/gls/gls.f
GLS_X_TB ?= dv/gls/brd_gls_x_tb.sv
GLS_TEST ?= mixed
GLS_SEED ?= 15
PNR_NETLIST = $(PNR_DIR)/syn/out/net.v
PNR_ROUTED = $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.v
PNR_RTL_SOURCES = $(shell sed -e 's@//.*@@' $(PNR_LISTS) 2>/dev/null | grep -v '^[+-]')

.PHONY: synth-pnr gls equiv-routed

# Synthesis of the layout configuration alone, as make pnr does it
synth-pnr:
	$(call need_files,$(PNR_LISTS) $(SYN_SDC))
	$(call synth_run,$(TOP),$(PNR_LISTS),$(SYN_SDC),$(PNR_DIR)/syn)

$(PNR_NETLIST): $(PNR_LISTS) $(PNR_RTL_SOURCES) $(SYN_SDC)
	$(MAKE) synth-pnr

# The netlist of the layout configuration through one top-level test, then
# the same netlist from unknown values through reset
gls: $(PNR_NETLIST)
	$(call need_files,$(call cfg_list,$(PNR_CFG)) $(GLS_LIST) $(RAM_MODELS_LIST) $(TB_LIST) $(GLS_X_TB) $(GLS_CELL_MODELS))
	mkdir -p $(GLS_DIR)
	{ printf -- '-f %s\n' $(call cfg_list,$(PNR_CFG)) $(GLS_LIST) $(RAM_MODELS_LIST); \
	  printf '%s\n' $(GLS_CELL_MODELS) $(PNR_NETLIST); \
	  printf -- '-f %s\n' $(TB_LIST); } > $(GLS_DIR)/files.f
	{ cat $(GLS_DIR)/files.f; echo $(GLS_X_TB); } > $(GLS_DIR)/files_x.f
	failed=0; start=$$(date +%s); \
	$(call gls_run,$(GLS_DIR),$(GLS_DIR)/files.f,$(TB_TOP),$(GLS_SEED),+test=$(GLS_TEST) +seed=$(GLS_SEED),$(GLS_DIR)/$(GLS_TEST).log); \
	rc=$$?; ( $(call judge_log,$(GLS_DIR)/$(GLS_TEST).log,$$rc,$(SIM_ERROR_PATTERN),netlist $(PNR_CFG) $(GLS_TEST) $(GLS_SEED)) ) || failed=1; \
	echo "$$(grep -h 'cycles$$' $(GLS_DIR)/$(GLS_TEST).log), $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	$(call gls_run,$(GLS_DIR),$(GLS_DIR)/files_x.f,brd_gls_x_tb,$(GLS_SEED),+seed=$(GLS_SEED),$(GLS_DIR)/from_x.log); \
	rc=$$?; ( $(call judge_log,$(GLS_DIR)/from_x.log,$$rc,$(SIM_ERROR_PATTERN),netlist $(PNR_CFG) from unknown values) ) || failed=1; \
	echo "$$(grep -h 'cycles after reset' $(GLS_DIR)/from_x.log), $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]

# The routed netlist of make pnr against the RTL, guided by the stages of the
# synthesis that make pnr ran
equiv-routed:
	$(call need_files,$(PNR_ROUTED) $(PNR_LISTS))
	cp $(PNR_ROUTED) $(PNR_DIR)/syn/out/routed.v
	$(call equiv_run,$(TOP),$(PNR_LISTS),$(PNR_DIR)/syn,routed.v,routed)
