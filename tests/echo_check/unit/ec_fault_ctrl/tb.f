rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_fault_ctrl.sv
tests/echo_check/unit/ec_fault_ctrl/tb_ec_fault_ctrl.sv
--top-module tb_ec_fault_ctrl
