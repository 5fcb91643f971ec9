rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_regarray.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_regarray/regarray_harness.sv
tests/echo_check/unit/ec_regarray/tb_ec_regarray.sv
--top-module tb_ec_regarray
