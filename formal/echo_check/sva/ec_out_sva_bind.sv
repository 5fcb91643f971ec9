// Binds the output-port assertions into every ec_out_ports instance, with
// the instance's own SAFE_OUT.
bind ec_out_ports ec_out_sva u_out_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .we_i      (we_i),
    .idx_i     (idx_i),
    .data_i    (data_i),
    .safe_i    (safe_i),
    .out_i     (out_o),
    .copy0_i   (copy_q[0]),
    .copy1_i   (copy_q[1]),
    .copy2_i   (copy_q[2]),
    .safe_out_i(SAFE_OUT)
);
