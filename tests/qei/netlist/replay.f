rtl/common/cmn_pkg.sv
tests/qei/netlist/tb_qei_replay.sv
--top-module tb_qei_replay
