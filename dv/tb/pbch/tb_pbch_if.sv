interface tb_pbch_if
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_pbch_pkg::*;
(
    input logic clk
);

  logic                                  rst_n;
  logic                                  scrub_busy;

  // Search side
  logic                                  job_valid;
  fth_pbch_job_t                         job;
  logic                                  idle;
  logic            [          3:0]       slot_valid;
  logic                                  scramble_valid;
  logic            [          3:0][31:0] scramble;
  logic                                  burst_out_valid;
  fth_burst_code_e                       burst_out_code;
  logic                                  hyp_valid;
  logic            [    HYP_W-1:0]       hyp_index;
  logic                                  hyp_corr;
  logic                                  fail_valid;
  logic            [    HYP_W-1:0]       fail_index;
  logic                                  stop_valid;
  logic                                  done_valid;

  // LLR side
  logic                                  store_wr_valid;
  fth_store_wr_t                         store_wr;
  logic                                  burst_in_valid;
  fth_burst_code_e                       burst_in_code;
  logic                                  bank_wr_valid;
  fth_bank_wr_t                          bank_wr;

  // Counters and log
  logic            [CNT_INC_W-1:0]       ecc_corr_inc;
  logic            [CNT_INC_W-1:0]       ecc_uncorr_inc;
  logic                                  log_valid;
  logic                                  log_ready;
  fth_log_word_t                         log_word;

  // Backdoor bit flips, served by the testbench top: door_count code bits
  // from door_first on, in one word of each slot of door_mask, and only the
  // bit at door_first in the slots of door_single
  logic            [          3:0]       door_mask;
  logic            [          3:0]       door_single;
  int                                    door_word;
  int                                    door_first;
  int                                    door_count;
  logic                                  door_toggle;

endinterface
