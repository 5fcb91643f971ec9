rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_fault_ctrl.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_fault_ctrl/tb_ec_fault_ctrl.sv
--top-module tb_ec_fault_ctrl
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_fault_sva.sv
formal/echo_check/sva/ec_fault_sva_bind.sv
