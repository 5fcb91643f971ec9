tests/wdog/unit/wdog_counter/tb_waivers.vlt
rtl/common/cmn_pkg.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_counter.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/wdog/unit/wdog_counter/tb_wdog_counter.sv
--top-module tb_wdog_counter
