rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_prog_store.sv
tests/echo_check/common/ec_tb_pkg.sv
tests/echo_check/common/ec_tb_clock.sv
tests/echo_check/unit/ec_prog_store/tb_ec_prog_store.sv
--vpi
tests/echo_check/unit/ec_prog_store/tb.vlt
tests/common/cmn_upset_vpi.cpp
--top-module tb_ec_prog_store
formal/echo_check/sva/ec_sva_count.sv
formal/echo_check/sva/ec_guard_sva.sv
formal/echo_check/sva/ec_guard_sva_bind.sv
