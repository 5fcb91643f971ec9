tests/brake/common/tb_lint.vlt
rtl/common/cmn_pkg.sv
rtl/brake/brake_pkg.sv
rtl/brake/brake_fault.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/cmn_bus_if.sv
tests/brake/top/brake_tb_model_pkg.sv
tests/brake/unit/brake_fault/tb_brake_fault.sv
--top-module tb_brake_fault
