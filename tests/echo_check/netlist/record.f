tests/echo_check/netlist/ec_pin_recorder.sv
tests/echo_check/netlist/ec_pin_recorder_bind.sv
