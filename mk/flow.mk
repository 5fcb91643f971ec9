# Layout flow (outside CI): the stock OpenROAD flow on ASAP7 for every block
# with flow/<block>/config.mk. FLOW_HOME is the flow's install folder.
#   make timing-<block>  synthesis and floorplan, ten worst setup paths at WC
#   make pnr             echo_check through detailed route, figures and checks
#   make pnr-<block>     a companion block through detailed route, its figures
#                        (pwm also: the asynchronous trip gate's routed delay)
FLOW_BLOCKS := $(patsubst flow/%/config.mk,%,$(wildcard flow/*/config.mk))
PNR_BLOCKS := $(filter-out echo_check,$(FLOW_BLOCKS))
FLOW_REPORT := python3 flow/tools/flow_report.py
NETLIST_DIR := tests/echo_check/netlist

.PHONY: pnr $(addprefix timing-,$(FLOW_BLOCKS)) $(addprefix pnr-,$(PNR_BLOCKS)) netlist-echo_check

flow_work = $(abspath $(BUILD))/flow/$(1)
# One call of the stock flow's makefile for a block, in its own work folder.
orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath flow/$(1)/config.mk) WORK_HOME=$(call flow_work,$(1))
# A variable of the flow for a block (results folder, library lists).
orfs_var = $$($(call orfs,$(1)) print-$(2) | sed -n 's/^$(2): //p')
flow_check_home = test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
  { echo "FAIL flow: FLOW_HOME does not name the OpenROAD flow"; exit 1; }
# The report script's view of a block's flow: results, reports, logs,
# Liberty files of both corners and the platform's parasitics.
flow_args = --results "$(call orfs_var,$(1),RESULTS_DIR)" \
  --reports "$(call orfs_var,$(1),REPORTS_DIR)" --logs "$(call orfs_var,$(1),LOG_DIR)" \
  --wc-libs "$(call orfs_var,$(1),WC_LIB_FILES)" --bc-libs "$(call orfs_var,$(1),BC_LIB_FILES)" \
  --setrc "$(call orfs_var,$(1),PLATFORM_DIR)/setRC.tcl"

$(addprefix timing-,$(FLOW_BLOCKS)): timing-%:
	@$(flow_check_home)
	@mkdir -p $(call flow_work,$*)
	@$(call orfs,$*) floorplan > $(call flow_work,$*)/flow_floorplan.log 2>&1 || \
	  { tail -n 30 $(call flow_work,$*)/flow_floorplan.log; echo "FAIL timing-$*: flow stopped"; exit 1; }
	@$(FLOW_REPORT) paths $(call flow_args,$*) --stage 2_floorplan --count 10 \
	  --out $(call flow_work,$*)/timing_paths.rpt

# The flow through detailed route and its final report (extraction and
# sign-off timing) for one block, then its figures.
flow_route = $(call orfs,$(1)) route "$(call orfs_var,$(1),LOG_DIR)/6_report.log" \
  "$(call orfs_var,$(1),RESULTS_DIR)/6_final.sdc" \
  > $(call flow_work,$(1))/flow_pnr.log 2>&1 || \
  { tail -n 30 $(call flow_work,$(1))/flow_pnr.log; echo "FAIL pnr-$(1): flow stopped"; exit 1; }

# A block's own layout figures after the common ones (pnr_extra_<block>):
# pwm's asynchronous trip gate, trip pins to PWM pins with no clock, routed
# delay at WC and BC against the SDC's bound.
pnr_extra_pwm = $(FLOW_REPORT) trip $(call flow_args,pwm) --out $(call flow_work,pwm)/trip_path.rpt

$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@$(flow_check_home)
	@mkdir -p $(call flow_work,$*)
	@$(call flow_route,$*)
	@$(FLOW_REPORT) pnr $(call flow_args,$*) --out $(call flow_work,$*)/pnr.rpt
	@$(if $(pnr_extra_$*),$(pnr_extra_$*),true)

# echo_check through detailed route and the flow's final report (extraction
# and sign-off timing); then the figures, the redundancy of the flow's
# netlist and the netlist tests.
pnr:
	@$(flow_check_home)
	@mkdir -p $(call flow_work,echo_check)
	@$(call flow_route,echo_check)
	@$(FLOW_REPORT) pnr $(call flow_args,echo_check) --out $(call flow_work,echo_check)/pnr.rpt
	@$(FLOW_REPORT) redundancy --netlist "$(call orfs_var,echo_check,RESULTS_DIR)/1_2_yosys.v"
	@$(MAKE) --no-print-directory netlist-echo_check \
	  GL_NETLIST="$(call orfs_var,echo_check,RESULTS_DIR)/1_2_yosys.v"
	@grep -h '^replay:\|^xstart:\|^TEST PASSED' $(GL_WORK)/replay.log $(GL_WORK)/xstart.log

# Netlist tests on the flow's synthesized netlist (GL_NETLIST): the top
# bench's stimulus replayed at the pins against the recorded values of the
# passing RTL run (Verilator, cells from the Liberty functions), and a run
# from unknown values with the platform's cell models (Icarus). Each step
# is a file target, rebuilt only when its inputs change.
GL_WORK := $(abspath $(BUILD))/netlist/echo_check
GL_RECORD_RUN := +test=random +seed=3 +verilator+seed+3 +cycles=20000 +switch_gap=80 +align=75 +resets=5
GL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_RECORD_SOURCES := $(wildcard rtl/echo_check/* rtl/common/* tests/echo_check/top/* \
  tests/echo_check/common/* formal/echo_check/sva/*) $(NETLIST_DIR)/record.f \
  $(NETLIST_DIR)/ec_pin_recorder.sv $(NETLIST_DIR)/ec_pin_recorder_bind.sv
# The replay model's C++ is large and runs 20,000 cycles once: light
# optimisation keeps its build short.
GL_REPLAY_CFLAGS := --MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

netlist-echo_check: $(GL_WORK)/replay.log $(GL_WORK)/xstart.log

$(GL_WORK)/record: $(GL_RECORD_SOURCES)
	@mkdir -p $(GL_WORK)
	@verilator $(SIM_FLAGS) -f tests/echo_check/top/tb.f -f $(NETLIST_DIR)/record.f \
	  --Mdir $(GL_WORK)/record_obj -o ../record > $(GL_WORK)/record_build.log 2>&1 || \
	  { tail -n 30 $(GL_WORK)/record_build.log; echo "FAIL netlist: recorder build"; exit 1; }

$(GL_WORK)/vectors.txt: $(GL_WORK)/record
	@rm -f $@
	@$(GL_WORK)/record +verilator+rand+reset+2 $(GL_RECORD_RUN) +vectors=$@.tmp \
	  > $(GL_WORK)/record.log 2>&1 && grep -q '^TEST PASSED' $(GL_WORK)/record.log && \
	  ! grep -q 'TEST FAILED' $(GL_WORK)/record.log || \
	  { tail -n 20 $(GL_WORK)/record.log; echo "FAIL netlist: RTL run of the top bench"; exit 1; }
	@mv $@.tmp $@

$(GL_WORK)/echo_check_gl.v: $(GL_NETLIST)
	@test -f "$(GL_NETLIST)" || { echo "FAIL netlist: no netlist (GL_NETLIST=$(GL_NETLIST))"; exit 1; }
	@mkdir -p $(GL_WORK)
	@libs="$(call orfs_var,echo_check,WC_LIB_FILES)"; test -n "$$libs" || \
	  { echo "FAIL netlist: no Liberty files"; exit 1; }; cmds=""; \
	  for lib in $$libs; do cmds="$$cmds read_liberty -ignore_miss_func $$lib;"; done; \
	  TMPDIR=/tmp yosys -q -l $(GL_WORK)/flatten.log -p "$$cmds read_verilog $(GL_NETLIST); \
	  hierarchy -top echo_check; flatten; opt_clean; rename echo_check echo_check_gl; \
	  write_verilog -noattr $@.tmp" || \
	  { echo "FAIL netlist: flattening the netlist with the cell functions"; exit 1; }
	@mv $@.tmp $@

$(GL_WORK)/replay: $(GL_WORK)/echo_check_gl.v $(NETLIST_DIR)/tb_echo_check_replay.sv $(NETLIST_DIR)/replay.f
	@verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 2 $(GL_REPLAY_CFLAGS) \
	  $(GL_WORK)/echo_check_gl.v -f $(NETLIST_DIR)/replay.f --Mdir $(GL_WORK)/replay_obj \
	  -o ../replay > $(GL_WORK)/replay_build.log 2>&1 || \
	  { tail -n 30 $(GL_WORK)/replay_build.log; echo "FAIL netlist: replay build"; exit 1; }

$(GL_WORK)/replay.log: $(GL_WORK)/replay $(GL_WORK)/vectors.txt
	@$(GL_WORK)/replay +vectors=$(GL_WORK)/vectors.txt > $@.tmp 2>&1; tail -n 3 $@.tmp; \
	  grep -q '^TEST PASSED' $@.tmp && ! grep -q 'TEST FAILED' $@.tmp || \
	  { echo "FAIL netlist: replay (log $@.tmp)"; exit 1; }
	@mv $@.tmp $@

$(GL_WORK)/xstart.log: $(GL_NETLIST) $(NETLIST_DIR)/tb_echo_check_xstart.sv
	@mkdir -p $(GL_WORK)
	@iverilog -g2012 -o $(GL_WORK)/xstart -s tb_echo_check_xstart \
	  $(GL_CELLS)/asap7sc7p5t_*RVT*.v $(GL_CELLS)/empty.v $(GL_NETLIST) \
	  $(NETLIST_DIR)/tb_echo_check_xstart.sv > $(GL_WORK)/xstart_build.log 2>&1 || \
	  { tail -n 30 $(GL_WORK)/xstart_build.log; echo "FAIL netlist: Icarus build"; exit 1; }
	@vvp -n $(GL_WORK)/xstart > $@.tmp 2>&1; tail -n 3 $@.tmp; \
	  grep -q '^TEST PASSED' $@.tmp && ! grep -q 'TEST FAILED' $@.tmp || \
	  { echo "FAIL netlist: outputs from unknown values (log $@.tmp)"; exit 1; }
	@mv $@.tmp $@
