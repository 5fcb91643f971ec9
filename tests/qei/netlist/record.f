tests/qei/netlist/qei_pin_recorder.sv
tests/qei/netlist/qei_pin_recorder_bind.sv
