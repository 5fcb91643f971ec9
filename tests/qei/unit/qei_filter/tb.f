rtl/common/cmn_pkg.sv
rtl/qei/qei_pkg.sv
rtl/qei/qei_filter.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/qei/top/qei_tb_model_pkg.sv
tests/qei/unit/qei_filter/tb_qei_filter.sv
--top-module tb_qei_filter
