# wdog timing constraints: the bus clock clk_i of 2,500 ps (400 MHz) and the
# watchdog clock wdg_clk_i of 20,000 ps (50 MHz) from an independent
# oscillator, asynchronous to each other; I/O budgets per port class and the
# crossing bounds as the specification's timing section states.
current_design wdog

set bus_period 2500
set wdg_period 20000
create_clock -name clk_i -period $bus_period [get_ports clk_i]
create_clock -name wdg_clk_i -period $wdg_period [get_ports wdg_clk_i]

# The register bus comes from a registered neighbour on clk_i: its
# clock-to-output and the wiring take 40% of the period.
set_input_delay -max [expr {0.40 * $bus_period}] -clock clk_i [get_ports reg_req_i*]
# Hold at the inputs: the neighbour's fastest clock-to-output plus wiring is
# taken as 0 ps, so a pin may change right at the clock edge and the block's
# own clock insertion delay is held off by the input paths alone.
set_input_delay -min 0 -clock clk_i [get_ports reg_req_i*]

# The bus response and the interrupt feed a neighbour on clk_i (flops here).
set_output_delay -max [expr {0.40 * $bus_period}] -clock clk_i [get_ports {reg_rsp_o* irq_o}]
# Hold at the outputs: the minimum is minus the neighbour's hold time, taken
# as 0 ps, so an output may not change before the clock edge at the pin.
set_output_delay -min 0 -clock clk_i [get_ports {reg_rsp_o* irq_o}]

# The reset request is a flop on wdg_clk_i, read by a reset controller.
set_output_delay -max [expr {0.40 * $wdg_period}] -clock wdg_clk_i [get_ports rst_req_o]
# Its hold minimum is minus the reset controller's hold time, taken as 0 ps.
set_output_delay -min 0 -clock wdg_clk_i [get_ports rst_req_o]

# The two clocks have no phase relation. Every path from one clock's flops
# to the other's ends in a synchronizer's first stage (a toggle) or in a
# capture register loaded under the synchronized toggle (the command and
# snapshot payloads, held stable by their sender for at least two
# destination periods around the capture). Instead of a clock-relative
# check, each such path is bounded to the faster period with clock latency
# ignored (OpenSTA's form of a datapath-only maximum delay), so the payload
# bits and the toggle arrive with little skew and well before the
# synchronized toggle loads the capture register; hold between the clocks
# has no meaning and is not checked. The clocks are not also declared as
# asynchronous clock groups: OpenSTA then drops these maximum delays, and
# the crossings would not be timed at all.
foreach {from_clk to_clk} {clk_i wdg_clk_i wdg_clk_i clk_i} {
  set_max_delay $bus_period -ignore_clock_latency -from [get_clocks $from_clk] \
    -to [get_clocks $to_clk]
  set_false_path -hold -from [get_clocks $from_clk] -to [get_clocks $to_clk]
}

# rst_ni and por_ni reach only the reset synchronizers' clear pins (through
# the AND that merges them for the bus registers): their assertion is
# asynchronous by design and their release is re-timed by each synchronizer,
# whose output is timed as an ordinary path (recovery and removal at every
# other flop). No path from them is a timed data path.
set_false_path -from [get_ports {rst_ni por_ni}]
# Both pins carry the bus inputs' delays all the same, so no port is left
# without a minimum and a maximum; the false path leaves no check that reads
# them.
set_input_delay -max [expr {0.40 * $bus_period}] -clock clk_i [get_ports {rst_ni por_ni}]
set_input_delay -min 0 -clock clk_i [get_ports {rst_ni por_ni}]
