tests/brake/common/tb_lint.vlt
-f rtl/brake/brake.f
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/brake/top/brake_tb_if.sv
tests/brake/top/brake_tb_coil_pkg.sv
tests/brake/top/brake_tb_model_pkg.sv
tests/brake/top/brake_top_pkg.sv
tests/brake/top/tb_brake_top.sv
--top-module tb_brake_top
