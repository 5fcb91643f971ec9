tests/snslink/top/tb_waivers.vlt
-f rtl/snslink/snslink.f
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/snslink/common/snslink_tb_if.sv
tests/snslink/common/snslink_tb_crc_pkg.sv
tests/snslink/common/snslink_tb_model_pkg.sv
tests/snslink/common/snslink_tb_sensor_pkg.sv
tests/snslink/top/snslink_top_pkg.sv
tests/snslink/top/tb_snslink_top.sv
--top-module tb_snslink_top
