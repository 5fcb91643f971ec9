tests/pwm/netlist/pwm_pin_recorder.sv
tests/pwm/netlist/pwm_pin_recorder_bind.sv
