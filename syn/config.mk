# OpenROAD flow configuration for Grevillea-SLC on ASAP7

# Pick the design, the whole block by default or one unit for layout
UNIT                     ?= gsl_top
export DESIGN_NAME        = $(UNIT)
export DESIGN_NICKNAME    = $(UNIT)
export PLATFORM           = asap7

export PROJECT_DIR       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES      = $(addprefix $(PROJECT_DIR)/,$(shell grep -v '^\s*//' $(PROJECT_DIR)/rtl/gsl.f))
export SDC_FILE           = $(PROJECT_DIR)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Keep each unit of the block as a module of its own, even a small one, so the statistics list
# cells per unit and a unit laid out alone can take its port budgets from the block
ifeq ($(UNIT),gsl_top)
export SYNTH_KEEP_MODULES = $(foreach unit,regs ml_tx ml_rx framer deframer retry_rx retry_tx \
                              link_ctrl mac bc tx_count,gsl_$(unit)$$gsl_top.u_$(unit)) \
                            gsl_vc_tx_bank$$gsl_top.u_vc_tx gsl_vc_rx_bank$$gsl_top.u_vc_rx \
                            gsl_bc_filter$$gsl_top.u_bc.u_filter gsl_stats$$gsl_top.u_regs.u_stats \
                            $(foreach vc,0 1 2 3 4 5 6 7,gsl_vc_tx$$gsl_top.u_vc_tx.g_vc[$(vc)].u_vc \
                              gsl_vc_rx$$gsl_top.u_vc_rx.g_vc[$(vc)].u_vc)
endif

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
export HOLD_SLACK_MARGIN  = 10

# Repair hold at the macro pins with extra margin during global route
# The macros sit on a short clock branch of their own. Against the global route estimate, the
# extracted clock reached the flops that drive them about 16 ps (gsl_vc_tx) and 27 ps (gsl_bc)
# earlier but the macro clock pins only 9 and 12 ps earlier, so detailed route took up to 18 and
# 32 ps of hold from the macro inputs and about 5 ps from flop to flop paths. The hooks raise the
# hold uncertainty at the macro clock pins while global route repairs and restore it before the
# stage writes its SDC. They do nothing in a unit without macros.
export GSL_MACRO_HOLD_MARGIN = 25
export PRE_GLOBAL_ROUTE_TCL  = $(PROJECT_DIR)/syn/macro_hold_add.tcl
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/macro_hold_remove.tcl
