# echo_check on ASAP7 through the stock OpenROAD flow:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<this file>
# Paths are taken relative to this file, so a clone works from anywhere.
EC_FLOW_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
EC_REPO_DIR := $(abspath $(EC_FLOW_DIR)/../..)

export PLATFORM = asap7
export DESIGN_NAME = echo_check
export DESIGN_NICKNAME = echo_check

export VERILOG_FILES = $(addprefix $(EC_REPO_DIR)/,$(shell cat $(EC_REPO_DIR)/rtl/echo_check/echo_check.f))
export SDC_FILE = $(EC_FLOW_DIR)constraint.sdc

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

# The flow's setup repairs (after floorplan, after the clock tree and after
# global route) aim 50 ps above zero: on the layout before the store's
# write register the routed parasitics cost 18 ps of WC setup against
# global route's estimate (+14.9 to -3.3 ps), so a repair that stops at
# zero can leave the routed result short. The clock and the constraints
# are unchanged.
export SETUP_SLACK_MARGIN = 50
