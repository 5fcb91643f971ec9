tests/brake/common/tb_lint.vlt
-f rtl/brake/brake.f
--vpi
tests/brake/upset/upset.vlt
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/cmn_upset_pkg.sv
tests/common/cmn_upset_vpi.cpp
tests/brake/top/brake_tb_if.sv
tests/brake/top/brake_tb_coil_pkg.sv
tests/brake/top/brake_tb_model_pkg.sv
tests/brake/top/brake_top_pkg.sv
tests/brake/upset/brake_upset_pkg.sv
tests/brake/upset/tb_brake_upset.sv
--top-module tb_brake_upset
