rtl/echo_check/ec_pkg.sv
