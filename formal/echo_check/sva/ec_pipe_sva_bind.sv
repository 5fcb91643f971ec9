// Binds the pipeline's concurrent assertions into every ec_pipe instance;
// the ghost slots are fed from the pipe's own ports and registers.
bind ec_pipe ec_pipe_sva u_pipe_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fetch_stop_i(fetch_stop_i),
    .load_i      (load_i),
    .clear_i     (clear_i),
    .imem_data_i (imem_data_i),
    .in_sample_i (in_sample_i),
    .retire_i    (retire_o),
    .vpc_i       (vpc_o),
    .pc_i        (pc_q),
    .p3_i        (p3_q),
    .p2_i        (p2_q),
    .rt_i        (rt_q),
    .br_taken_i  (br_taken_q),
    .br_target_i (br_target_q),
    .rf_i        (u_rf.mem_q)
);
