// Binds the count assertions into every qei instance.
bind qei qei_count_sva u_count_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_sync_n),
    .a_i         (filtered[qei_pkg::PIN_A]),
    .b_i         (filtered[qei_pkg::PIN_B]),
    .mode_i      (ctrl.mode),
    .enable_i    (ctrl.en),
    .rmode_i     (ctrl.rmode),
    .max_i       (max_pos),
    .idx_reset_i (idx_reset),
    .load_i      (load),
    .load_value_i(load_value),
    .count_up_i  (count_up),
    .count_dn_i  (count_dn),
    .phase_err_i (phase_err),
    .pos_i       (pos)
);
