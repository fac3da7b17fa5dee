# OpenROAD flow configuration for Grevillea-SLC on ASAP7

export DESIGN_NAME        = gsl_top
export DESIGN_NICKNAME    = gsl_top
export PLATFORM           = asap7

export PROJECT_DIR       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES      = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*//' $(PROJECT_DIR)/rtl/gsl.f))
export SDC_FILE           = $(PROJECT_DIR)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
export ADDER_MAP_FILE    :=

export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.55
