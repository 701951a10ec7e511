interface tb_llr_if
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
(
    input logic clk
);

  logic                             rst_n;
  logic                             scrub_busy;
  logic                             seq_restart;

  // LLR stream
  logic                             tvalid;
  logic                             tready;
  logic           [ LLR_DATA_W-1:0] tdata;
  logic           [  LLR_LANES-1:0] tkeep;
  logic                             tlast;
  logic           [ LLR_USER_W-1:0] tuser;

  // Search side
  logic                             batch_valid;
  logic                             batch_ready;
  fth_llr_batch_t                   batch;
  logic                             close_valid;
  logic           [     BANK_W-1:0] close_bank;
  logic                             release_valid;
  logic           [     BANK_W-1:0] release_bank;
  logic                             cand_valid;
  fth_llr_cand_t                    cand;
  logic                             end_valid;
  logic           [     BANK_W-1:0] end_bank;

  // Engine loads
  logic           [MAX_ENGINES-1:0] load_req_valid;
  logic           [MAX_ENGINES-1:0] load_req_ready;
  fth_load_req_t  [MAX_ENGINES-1:0] load_req;
  logic           [MAX_ENGINES-1:0] load_valid;
  fth_llr_beat_t  [MAX_ENGINES-1:0] load_data;
  logic           [MAX_ENGINES-1:0] load_last;
  logic           [MAX_ENGINES-1:0] load_err;

  // Counters and log
  logic           [  CNT_INC_W-1:0] cnt_drop_inc;
  logic           [  CNT_INC_W-1:0] cnt_err_inc;
  logic           [  CNT_INC_W-1:0] ecc_corr_inc;
  logic           [  CNT_INC_W-1:0] ecc_uncorr_inc;
  logic                             log_valid;
  logic                             log_ready;
  fth_log_word_t                    log_word;

  // Probes of the load read allocation
  logic           [  SUB_BANKS-1:0] wr_next;  // bank 0
  int                               load_turn;

  // Backdoor bit flips, served by the testbench top
  int                               door_bank;
  int                               door_addr;
  int                               door_bit;
  logic                             door_toggle;
  int                               stage_word;
  int                               stage_bit;
  logic                             stage_toggle;

endinterface
