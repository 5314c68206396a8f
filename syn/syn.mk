# Synthesis summary and layout targets, included by the Makefile. Tool
# commands are in tools/flow.mk.

PNR_CFG ?= z32_p8
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CONFIG ?= syn/pnr/config.mk
PNR_SDC ?= syn/pnr/brd_top.sdc
PNR_TARGET ?= finish
PNR_CORNERS ?= WC BC
PNR_LISTS = $(call cfg_list,$(PNR_CFG)) $(UNITS_LIST)

# One copy of the write registers for each channel buffer, checked in the netlist
WRITE_COPIES_CHECK = python3 scripts/write_copies.py

.PHONY: synth-report pnr pnr-report pnr-signoff

# Figures of the last make synth
synth-report:
	$(call synth_summary,$(BUILD_DIR)/syn)
	$(WRITE_COPIES_CHECK) $(BUILD_DIR)/syn/out/net.v

# Synthesis of the layout configuration, then the stock flow on its netlist
pnr:
	$(call need_files,$(PNR_LISTS) $(SYN_SDC) $(PNR_CONFIG) $(PNR_SDC))
	$(call synth_run,$(TOP),$(PNR_LISTS),$(SYN_SDC),$(PNR_DIR)/syn)
	$(WRITE_COPIES_CHECK) $(PNR_DIR)/syn/out/net.v
	$(call layout_run,$(PNR_CONFIG),$(PNR_DIR)/syn/out/net.v,$(PNR_SDC),$(PNR_DIR),$(PNR_TARGET))
	$(call layout_summary,$(PNR_DIR),$(PNR_CORNERS),$(PNR_SDC))

# Figures of the last make pnr, checked against the sign-off conditions
pnr-report:
	$(call layout_summary,$(PNR_DIR),$(PNR_CORNERS),$(PNR_SDC))

# Sign-off hook and summary again on the last make pnr, without a new layout
pnr-signoff:
	$(call need_files,$(PNR_CONFIG) $(PNR_SDC) $(PNR_DIR)/syn/out/net.v)
	$(call layout_report_run,$(PNR_CONFIG),$(PNR_DIR)/syn/out/net.v,$(PNR_DIR))
	$(call layout_summary,$(PNR_DIR),$(PNR_CORNERS),$(PNR_SDC))
