tests/common/unit/cmn_rst_sync/tb_waivers.vlt
rtl/common/cmn_pkg.sv
rtl/common/cmn_rst_sync.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/common/unit/cmn_rst_sync/tb_cmn_rst_sync.sv
--top-module tb_cmn_rst_sync
