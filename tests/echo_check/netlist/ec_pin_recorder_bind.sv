// Binds the pin recorder into the top bench, on its device's input pins.
bind tb_echo_check ec_pin_recorder u_pin_recorder (
    .clk_i     (tif.clk),
    .rst_ni    (tif.rst_ni),
    .prog_req_i(tif.prog_req),
    .cfg_req_i (tif.cfg_req),
    .in_i      (tif.in_vec)
);
