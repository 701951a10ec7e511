module fth_cov_slot
  import fth_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_wr_done_valid,
    input logic          i_wr_done_err,   // SLVERR or DECERR
    input logic          i_abort,
    input fth_job_code_e i_cause,
    input logic          i_all_resolved,
    input logic          i_last_write
);

  // COVER POINTS
  // The record write that completes last after every hypothesis resolved is
  // the last hypothesis's record.
  c_deadline_last_wr_err : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_done_valid && i_wr_done_err && i_abort && i_cause == JOB_DEADLINE && i_all_resolved && i_last_write);

endmodule
