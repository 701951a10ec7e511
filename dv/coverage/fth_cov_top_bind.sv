bind fth_frz fth_cov_frz u_cov_frz (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_dec_start(dec_start),
    .i_dec_mode (i_cmp.mode),
    .i_dec_n    (32'(1) << i_cmp.n_log),
    .i_dec_e    (32'(i_cmp.e)),
    .i_dec_k    (32'(i_cmp.k)),
    .i_enc_start(enc_start),
    .i_enc_mode (enc_mode),
    .i_enc_n    (32'(1) << enc_n_log),
    .i_enc_e    (32'(enc_req_r.e)),
    .i_enc_k    (32'(enc_req_r.k))
);

bind fth_srch_slot fth_cov_slot u_cov_slot (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_wr_done_valid(i_wr_done_valid),
    .i_wr_done_err  (i_wr_done_err),
    .i_abort        (abort_r),
    .i_cause        (cause_r),
    .i_all_resolved (all_resolved),
    .i_last_write   (writes_r == WR_CNT_W'(1))
);
