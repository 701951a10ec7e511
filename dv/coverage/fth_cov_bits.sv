module fth_cov_bits (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tb_done,
    input logic i_tb_uncorr
);

  // COVER POINTS
  // Traceback reads the bit memory of the winning path only.
  c_winner_bits_uncorr : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tb_done && i_tb_uncorr);

endmodule
