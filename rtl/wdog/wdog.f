rtl/common/cmn_pkg.sv
rtl/common/cmn_sync.sv
rtl/common/cmn_rst_sync.sv
rtl/wdog/wdog_pkg.sv
rtl/wdog/wdog_counter.sv
rtl/wdog/wdog_key.sv
rtl/wdog/wdog_cmd_cdc.sv
rtl/wdog/wdog_snap_cdc.sv
rtl/wdog/wdog_core.sv
rtl/wdog/wdog_regs.sv
rtl/wdog/wdog.sv
