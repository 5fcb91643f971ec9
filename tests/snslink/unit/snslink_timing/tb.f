rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_timing.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/snslink/common/snslink_tb_crc_pkg.sv
tests/snslink/common/snslink_tb_model_pkg.sv
tests/snslink/unit/snslink_timing/tb_snslink_timing.sv
--top-module tb_snslink_timing
