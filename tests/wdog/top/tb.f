tests/wdog/common/tb_waivers.vlt
tests/wdog/top/tb_waivers.vlt
-f rtl/wdog/wdog.f
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/wdog/common/wdog_tb_clk_if.sv
tests/wdog/common/wdog_tb_clk_pkg.sv
tests/wdog/common/wdog_tb_ledger_pkg.sv
tests/wdog/top/wdog_tb_pins_if.sv
tests/wdog/top/wdog_model_pkg.sv
tests/wdog/top/wdog_top_pkg.sv
tests/wdog/top/tb_wdog_top.sv
--top-module tb_wdog_top
