# pwm timing constraints: one clock of 2,500 ps (400 MHz), I/O budgets per
# port class as the specification's timing section states.
current_design pwm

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
# 40% of the period. Every output is a flop; the PWM pins pass one gate of
# the asynchronous trip after their flop.
set out_budget [expr {0.40 * $clk_period}]
set_output_delay -max $out_budget -clock clk_i [all_outputs]
# Hold at the outputs: the minimum is minus the neighbour's hold time, taken
# as 0 ps, so an output may not change before the clock edge at the pin.
set out_min 0
set_output_delay -min $out_min -clock clk_i [all_outputs]

# Trip and sync pins are asynchronous to clk_i: they reach the clocked logic
# only through the two-flop synchronizer, whose first flop resolves them, so
# their paths into flops are not timed. They carry the bus pins' delays all
# the same (an edge may come at any time, the clock edge included), so no
# port is left without a minimum and a maximum.
set async_pins [get_ports {trip_i* sync_i}]
set_input_delay -max $in_budget -clock clk_i $async_pins
set_input_delay -min $in_min -clock clk_i $async_pins
set_false_path -from $async_pins -to [all_registers]

# The asynchronous trip gate is a deliberate combinational path from the
# trip pins to the PWM pins, built so that it needs no clock and can only
# force outputs off. It is not a clocked path: it is bounded to 1,000 ps pin
# to pin so that the outputs go off promptly and the gate stays one or two
# cells after the output flops. STA adds the trip pins' input delay to the
# path's arrival and subtracts the PWM pins' output delay from a maximum
# delay to an output port, so the bound is written as those two budgets
# plus the pin-to-pin figure.
set trip_gate_max 1000
set_max_delay [expr {$in_budget + $out_budget + $trip_gate_max}] -ignore_clock_latency \
  -from [get_ports trip_i*] -to [get_ports {pwm_hi_o* pwm_lo_o*}]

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
