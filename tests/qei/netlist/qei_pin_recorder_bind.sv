// Binds the pin recorder into the top bench, on its device's input pins.
bind tb_qei qei_pin_recorder u_pin_recorder (
    .clk_i    (clk),
    .rst_ni   (pins.rst_n),
    .enc_i    (pins.enc),
    .reg_req_i(bus.req)
);
