rtl/echo_check/ec_pkg.sv
rtl/echo_check/ec_alu.sv
rtl/echo_check/ec_regarray.sv
rtl/echo_check/ec_vpc.sv
rtl/echo_check/ec_rst_sync.sv
rtl/echo_check/ec_prog_store.sv
rtl/echo_check/ec_out_ports.sv
rtl/echo_check/ec_fault_ctrl.sv
rtl/echo_check/ec_pipe.sv
rtl/echo_check/ec_shadow.sv
rtl/echo_check/ec_switch_ctrl.sv
rtl/echo_check/echo_check.sv
