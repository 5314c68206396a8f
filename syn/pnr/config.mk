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

# Floorplan
# The die is fixed rather than sized by utilization, because the macro
# placement below is given in absolute positions. 721.92 um square is the
# die that 40% utilization gave before, now with a 1.08 um core margin.
export DIE_AREA = 0 0 721.92 721.92
export CORE_AREA = 1.08 1.08 720.84 720.84

# Every macro is placed by our own script, in pairs of columns whose pin
# edges face a channel of about 51 um. With the automatic placer and a 2 um
# halo the pins of neighbouring macros shared 4 um channels, and the write
# data of the channel buffers could not be routed there without a short.
export MACRO_PLACEMENT_TCL = $(BRD_PNR_DIR)/macro_place.tcl

# Only the automatic placer reads this halo, and it finds no macro left to
# place. The flow still requires the variable.
export MACRO_PLACE_HALO = 2 2

# Rows and power stripes keep 4 um from the sides of a macro, which leaves
# the first 4 um of a pin channel to the pins' own wires and vias.
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2

# Placement
# The 95 macros take about 70% of the cell area, so the cells are spread
# thinly in the middle band and in the channels between the macros.
export PLACE_DENSITY = 0.55

# Every step estimates wires from the extraction rules of sign-off. With the
# platform's wire values alone the tree that clock tree synthesis balanced to
# 25 ps came out at 151 ps on global routes and 127 ps after extraction.
export LAYER_PARASITICS_FILE = $(BRD_ROOT)/tools/layout_parasitics.tcl

# Hold repair aims 20 ps past zero. Without it four write-data pins of the
# row-state macros ended 1 ps short at the fast corner after extraction.
export HOLD_SLACK_MARGIN = 20

# Open nets and the slack at each corner, printed after the final report
export POST_FINAL_REPORT_TCL = $(BRD_PNR_DIR)/signoff_report.tcl
