// Limits and interface types of the PBCH burst store and combiner.
package fth_pbch_pkg;
  import fth_pkg::*;
  import fth_if_pkg::*;

  // PBCH CODE
  localparam int unsigned PBCH_A = 32;
  localparam int unsigned PBCH_K = 56;
  localparam int unsigned PBCH_E = 864;

  // JOB LIMITS
  localparam int unsigned PBCH_HYPS = 16;
  localparam int unsigned PBCH_P_W = 4;  // timing hypothesis p, 0 to 15
  localparam int unsigned STORE_SLOTS = 4;
  localparam int unsigned STORE_SLOT_W = 2;
  localparam int unsigned STORE_WORDS = DEC_N_MAX / LLR_LANES;
  localparam int unsigned STORE_WORD_W = $clog2(STORE_WORDS);
  localparam int unsigned CELL_ID_W = 10;
  localparam int unsigned CELL_ID_MAX = 1007;
  localparam int unsigned LMAX_W = 2;
  localparam int unsigned DIST_W = 4;
  localparam int unsigned MASK_W = PBCH_A;  // scrambling mask, payload bit i in bit i
  localparam int unsigned OFFSETS = 4;  // scrambling offsets v
  localparam int unsigned PBCH_BANK_ADDR_W = CAND_W + STORE_WORD_W;

  // LMAX codes of the descriptor
  localparam logic [LMAX_W-1:0] LMAX_4 = 2'd0;
  localparam logic [LMAX_W-1:0] LMAX_8 = 2'd1;
  localparam logic [LMAX_W-1:0] LMAX_64 = 2'd2;
  localparam int unsigned LMAX_CODES = 3;

  // Error log kind of an uncorrectable store read
  localparam fth_log_kind_e LOG_STORE = fth_log_kind_e'(4'd6);

  // BURST OUTCOME (fth_llr to fth_pbch to fth_srch)
  typedef enum logic [1:0] {
    BURST_STORED    = 2'd0,
    BURST_LLR_ERROR = 2'd1,
    BURST_MEM_ERROR = 2'd2,
    BURST_CLOSED    = 2'd3
  } fth_burst_code_e;

  // JOB (fth_srch to fth_pbch)
  typedef struct packed {
    logic [SLOT_W-1:0]                  slot;       // batch slot
    logic [BANK_W-1:0]                  bank;
    logic [BATCH_SEQ_W-1:0]             seq;
    logic [CELL_ID_W-1:0]               cell_id;
    logic [LMAX_W-1:0]                  lmax;
    logic                               new_burst;
    logic [STORE_SLOT_W-1:0]            new_slot;
    logic [STORE_SLOTS-1:0]             old_mask;
    logic [STORE_SLOTS-1:0][DIST_W-1:0] distance;   // slot s in distance[s]
    logic [PBCH_HYPS-1:0]               hyp_mask;
  } fth_pbch_job_t;

  // STORE WRITE (fth_llr to fth_pbch)
  typedef struct packed {
    logic [STORE_SLOT_W-1:0] slot;
    logic [STORE_WORD_W-1:0] word;
    fth_llr_beat_t           data;  // stored position 16 word + k in lane k
  } fth_store_wr_t;

  // BANK WRITE (fth_pbch to fth_llr)
  typedef struct packed {
    logic [BANK_W-1:0]           bank;
    logic [PBCH_BANK_ADDR_W-1:0] word;  // 32 h + w
    fth_llr_beat_t               data;
  } fth_bank_wr_t;

endpackage
