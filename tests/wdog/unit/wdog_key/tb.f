rtl/common/cmn_pkg.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_key.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/wdog/unit/wdog_key/tb_wdog_key.sv
--top-module tb_wdog_key
