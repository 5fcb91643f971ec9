tests/wdog/common/tb_waivers.vlt
rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_cmd_cdc.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/wdog/common/wdog_tb_clk_if.sv
tests/wdog/common/wdog_tb_clk_pkg.sv
tests/wdog/common/wdog_tb_ledger_pkg.sv
tests/wdog/unit/wdog_cmd_cdc/tb_wdog_cmd_cdc.sv
--top-module tb_wdog_cmd_cdc
