-f rtl/qei/qei.f
formal/qei/sva/qei_count_sva.sv
formal/qei/sva/qei_count_sva_bind.sv
tests/common/cmn_bus_if.sv
tests/common/cmn_tb_pkg.sv
tests/qei/top/qei_tb_if.sv
tests/qei/top/qei_tb_enc_pkg.sv
tests/qei/top/qei_tb_model_pkg.sv
tests/qei/top/qei_top_pkg.sv
tests/qei/top/tb_qei.sv
--top-module tb_qei
