# Stock-flow layout of brd_top at Z = 32, P = 8 on ASAP7

BRD_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BRD_ROOT := $(abspath $(BRD_PNR_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = brd_top

# Shipped RTL with the Z = 32, P = 8 configuration package
BRD_LISTS := $(BRD_ROOT)/dv/cfg/z32_p8.f $(BRD_ROOT)/rtl/brd_units.f
export VERILOG_FILES = $(addprefix $(BRD_ROOT)/,$(shell sed -e 's|//.*||' $(BRD_LISTS)))
export SDC_FILE = $(BRD_PNR_DIR)/brd_top.sdc

# The netlist comes from our own synthesis run, written beside the layout
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/syn/out/net.v

# Slow corner for synthesis and repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros of this build: channel buffers, APP, row state and extrinsic banks
# all map to the one type
BRD_MACROS = fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(BRD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BRD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
# The 95 macros take about 70% of the cell area, so the core is sized on the
# total and the cells are spread thinly between the macros.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55

# Hold repair aims 20 ps past zero. Without it four write-data pins of the
# row-state macros ended 1 ps short at the fast corner after extraction.
export HOLD_SLACK_MARGIN = 20

# Open nets and the slack at each corner, printed after the final report
export POST_FINAL_REPORT_TCL = $(BRD_PNR_DIR)/signoff_report.tcl
