bind fth_pe_frame fth_pe_beat_check u_beat_check (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_grant   (i_beat_grant),
    .i_beat    (o_beat),
    .i_ptr     (ptr),
    .i_live    (live),
    .i_pe_valid(i_pe_valid),
    .i_pe_stage(i_pe_stage)
);
