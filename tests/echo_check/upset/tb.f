-f rtl/echo_check/echo_check.f
--vpi
--public-flat-rw
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/top/ec_top_if.sv
tests/echo_check/top/ec_top_pkg.sv
tests/echo_check/upset/ec_upset_pkg.sv
tests/echo_check/upset/tb_echo_check_upset.sv
tests/common/cmn_upset_vpi.cpp
--top-module tb_echo_check_upset
