# Layout flow (outside CI): the stock OpenROAD flow on ASAP7 for every block
# with flow/<block>/config.mk. FLOW_HOME is the flow's install folder.
#   make timing-<block>  synthesis and floorplan, ten worst setup paths at WC,
#                        the port delays (a minimum and a maximum on every
#                        port) and the port paths' hold before the clock tree
#   make pnr             echo_check through detailed route, figures and checks
#   make pnr-<block>     a companion block through detailed route, its figures
#                        (hold of the port paths and the port delays among
#                        them; pwm also: the asynchronous trip gate's routed
#                        delay) and the netlist tests
#   make netlist-<block> GL_NETLIST=<netlist>  the netlist tests alone
FLOW_BLOCKS := $(patsubst flow/%/config.mk,%,$(wildcard flow/*/config.mk))
FLOW_REPORT := python3 flow/tools/flow_report.py

.PHONY: pnr $(addprefix timing-,$(FLOW_BLOCKS)) $(addprefix pnr-,$(FLOW_BLOCKS))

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

# echo_check's own figure: the redundancy of the flow's netlist.
pnr_extra_echo_check = $(FLOW_REPORT) redundancy --netlist "$(call orfs_var,echo_check,RESULTS_DIR)/1_2_yosys.v"

# A block through detailed route and the flow's final report (extraction
# and sign-off timing); then the common figures, the block's own, and the
# netlist tests on the flow's synthesized netlist. make pnr is echo_check's.
pnr: pnr-echo_check

$(addprefix pnr-,$(FLOW_BLOCKS)): pnr-%:
	@$(flow_check_home)
	@mkdir -p $(call flow_work,$*)
	@$(call flow_route,$*)
	@$(FLOW_REPORT) pnr $(call flow_args,$*) --out $(call flow_work,$*)/pnr.rpt
	@$(if $(pnr_extra_$*),$(pnr_extra_$*),true)
	@$(MAKE) --no-print-directory netlist-$* \
	  GL_NETLIST="$(call orfs_var,$*,RESULTS_DIR)/1_2_yosys.v"

# Netlist tests on the flow's synthesized netlist (GL_NETLIST), from
# tests/<block>/netlist/: the top bench's stimulus replayed at the pins
# against the recorded values of the passing RTL run (Verilator, cells from
# the Liberty functions), and a run from unknown values with the platform's
# cell models (Icarus). Each step is a file target, rebuilt only when its
# inputs change (the netlist's path and checksum among them).
#   make netlist-<block> GL_NETLIST=<synthesized netlist of the block>
gl_work = $(abspath $(BUILD))/netlist/$(1)
gl_dir = tests/$(1)/netlist
# The source files a file list names (its lines that are not options).
gl_files = $(shell grep -v '^-' $(1))
GL_BLOCKS := $(patsubst tests/%/netlist/replay.f,%,$(wildcard tests/*/netlist/replay.f))
GL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# The recorded top-bench run of each block (the recorder's reference has the
# default CFG, the one the flow synthesizes): a few tens of thousands of
# cycles, resets in operation among them.
GL_RECORD_RUN_echo_check := +test=random +seed=3 +verilator+seed+3 +cycles=20000 +switch_gap=80 +align=75 +resets=5
GL_RECORD_RUN_qei := +test=random +seed=5 +verilator+seed+5 +cycles=30000
GL_RECORD_RUN_pwm := +seed=3 +programs=10 +ops=400
# The replay model's C++ is large and runs once: light optimisation keeps
# its build short.
GL_REPLAY_CFLAGS := --MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

.PHONY: $(addprefix netlist-,$(FLOW_BLOCKS)) gl_force
gl_force:

# A flow block without netlist tests fails its release check.
$(addprefix netlist-,$(filter-out $(GL_BLOCKS),$(FLOW_BLOCKS))): netlist-%:
	@echo "FAIL netlist-$*: no netlist tests ($(call gl_dir,$*)/replay.f)"; exit 1

define gl_rules
netlist-$(1): $(call gl_work,$(1))/replay.log $(call gl_work,$(1))/xstart.log
	@grep -h '^replay:\|^xstart:\|^TEST PASSED' $(call gl_work,$(1))/replay.log $(call gl_work,$(1))/xstart.log

# The netlist under test, by path and checksum: a missing netlist fails,
# another one rebuilds every step after it.
$(call gl_work,$(1))/netlist.id: gl_force
	@test -f "$$(GL_NETLIST)" || { echo "FAIL netlist: no netlist (GL_NETLIST=$$(GL_NETLIST))"; exit 1; }
	@mkdir -p $(call gl_work,$(1))
	@id="$$(abspath $$(GL_NETLIST)) $$$$(cksum < "$$(GL_NETLIST)")"; \
	  test "$$$$id" = "$$$$(cat $$@ 2> /dev/null)" || echo "$$$$id" > $$@

$(call gl_work,$(1))/record: $(wildcard rtl/$(1)/* rtl/common/* tests/$(1)/top/* tests/$(1)/common/* \
  tests/common/* formal/$(1)/*.sv formal/$(1)/sva/*) $(call gl_dir,$(1))/record.f \
  $(call gl_files,$(call gl_dir,$(1))/record.f)
	@mkdir -p $(call gl_work,$(1))
	@verilator $$(SIM_FLAGS) -f tests/$(1)/top/tb.f -f $(call gl_dir,$(1))/record.f \
	  --Mdir $(call gl_work,$(1))/record_obj -o ../record > $(call gl_work,$(1))/record_build.log 2>&1 || \
	  { tail -n 30 $(call gl_work,$(1))/record_build.log; echo "FAIL netlist: recorder build"; exit 1; }

$(call gl_work,$(1))/vectors.txt: $(call gl_work,$(1))/record mk/flow.mk
	@rm -f $$@
	@$(call gl_work,$(1))/record +verilator+rand+reset+2 $$(GL_RECORD_RUN_$(1)) +vectors=$$@.tmp \
	  > $(call gl_work,$(1))/record.log 2>&1 && grep -q '^TEST PASSED' $(call gl_work,$(1))/record.log && \
	  ! grep -q 'TEST FAILED' $(call gl_work,$(1))/record.log || \
	  { tail -n 20 $(call gl_work,$(1))/record.log; echo "FAIL netlist: RTL run of the top bench"; exit 1; }
	@mv $$@.tmp $$@

$(call gl_work,$(1))/$(1)_gl.v: $(call gl_work,$(1))/netlist.id
	@libs="$$(call orfs_var,$(1),WC_LIB_FILES)"; test -n "$$$$libs" || \
	  { echo "FAIL netlist: no Liberty files"; exit 1; }; cmds=""; \
	  for lib in $$$$libs; do cmds="$$$$cmds read_liberty -ignore_miss_func $$$$lib;"; done; \
	  TMPDIR=/tmp yosys -q -l $(call gl_work,$(1))/flatten.log -p "$$$$cmds read_verilog $$(GL_NETLIST); \
	  hierarchy -top $(1); flatten; opt_clean; rename $(1) $(1)_gl; \
	  write_verilog -noattr $$@.tmp" || \
	  { echo "FAIL netlist: flattening the netlist with the cell functions"; exit 1; }
	@mv $$@.tmp $$@

$(call gl_work,$(1))/replay: $(call gl_work,$(1))/$(1)_gl.v $(call gl_dir,$(1))/replay.f \
  $(call gl_files,$(call gl_dir,$(1))/replay.f)
	@verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 2 $$(GL_REPLAY_CFLAGS) \
	  $(call gl_work,$(1))/$(1)_gl.v -f $(call gl_dir,$(1))/replay.f --Mdir $(call gl_work,$(1))/replay_obj \
	  -o ../replay > $(call gl_work,$(1))/replay_build.log 2>&1 || \
	  { tail -n 30 $(call gl_work,$(1))/replay_build.log; echo "FAIL netlist: replay build"; exit 1; }

$(call gl_work,$(1))/replay.log: $(call gl_work,$(1))/replay $(call gl_work,$(1))/vectors.txt
	@$(call gl_work,$(1))/replay +vectors=$(call gl_work,$(1))/vectors.txt > $$@.tmp 2>&1; tail -n 3 $$@.tmp; \
	  grep -q '^TEST PASSED' $$@.tmp && ! grep -q 'TEST FAILED' $$@.tmp || \
	  { echo "FAIL netlist: replay (log $$@.tmp)"; exit 1; }
	@mv $$@.tmp $$@

$(call gl_work,$(1))/xstart.log: $(call gl_work,$(1))/netlist.id $(call gl_dir,$(1))/tb_$(1)_xstart.sv
	@iverilog -g2012 -o $(call gl_work,$(1))/xstart -s tb_$(1)_xstart \
	  $$(GL_CELLS)/asap7sc7p5t_*RVT*.v $$(GL_CELLS)/empty.v $$(GL_NETLIST) \
	  $(call gl_dir,$(1))/tb_$(1)_xstart.sv > $(call gl_work,$(1))/xstart_build.log 2>&1 || \
	  { tail -n 30 $(call gl_work,$(1))/xstart_build.log; echo "FAIL netlist: Icarus build"; exit 1; }
	@vvp -n $(call gl_work,$(1))/xstart > $$@.tmp 2>&1; tail -n 3 $$@.tmp; \
	  grep -q '^TEST PASSED' $$@.tmp && ! grep -q 'TEST FAILED' $$@.tmp || \
	  { echo "FAIL netlist: outputs from unknown values (log $$@.tmp)"; exit 1; }
	@mv $$@.tmp $$@
endef
$(foreach block,$(filter $(FLOW_BLOCKS),$(GL_BLOCKS)),$(eval $(call gl_rules,$(block))))
