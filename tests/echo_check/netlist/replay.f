tests/echo_check/netlist/tb_echo_check_replay.sv
--top-module tb_echo_check_replay
