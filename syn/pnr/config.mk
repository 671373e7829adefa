# Jaworzno-RXDSP unit layout for ASAP7
PNR_CONFIG_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_RTL_DIR := $(abspath $(PNR_CONFIG_DIR)/../../rtl)

# Take the unit and its parameters from the pnr target of the top Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Read the sources in the order of the block file list
export VERILOG_FILES = $(addprefix $(PNR_RTL_DIR)/,$(shell sed -e 's://.*$$::' $(PNR_RTL_DIR)/jw_rxdsp.f))

# Add the register wrapper of a sub-block that has no flops of its own
ifneq ($(filter %_wrap,$(PNR_UNIT)),)
export VERILOG_FILES += $(PNR_CONFIG_DIR)/$(PNR_UNIT).sv
endif
export VERILOG_TOP_PARAMS = $(subst =, ,$(PNR_PARAMS))
export SDC_FILE = $(PNR_CONFIG_DIR)/constraints.sdc

# Read with slang and map without the coarse abc pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Skip the full-adder extraction of the platform and leave adders to abc
export ADDER_MAP_FILE :=

# Map and optimize at the slow corner and time at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Repair hold to 30 ps above zero, because extraction after detailed routing moved the hold
# slack of a unit output by 20 ps against the estimate of global routing
export HOLD_SLACK_MARGIN = 30

# Time through preset and clear arcs in every step that repairs or reports timing
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_RESIZE_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl

# Raise the buffer limit of timing repair after CTS and global routing
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)/hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_CONFIG_DIR)/hold.tcl

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Write the slack of each corner and the unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corners.tcl
