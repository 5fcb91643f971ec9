// Binds the pin recorder into the top bench, on its device's input pins.
bind tb_pwm_top pwm_pin_recorder u_pin_recorder (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .reg_req_i(u_bus.req),
    .trip_i   (trip_pins),
    .sync_i   (sync_pin)
);
