module fth_cov_frz
  import fth_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_dec_start,
    input fth_rm_mode_e i_dec_mode,
    input logic [ 31:0] i_dec_n,
    input logic [ 31:0] i_dec_e,
    input logic [ 31:0] i_dec_k,
    input logic         i_enc_start,
    input fth_rm_mode_e i_enc_mode,
    input logic [ 31:0] i_enc_n,
    input logic [ 31:0] i_enc_e,
    input logic [ 31:0] i_enc_k
);

  // RATE-MATCHING EDGES
  // Puncturing holds while 16 K <= 7 E. A code is at the edge when one step
  // of E or of K crosses it. Decode codes need the step of K, because E is
  // 108 times the aggregation level.
  function automatic logic puncture_edge(input fth_rm_mode_e mode, input logic [31:0] e,
                                         input logic [31:0] k);
    return mode == RM_PUNCTURE && (16 * k > 7 * (e - 1) || 16 * (k + 1) > 7 * e);
  endfunction

  function automatic logic shorten_edge(input fth_rm_mode_e mode, input logic [31:0] e,
                                        input logic [31:0] k);
    return mode == RM_SHORTEN && (16 * k <= 7 * (e + 1) || 16 * (k - 1) <= 7 * e);
  endfunction

  // COVER POINTS
  c_dec_puncture_edge : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start && puncture_edge(i_dec_mode, i_dec_e, i_dec_k));
  c_dec_shorten_edge : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start && shorten_edge(i_dec_mode, i_dec_e, i_dec_k));
  c_dec_e_above_n : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start && i_dec_mode == RM_REPEAT && i_dec_e > i_dec_n);
  c_enc_puncture_edge : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_start && puncture_edge(i_enc_mode, i_enc_e, i_enc_k));
  c_enc_shorten_edge : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_start && shorten_edge(i_enc_mode, i_enc_e, i_enc_k));
  c_enc_e_above_n : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_start && i_enc_mode == RM_REPEAT && i_enc_e > i_enc_n);

endmodule
