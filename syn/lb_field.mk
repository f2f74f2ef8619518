# OpenROAD flow configuration of the field build on ASAP7

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = lb_field
export DESIGN_NICKNAME = lb_field

# Sources in the order of the build's file list
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^//' $(RTL_ROOT)/rtl/lb_field.f))
export SDC_FILE      = $(SYN_DIR)/lb_field.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Map at the slow corner, time at the slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Cells that the sign-off scripts look for
export CLOCK_GATE_NET   = u_core.u_clk_gate_data.enable_latched
export RESET_SYNC_CELLS = u_core.u_rst_sync.rst_out_n*

# Stage hooks
export PRE_FLOORPLAN_TCL                = $(SYN_DIR)/gating_check.tcl
export PRE_RESIZE_TCL                   = $(SYN_DIR)/gating_check.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_DIR)/gating_check.tcl
export PRE_CTS_TCL                      = $(SYN_DIR)/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL             = $(SYN_DIR)/gating_check.tcl
export PRE_DETAIL_ROUTE_TCL             = $(SYN_DIR)/gating_check.tcl
export PRE_FINAL_REPORT_TCL             = $(SYN_DIR)/gating_check.tcl
