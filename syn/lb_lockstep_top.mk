# OpenROAD flow configuration of the lockstep comparator reference integration on ASAP7

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = lb_lockstep_top
export DESIGN_NICKNAME = lb_lockstep_top

# Sources in the order of the build's file list
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^//' $(RTL_ROOT)/rtl/lb_lockstep_top.f))
export SDC_FILE      = $(SYN_DIR)/lb_lockstep_top.sdc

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

# Fanout trees before placement, so that the reset net is not buffered as a
# chain. Global placement then neither removes buffers nor adds its own.
export POST_FLOORPLAN_TCL = $(SYN_DIR)/lockstep_buffer_trees.tcl
export DONT_BUFFER_PORTS  = 1
export GPL_TIMING_DRIVEN  = 0

# The reset port is timed from clock tree synthesis on
export PRE_CTS_TCL = $(SYN_DIR)/lockstep_reset_timing.tcl
