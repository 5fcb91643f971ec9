// Binds the store guard assertions into every ec_prog_store instance.
bind ec_prog_store ec_guard_sva u_guard_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (prog_req_i.valid),
    .req_bank_i    (prog_req_i.bank),
    .req_addr_i    (prog_req_i.addr),
    .req_data_i    (prog_req_i.data),
    .a_bank_i      (a_bank_i),
    .b_bank_i      (b_bank_i),
    .started_i     (guard_started_i),
    .pending_i     (guard_pending_i),
    .pending_bank_i(guard_pending_bank_i),
    .prog_err_i    (prog_err_o),
    .bank0_i       (gen_bank[0].u_bank.mem_q),
    .bank1_i       (gen_bank[1].u_bank.mem_q)
);
