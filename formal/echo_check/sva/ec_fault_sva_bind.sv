// Binds the fault latch assertions into every ec_fault_ctrl instance.
bind ec_fault_ctrl ec_fault_sva u_fault_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mismatch_i   (mismatch_i),
    .clear_i      (clear_i),
    .fault_i      (fault_o),
    .fault_cause_i(fault_cause_o)
);
