# Stock-flow layout of brd_det_top at E = 2 on ASAP7

DET_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DET_ROOT := $(abspath $(DET_PNR_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = brd_det_top

# Detector RTL. The parameters are set at synthesis, which writes the netlist.
export VERILOG_FILES = $(addprefix $(DET_ROOT)/,$(shell sed -e 's|//.*||' $(DET_ROOT)/rtl/det/brd_det.f))
export SDC_FILE = $(DET_PNR_DIR)/brd_det_top.sdc
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/syn/out/net.v

# Slow corner for repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros: the alpha stores and output slots, two of each per engine. The
# sample slots are flops.
DET_MACROS = fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(DET_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DET_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# Hold repair aims 20 ps past zero, to leave room for the change from
# estimated to extracted wires
export HOLD_SLACK_MARGIN = 20

# Open nets and the slack at each corner, printed after the final report
export POST_FINAL_REPORT_TCL = $(DET_PNR_DIR)/signoff_report.tcl
