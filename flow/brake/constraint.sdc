# brake timing constraints: one clock of 2,500 ps (400 MHz), I/O budgets per
# port class as the specification's timing section states.
current_design brake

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

# Outputs feed a neighbour or a gate driver: its setup and the wiring take
# 40% of the period. The switch outputs and the response are flops; fault_o
# is one OR gate after the two latch flops.
set out_budget [expr {0.40 * $clk_period}]
set_output_delay -max $out_budget -clock clk_i [all_outputs]
# Hold at the outputs: the minimum is minus the neighbour's hold time, taken
# as 0 ps, so an output may not change before the clock edge at the pin.
set out_min 0
set_output_delay -min $out_min -clock clk_i [all_outputs]

# Command, feedback and heartbeat pins are asynchronous to clk_i: they reach
# the clocked logic only through the two-flop synchronizers, whose first
# flops resolve them, so their paths into those flops are not timed. They
# carry the bus pins' delays all the same (an edge may come at any time, the
# clock edge included), so no port is left without a minimum and a maximum.
set async_pins [get_ports {cmd_a_i cmd_b_i fb_a_i fb_b_i hb_i}]
set_input_delay -max $in_budget -clock clk_i $async_pins
set_input_delay -min $in_min -clock clk_i $async_pins
set_false_path -from $async_pins -to [all_registers]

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
