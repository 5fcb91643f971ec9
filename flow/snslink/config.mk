# snslink on ASAP7 through the stock OpenROAD flow:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<this file>
# Paths are taken relative to this file, so a clone works from anywhere.
SNSLINK_FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
SNSLINK_REPO_DIR := $(abspath $(SNSLINK_FLOW_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = snslink
export DESIGN_NICKNAME = snslink

export VERILOG_FILES = $(addprefix $(SNSLINK_REPO_DIR)/,$(shell cat $(SNSLINK_REPO_DIR)/rtl/snslink/snslink.f))
export SDC_FILE = $(SNSLINK_FLOW_DIR)constraint.sdc

# slang reads the SystemVerilog as the lint and elab steps do; -noabc keeps
# the flow's own adder and mux mapping (abc turns adders into ripple chains).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Slow corner for synthesis and optimisation; both corners for sign-off.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

export NUM_CORES := $(shell nproc)
