rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_vpc.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_vpc/tb_ec_vpc.sv
--top-module tb_ec_vpc
