tests/echo_check/unit/ec_out_ports/tb_waivers.vlt
rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_out_ports.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_out_ports/ec_out_ports_model_pkg.sv
tests/echo_check/unit/ec_out_ports/tb_ec_out_ports.sv
--top-module tb_ec_out_ports
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_out_sva.sv
formal/echo_check/sva/ec_out_sva_bind.sv
