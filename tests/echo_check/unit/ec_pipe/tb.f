rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_vpc.sv
rtl/echo_check/ec_pipe.sv
formal/echo_check/sva/ec_spec_pkg.sv
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_pipe_sva.sv
formal/echo_check/sva/ec_pipe_sva_bind.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_pipe/ec_pipe_gen_pkg.sv
tests/echo_check/unit/ec_pipe/ec_pipe_model_pkg.sv
tests/echo_check/unit/ec_pipe/tb_ec_pipe.sv
--top-module tb_ec_pipe
