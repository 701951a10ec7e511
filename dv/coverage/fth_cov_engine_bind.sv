bind fth_path fth_cov_path u_cov_path (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_sort_valid(s1_valid_r && !s1_kill),
    .i_cand_valid(s1_valid_cand_r),
    .i_cand_pm   (s1_pm_r)
);

bind fth_crc fth_cov_crc u_cov_crc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_final_valid(o_final_valid),
    .i_final_code (o_final_code)
);

bind fth_pe_bits fth_cov_bits u_cov_bits (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_tb_done  (o_tb_done),
    .i_tb_uncorr(o_tb_uncorr)
);
