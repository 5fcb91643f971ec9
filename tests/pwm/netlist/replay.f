rtl/common/cmn_pkg.sv
tests/pwm/netlist/tb_pwm_replay.sv
--top-module tb_pwm_replay
