rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_check.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/snslink/common/snslink_tb_crc_pkg.sv
tests/snslink/common/snslink_tb_model_pkg.sv
tests/snslink/unit/snslink_check/tb_snslink_check.sv
--top-module tb_snslink_check
