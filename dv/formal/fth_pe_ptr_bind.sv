bind fth_pe_ptr fth_pe_ptr_check u_ptr_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_alloc      (i_alloc),
    .i_alloc_stage(i_alloc_stage),
    .i_alloc_slot (o_alloc_slot),
    .i_rd_check   (i_rd_check),
    .i_rd_stage   (i_rd_stage),
    .i_rd_slots   (i_rd_slots),
    .i_wr_check   (i_wr_check),
    .i_wr_stage   (i_wr_stage),
    .i_wr_slots   (i_wr_slots),
    .i_ptr        (ptr_r),
    .i_count      (count_r),
    .i_live       (live_r)
);
