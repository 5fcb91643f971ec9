rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_shadow.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_shadow/ec_shadow_tb_pkg.sv
tests/echo_check/unit/ec_shadow/tb_ec_shadow.sv
--top-module tb_ec_shadow
