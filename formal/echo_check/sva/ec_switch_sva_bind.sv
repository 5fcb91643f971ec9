// Binds the switch timeline assertions into every ec_switch_ctrl instance.
bind ec_switch_ctrl ec_switch_sva u_switch_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (cfg_req_i.valid),
    .req_bank_i    (cfg_req_i.bank),
    .req_entry_pc_i(cfg_req_i.entry_pc),
    .req_clear_i   (cfg_req_i.clear),
    .ack_i         (ack_o),
    .fetch_stop_i  (fetch_stop_o),
    .load_i        (load_o),
    .load_pc_i     (load_pc_o),
    .load_bank_i   (load_bank_o),
    .clear_i       (clear_o),
    .pending_i     (pending_o),
    .pending_bank_i(pending_bank_o),
    .started_i     (started_o)
);
