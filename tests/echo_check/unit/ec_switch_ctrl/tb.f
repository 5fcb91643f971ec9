rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_switch_ctrl.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_switch_ctrl/ec_switch_model_pkg.sv
tests/echo_check/unit/ec_switch_ctrl/tb_ec_switch_ctrl.sv
--top-module tb_ec_switch_ctrl
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_switch_sva.sv
formal/echo_check/sva/ec_switch_sva_bind.sv
