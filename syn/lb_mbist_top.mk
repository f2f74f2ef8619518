# OpenROAD flow configuration of the memory BIST reference integration on ASAP7

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = lb_mbist_top
export DESIGN_NICKNAME = lb_mbist_top

# Sources in the order of the build's file list
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^//' $(RTL_ROOT)/rtl/lb_mbist_top.f))
export SDC_FILE      = $(SYN_DIR)/lb_mbist_top.sdc

# The three SRAM macros of the default memory set
MACROS                  = fakeram7_2048x39 fakeram7_256x34 fakeram7_64x21
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_COUNT      = 3

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Map at the slow corner, time at the slow and fast corners. The macros have a
# typical library only, which both corners use.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The 2048 x 39 macro is 166.6 um tall and 20.3 um wide,
# so the core is twice as tall as it is wide to take it with its halo.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 2
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# The three macros are placed by hand against the core edges, with their pins
# facing the standard cells, which leaves the macro placer nothing to do.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/mbist_macro_place.tcl

# Fanout trees before placement, so that the reset nets are not buffered as
# chains. Global placement then neither removes buffers nor adds its own.
export POST_FLOORPLAN_TCL = $(SYN_DIR)/mbist_buffer_trees.tcl
export DONT_BUFFER_PORTS  = 1
export GPL_TIMING_DRIVEN  = 0

# Reset ports are timed from clock tree synthesis on
export PRE_CTS_TCL = $(SYN_DIR)/mbist_reset_timing.tcl
