bind fth_dma_stat fth_job_stat_check u_job_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sreq_valid   (i_sreq_valid),
    .i_sreq_ready   (o_sreq_ready),
    .i_sreq         (i_sreq),
    .i_ereq_valid   (i_ereq_valid),
    .i_ereq_ready   (o_ereq_ready),
    .i_ereq         (i_ereq),
    .i_ssr          (i_ssr),
    .i_esr          (i_esr),
    .i_hold_busy    (i_hold_busy),
    .i_ssr_inc      (o_ssr_inc),
    .i_esr_inc      (o_esr_inc),
    .i_slog_valid   (o_slog_valid),
    .i_slog_status  (o_slog_status),
    .i_wr_req_valid (o_wr_req_valid),
    .i_wr_req_ready (i_wr_req_ready),
    .i_wr_req       (o_wr_req),
    .i_wr_data_valid(o_wr_data_valid),
    .i_wr_data_ready(i_wr_data_ready),
    .i_wr_data      (o_wr_data),
    .i_wr_done_valid(i_wr_done_valid),
    .i_wr_done_resp (i_wr_done.resp),
    .i_state        (state_r),
    .i_ring         (ring_r),
    .i_status       (status_r),
    .i_line         (line_r),
    .i_req_pend     (req_pend_r),
    .i_data_pend    (data_pend_r),
    .i_fail         (fail_r)
);

bind fth_csr_log fth_job_log_check #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_job_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slog_valid (i_slog_valid),
    .i_slog_status(i_slog_status),
    .i_space      (space),
    .i_push       (push),
    .i_push_entry (push_entry),
    .i_count      (count_r),
    .i_hold       (hold_r),
    .i_hold_status(hold_status_r)
);
