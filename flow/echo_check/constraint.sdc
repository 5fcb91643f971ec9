# echo_check timing constraints: one clock of 2,500 ps (400 MHz), I/O
# budgets per port class as the specification's timing section states.
current_design echo_check

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Synchronous inputs come from a registered neighbour on the same clock: its
# clock-to-output and the board or block wiring take 40% of the period.
set in_budget [expr {0.40 * $clk_period}]
# Hold at the inputs: the neighbour's fastest clock-to-output plus wiring is
# taken as 0 ps, so a pin may change right at the clock edge and the block's
# own clock insertion delay is held off by the input paths alone.
set in_min 0
set sync_inputs [list [get_ports prog_req_i*] [get_ports cfg_req_i*] [get_ports in_i*]]
foreach port_group $sync_inputs {
  set_input_delay -max $in_budget -clock clk_i $port_group
  set_input_delay -min $in_min -clock clk_i $port_group
}

# Outputs feed a registered neighbour: its setup time and the wiring take
# 40% of the period. Every output is a flop or a vote of flops, but for
# cfg_ack_o (an AND of the two switch copies' acknowledge decodes) and
# fault_o (an OR of the latched fault and the live compare of the copies).
set out_budget [expr {0.40 * $clk_period}]
set_output_delay -max $out_budget -clock clk_i [all_outputs]
# Hold at the outputs: the minimum is minus the neighbour's hold time, taken
# as 0 ps, so an output may not change before the clock edge at the pin.
set out_min 0
set_output_delay -min $out_min -clock clk_i [all_outputs]

# rst_ni reaches only the clear pins of the reset synchronizer's chain
# flops: its assertion is asynchronous by design and its release is re-timed
# by the chains, whose two votes are timed as ordinary paths (the block
# reset: recovery and removal at every other flop; the ready flag: data
# into the program store's write path). No path
# from rst_ni is a synchronous data path, so it is excluded. Its assertion
# reaches the store's write enable through the ready flag's clear: a write
# in the cycle reset falls may leave its one word undefined, as the
# specification states (the host reloads after a reset).
set_false_path -from [get_ports rst_ni]
# The pin carries the synchronous inputs' delays all the same, so no port is
# left without a minimum and a maximum; the false path leaves no check that
# reads them.
set_input_delay -max $in_budget -clock clk_i [get_ports rst_ni]
set_input_delay -min $in_min -clock clk_i [get_ports rst_ni]
