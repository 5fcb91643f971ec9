tests/echo_check/top/tb.vlt
-f rtl/echo_check/echo_check.f
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/top/ec_top_if.sv
tests/echo_check/top/ec_top_pkg.sv
tests/echo_check/top/tb_echo_check.sv
formal/echo_check/sva/ec_spec_pkg.sv
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_pipe_sva.sv
formal/echo_check/sva/ec_pipe_sva_bind.sv
formal/echo_check/sva/ec_check_sva.sv
formal/echo_check/sva/ec_check_sva_bind.sv
formal/echo_check/sva/ec_switch_sva.sv
formal/echo_check/sva/ec_switch_sva_bind.sv
formal/echo_check/sva/ec_fault_sva.sv
formal/echo_check/sva/ec_fault_sva_bind.sv
formal/echo_check/sva/ec_out_sva.sv
formal/echo_check/sva/ec_out_sva_bind.sv
formal/echo_check/sva/ec_guard_sva.sv
formal/echo_check/sva/ec_guard_sva_bind.sv
formal/echo_check/sva/ec_top_ctrl_sva.sv
formal/echo_check/sva/ec_top_ctrl_sva_bind.sv
--top-module tb_echo_check
