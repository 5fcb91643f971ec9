rtl/common/cmn_pkg.sv
rtl/qei/qei_pkg.sv
rtl/qei/qei_counter.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/common/cmn_tb_watchdog.sv
tests/qei/top/qei_tb_model_pkg.sv
tests/qei/unit/qei_counter/tb_qei_counter.sv
--top-module tb_qei_counter
