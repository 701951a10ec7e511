module fth_cov_crc
  import fth_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_final_valid,
    input fth_hyp_code_e i_final_code
);

  // COVER POINTS
  // The design cannot tell noise from a sent DCI. A noise-only hypothesis that
  // passes its CRC shows as HYP_THRESHOLD, or as HYP_DETECTED when its metric
  // is under the threshold, which only the testbench can judge.
  c_crc_pass_threshold : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_final_valid && i_final_code == HYP_THRESHOLD);

endmodule
