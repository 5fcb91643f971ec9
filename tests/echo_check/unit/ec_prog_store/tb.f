rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_prog_store.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_prog_store/tb_ec_prog_store.sv
--top-module tb_ec_prog_store
