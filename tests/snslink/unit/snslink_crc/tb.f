rtl/common/cmn_pkg.sv
rtl/snslink/snslink_pkg.sv
rtl/snslink/snslink_crc.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/snslink/common/snslink_tb_crc_pkg.sv
tests/snslink/unit/snslink_crc/tb_snslink_crc.sv
--top-module tb_snslink_crc
