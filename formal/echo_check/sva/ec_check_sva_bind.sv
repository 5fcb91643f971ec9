// Binds the two-machine concurrent assertions into every echo_check
// instance, on the synchronized reset that all its flops use.
bind echo_check ec_check_sva u_check_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .shadow_mismatch_i(shadow_mismatch),
    .switch_mismatch_i(switch_mismatch),
    .retire_valid_i   (pipe_retire.valid),
    .pipe_vpc_i       (pipe_vpc),
    .shadow_pc_i      (u_shadow.pc_q),
    .pipe_br_taken_i  (u_pipe.br_taken_q),
    .shadow_taken_i   (u_shadow.taken_q),
    .pipe_rf_i        (u_pipe.u_rf.mem_q),
    .shadow_rf_i      (u_shadow.u_rf.mem_q),
    .pipe_bank_i      (u_pipe.bank_q),
    .shadow_bank_i    (u_shadow.bank_q),
    .pipe_pc_i        (u_pipe.pc_q),
    .pipe_data_i      (pipe_data),
    .p3_valid_i       (u_pipe.p3_q.valid),
    .p2_valid_i       (u_pipe.p2_q.valid),
    .rt_valid_i       (u_pipe.rt_q.valid),
    .bank0_i          (u_store.gen_bank[0].u_bank.mem_q),
    .bank1_i          (u_store.gen_bank[1].u_bank.mem_q)
);
