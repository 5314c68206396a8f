# Stock-flow layout of brd_eq_top at its smallest tested configuration on ASAP7

EQ_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
EQ_ROOT := $(abspath $(EQ_PNR_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = brd_eq_top

# Equalizer RTL. The parameters are set at synthesis, which writes the netlist.
export VERILOG_FILES = $(addprefix $(EQ_ROOT)/,$(shell sed -e 's|//.*||' $(EQ_ROOT)/rtl/eq/brd_eq.f))
export SDC_FILE = $(EQ_PNR_DIR)/brd_eq_top.sdc
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/syn/out/net.v

# Slow corner for repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan and placement. Every array of the equalizer is built from flops,
# so the block has no macros.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.62

# Hold repair aims 20 ps past zero, to leave room for the change from
# estimated to extracted wires
export HOLD_SLACK_MARGIN = 20

# Open nets and the slack at each corner, printed after the final report
export POST_FINAL_REPORT_TCL = $(EQ_PNR_DIR)/signoff_report.tcl
