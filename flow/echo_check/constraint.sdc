# echo_check timing constraints: one clock of 2,500 ps (400 MHz), I/O
# budgets per port class as the specification's timing section states.
current_design echo_check

set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Synchronous inputs come from a registered neighbour on the same clock: its
# clock-to-output and the board or block wiring take 40% of the period.
set in_budget [expr {0.40 * $clk_period}]
set sync_inputs [list [get_ports prog_req_i*] [get_ports cfg_req_i*] [get_ports in_i*]]
foreach port_group $sync_inputs {
  set_input_delay $in_budget -clock clk_i $port_group
}

# Outputs feed a registered neighbour: its setup time and the wiring take
# 40% of the period. Every output is a flop or a vote of flops.
set out_budget [expr {0.40 * $clk_period}]
set_output_delay $out_budget -clock clk_i [all_outputs]

# rst_ni reaches only the clear pins of the flops of the two reset
# synchronizers (block reset and program-write ready flag): its assertion
# is asynchronous by design and its release is re-timed by the synchronizer
# chains, whose outputs are timed as ordinary paths (recovery and removal
# at every other flop, data into the program store's write path). No path
# from rst_ni is a synchronous data path, so it is excluded. Its assertion
# reaches the store's write enable through the ready flag's clear: a write
# in the cycle reset falls may leave its one word undefined, as the
# specification states (the host reloads after a reset).
set_false_path -from [get_ports rst_ni]
