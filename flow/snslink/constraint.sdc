# snslink timing constraints: one clock of 2,500 ps (400 MHz), I/O budgets
# per port class as the specification's timing section states.
current_design snslink

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The register bus comes from a registered neighbour on the same clock: its
# clock-to-output and the wiring take 40% of the period.
set in_budget [expr {0.40 * $clk_period}]
# Hold at the inputs: the neighbour's fastest clock-to-output plus wiring is
# taken as 0 ps, so a pin may change right at the clock edge and the block's
# own clock insertion delay is held off by the input paths alone.
set in_min 0
set_input_delay -max $in_budget -clock clk_i [get_ports reg_req_i*]
set_input_delay -min $in_min -clock clk_i [get_ports reg_req_i*]

# Outputs feed a neighbour, or the sensor cable for SCK, CS and MOSI: its
# setup and the wiring take 40% of the period. Every output, the SPI pins
# included, is a flop that drives its port directly.
set out_budget [expr {0.40 * $clk_period}]
set_output_delay -max $out_budget -clock clk_i [all_outputs]
# Hold at the outputs: the minimum is minus the neighbour's hold time, taken
# as 0 ps, so an output may not change before the clock edge at the pin.
set out_min 0
set_output_delay -min $out_min -clock clk_i [all_outputs]

# MISO and the trigger input are asynchronous to clk_i: each enters the
# clocked logic at the first flop of its two-flop synchronizer, which
# resolves it, so exactly that path is not timed (the second flop gives
# it a full period to settle). The sample delay in clocks absorbs the
# sensor's and the cable's delay; it is set per board, not by the SDC.
# Should synthesis rename those flops the constraint stops the flow
# instead of leaving the pins unconstrained.
set miso_first [get_cells {u_sampler.u_sync_miso.stage_q?0?*}]
set trig_first [get_cells {u_trigger.u_sync_trig.stage_q?0?*}]
if {[llength $miso_first] != 1 || [llength $trig_first] != 1} {
  error "snslink SDC: the first synchronizer flop of miso_i or trig_i was not found"
}
set_false_path -from [get_ports miso_i] -to $miso_first
set_false_path -from [get_ports trig_i] -to $trig_first
# Both pins carry the bus pins' delays all the same (an edge may come at any
# time, the clock edge included), so no port is left without a minimum and
# a maximum; the false paths above take them off their one flop.
set_input_delay -max $in_budget -clock clk_i [get_ports {miso_i trig_i}]
set_input_delay -min $in_min -clock clk_i [get_ports {miso_i trig_i}]

# rst_ni reaches only the clear pins of the reset synchronizer's flops: its
# assertion is asynchronous by design and its release is re-timed by the
# synchronizer, whose output is timed as an ordinary path (recovery and
# removal at every other flop). No path from rst_ni is a timed data path.
set_false_path -from [get_ports rst_ni]
# The pin carries the synchronous inputs' delays all the same, so no port is
# left without a minimum and a maximum; the false path leaves no check that
# reads them.
set_input_delay -max $in_budget -clock clk_i [get_ports rst_ni]
set_input_delay -min $in_min -clock clk_i [get_ports rst_ni]
