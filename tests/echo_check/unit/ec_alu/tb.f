rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_alu/ec_alu_model.sv
tests/echo_check/unit/ec_alu/tb_ec_alu.sv
--top-module tb_ec_alu
