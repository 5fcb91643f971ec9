tests/echo_check/unit/ec_rst_sync/tb_waivers.vlt
rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_rst_sync.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_rst_sync/tb_ec_rst_sync.sv
--top-module tb_ec_rst_sync
