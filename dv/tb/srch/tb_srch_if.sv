interface tb_srch_if
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
(
    input logic clk
);

  logic                                               rst_n;

  // Registers
  logic             [MAX_ENGINES-1:0]                 engine_en;
  logic             [MAX_ENGINES-1:0]                 engine_quar;
  logic                                               srch_abort;
  logic             [     NUM_AL-1:0][      PM_W-1:0] threshold;
  logic                                               srch_idle;
  logic             [            1:0]                 open_batches;

  // fth_dma
  logic                                               sjob_valid;
  logic                                               sjob_ready;
  fth_srch_job_t                                      sjob;
  logic                                               scand_valid;
  logic                                               scand_ready;
  fth_cand_beat_t                                     scand;
  logic                                               swr_req_valid;
  logic                                               swr_req_ready;
  fth_wr_req_t                                        swr_req;
  logic                                               swr_data_valid;
  logic                                               swr_data_ready;
  logic             [ AXI_DATA_W-1:0]                 swr_data;
  logic                                               swr_done_valid;
  fth_wr_done_t                                       swr_done;
  logic                                               sstat_valid;
  logic                                               sstat_ready;
  fth_status_t                                        sstat;

  // fth_llr
  logic                                               batch_valid;
  logic                                               batch_ready;
  fth_llr_batch_t                                     batch;
  logic                                               close_valid;
  logic             [     BANK_W-1:0]                 close_bank;
  logic                                               release_valid;
  logic             [     BANK_W-1:0]                 release_bank;
  logic                                               cand_valid;
  fth_llr_cand_t                                      cand;
  logic                                               end_valid;
  logic             [     BANK_W-1:0]                 end_bank;
  logic             [MAX_ENGINES-1:0]                 load_req_valid;
  logic             [MAX_ENGINES-1:0]                 load_req_ready;
  logic             [MAX_ENGINES-1:0][    BANK_W-1:0] load_req_bank;
  logic             [MAX_ENGINES-1:0]                 load_last;

  // fth_frz
  logic                                               cmp_valid;
  logic                                               cmp_ready;
  fth_compile_req_t                                   cmp;
  logic             [  HYP_CNT_W-1:0]                 cmp_uses;
  logic                                               cmp_done_valid;
  logic             [PROG_SLOT_W-1:0]                 cmp_slot;
  logic                                               cmp_err;
  logic                                               prog_release_valid;
  logic             [PROG_SLOT_W-1:0]                 prog_release_slot;
  logic             [  HYP_CNT_W-1:0]                 prog_release_count;

  // Engines
  logic             [MAX_ENGINES-1:0]                 disp_valid;
  logic             [MAX_ENGINES-1:0]                 disp_ready;
  fth_dispatch_t                                      disp;
  logic             [MAX_ENGINES-1:0][NUM_FRAMES-1:0] frame_busy;
  logic             [MAX_ENGINES-1:0]                 res_valid;
  logic             [MAX_ENGINES-1:0]                 res_ready;
  fth_result_t      [MAX_ENGINES-1:0]                 res;
  logic                                               flush_valid;
  logic             [     SLOT_W-1:0]                 flush_slot;

  // Error log
  logic                                               log_valid;
  logic                                               log_ready;
  fth_log_word_t                                      log_word;

endinterface
