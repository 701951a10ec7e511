module fth_cov_path
  import fth_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_sort_valid,  // a split in stage 2 of the sorter
    input logic [2*LIST_SIZE-1:0]               i_cand_valid,
    input logic [2*LIST_SIZE-1:0][    PM_W-1:0] i_cand_pm
);

  logic all_equal;

  always_comb begin
    all_equal = &i_cand_valid;
    for (int c = 1; c < 2 * LIST_SIZE; c++) begin
      if (i_cand_pm[c] != i_cand_pm[0]) all_equal = 1'b0;
    end
  end

  // COVER POINTS
  c_equal_metrics : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sort_valid && all_equal);

endmodule
