# OpenROAD flow configuration of the field build on ASAP7

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))

export PLATFORM        = asap7
export DESIGN_NAME     = lb_field
export DESIGN_NICKNAME = lb_field

# Sources in the order of the build's file list
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^//' $(RTL_ROOT)/rtl/lb_field.f))
export SDC_FILE      = $(SYN_DIR)/constraints.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Map at the slow corner, time at the slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
