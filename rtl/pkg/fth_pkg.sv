// Shared limits, formats and unit interfaces of the Fathom-SCL codec.
package fth_pkg;

`ifdef FTH_PROOF_SIZE
  // PROOF SIZE
  // The formal build decodes codes of N = 16 at list size 4. A 24-bit CRC
  // does not fit in 16 bits, so this size uses CRC6 with a 6-bit RNTI mask.
  localparam int unsigned LIST_SIZE = 4;
  localparam int unsigned PATH_W = 2;
  localparam int unsigned DEC_LOG_N_MAX = 4;
  localparam int unsigned DEC_N_MAX = 16;
  localparam int unsigned DCI_A_MIN = 1;
  localparam int unsigned DCI_A_MAX = 10;
  localparam int unsigned DCI_CRC_LEN = 6;
  localparam int unsigned DCI_K_MAX = 16;
  localparam int unsigned DCI_MASK_LEN = 6;
`endif

  // LIST DECODER LIMITS
`ifndef FTH_PROOF_SIZE
  localparam int unsigned LIST_SIZE = 8;
  localparam int unsigned PATH_W = 3;
`endif
  localparam int unsigned MAX_ENGINES = 4;  // engines of the register map
  localparam int unsigned ENGINE_W = 2;
  localparam int unsigned NUM_FRAMES = 2;
  localparam int unsigned FRAME_W = 1;
`ifndef FTH_PROOF_SIZE
  localparam int unsigned DEC_LOG_N_MAX = 9;
  localparam int unsigned DEC_N_MAX = 512;
`endif
  localparam int unsigned LOG_N_W = 4;
  localparam int unsigned REP_MAX = 32;
  localparam int unsigned R1_MAX = 32;
  localparam int unsigned SPC_MAX = 32;
  localparam int unsigned NODE_MAX = 32;

  // DCI LIMITS
`ifndef FTH_PROOF_SIZE
  localparam int unsigned DCI_A_MIN = 12;
  localparam int unsigned DCI_A_MAX = 140;
  localparam int unsigned DCI_CRC_LEN = 24;
  localparam int unsigned DCI_K_MAX = 164;
  localparam int unsigned DCI_MASK_LEN = 16;
`endif
  localparam int unsigned A_W = 8;
  localparam int unsigned K_W = 8;
  localparam int unsigned E_W = 11;
  localparam int unsigned E_PER_CCE = 108;
  localparam int unsigned NUM_AL = 5;
  localparam int unsigned AL_W = 3;

  // SEARCH LIMITS
`ifdef FTH_SRCH_PROOF_SIZE
  // The search-side proofs take batches of up to two table beats
  // (16 candidates) and at most 2 hypotheses. Index widths stay as shipped, so records, summaries
  // and log entries keep their formats.
  localparam int unsigned MAX_CANDS = 16;
  localparam int unsigned MAX_HYPS = 2;
`elsif FTH_SRCH_PROOF_BEAT
  // The whole-batch checks take one table beat (8 candidates).
  localparam int unsigned MAX_CANDS = 8;
  localparam int unsigned MAX_HYPS = 2;
`else
  localparam int unsigned MAX_CANDS = 64;
  localparam int unsigned MAX_HYPS = 64;
`endif
  localparam int unsigned CAND_W = 6;
  localparam int unsigned HYP_W = 6;
  localparam int unsigned HYP_CNT_W = 7;
  localparam int unsigned MAX_SIZES = 4;
  localparam int unsigned SIZE_W = 2;
  localparam int unsigned MAX_RNTIS = 8;
  localparam int unsigned RNTI_IDX_W = 3;
  localparam int unsigned RNTI_W = 16;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned SLOT_W = 1;
  localparam int unsigned BATCH_SEQ_W = 16;

  // PROGRAM STORE
  localparam int unsigned NUM_PROG_SLOTS = 16;
  localparam int unsigned PROG_SLOT_W = 4;
  localparam int unsigned PROG_ENTRY_W = 32;
  localparam int unsigned PROG_WORD_ENTRIES = 4;
  localparam int unsigned PROG_WORD_W = PROG_ENTRY_W * PROG_WORD_ENTRIES;

  // ENCODER LIMITS
  localparam int unsigned ENC_LOG_N_MAX = 10;
  localparam int unsigned ENC_N_MAX = 1024;
  localparam int unsigned ENC_E_MAX = 8192;
  localparam int unsigned ENC_A_W = 10;
  localparam int unsigned ENC_E_W = 14;

  // FIXED POINT
  localparam int unsigned CH_LLR_W = 6;
  localparam int unsigned LLR_W = 8;
  localparam int signed LLR_MAX = 127;
  localparam int unsigned PM_W = 12;
  localparam int unsigned PM_MAX = 4095;

  // EXTERNAL PORTS
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned LLR_LANES = 16;
  localparam int unsigned LLR_DATA_W = LLR_LANES * 8;
  localparam int unsigned LLR_USER_W = CAND_W + BATCH_SEQ_W;
  localparam int unsigned CB_DATA_W = 64;
  localparam int unsigned CB_TAG_W = 8;
  localparam int unsigned CB_USER_W = CB_TAG_W + 7 + 1;

  // AGGREGATION LEVEL (code is log2 of the level)
  typedef enum logic [AL_W-1:0] {
    AL_1  = 3'd0,
    AL_2  = 3'd1,
    AL_4  = 3'd2,
    AL_8  = 3'd3,
    AL_16 = 3'd4
  } fth_al_e;

  // RATE MATCHING MODE
  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } fth_rm_mode_e;

  // HYPOTHESIS OUTCOME (result record)
  typedef enum logic [3:0] {
    HYP_DETECTED     = 4'd0,
    HYP_CRC_FAIL     = 4'd1,
    HYP_EARLY_STOP   = 4'd2,
    HYP_THRESHOLD    = 4'd3,
    HYP_SKIPPED      = 4'd4,
    HYP_ABORTED      = 4'd5,
    HYP_LLR_ERROR    = 4'd6,
    HYP_MEM_ERROR    = 4'd7,
    HYP_ENGINE_ERROR = 4'd8,
    HYP_PROG_ERROR   = 4'd9
  } fth_hyp_code_e;

  // JOB STATUS CODE (status entry)
  typedef enum logic [3:0] {
    JOB_OK         = 4'd0,
    JOB_HYP_ERRORS = 4'd1,
    JOB_ILLEGAL    = 4'd2,
    JOB_AXI_ERROR  = 4'd3,
    JOB_ABORTED    = 4'd4,
    JOB_DEADLINE   = 4'd5,
    JOB_MEM_ERROR  = 4'd6
  } fth_job_code_e;

  typedef enum logic {
    JOB_SEARCH = 1'b0,
    JOB_ENCODE = 1'b1
  } fth_job_type_e;

  // PROGRAM ENTRY OPCODES
  typedef enum logic [3:0] {
    OP_F       = 4'h0,
    OP_G       = 4'h1,
    OP_GC      = 4'h2,
    OP_C       = 4'h3,
    OP_R0      = 4'h4,
    OP_REP     = 4'h5,
    OP_R1      = 4'h6,
    OP_SPC     = 4'h7,
    OP_HEADER  = 4'hb,
    OP_CRC_PAY = 4'hc,
    OP_CRC_CHK = 4'hd,
    OP_END     = 4'hf
  } fth_op_e;

  // One 32-bit program entry. Instructions use the node fields; CRC
  // entries reuse the low 24 bits for a generator column or a CRC bit index.
  typedef struct packed {
    fth_op_e    op;         // [31:28]
    logic [3:0] stage;      // [27:24] node stage, size 2^stage
    logic       is_right;   // [23] node is the right child of its parent
    logic [7:0] info_base;  // [22:15] information bits before this node
    logic [5:0] leaf;       // [14:9] leaf ordinal, bit-memory word
    logic [8:0] u_base;     // [8:0] first u index of the node
  } fth_instr_t;

  typedef struct packed {
    fth_op_e     op;     // OP_CRC_PAY, OP_CRC_CHK or OP_HEADER
    logic [3:0]  rsvd;
    logic [23:0] value;  // column, CRC bit index or initial syndrome
  } fth_crc_entry_t;

  // DISPATCH (fth_srch to fth_pe)
  typedef struct packed {
    logic [SLOT_W-1:0]           slot;
    logic [HYP_W-1:0]            hyp;
    logic [BANK_W-1:0]           bank;
    logic [CAND_W-1:0]           cand;
    fth_al_e                     al;
    logic [LOG_N_W-1:0]          n_log;
    logic [E_W-1:0]              e;
    fth_rm_mode_e                mode;
    logic [PROG_SLOT_W-1:0]      prog;
    logic [A_W-1:0]              a;
    logic [K_W-1:0]              k;
    logic [MAX_RNTIS-1:0]        rnti_en;
    logic [MAX_RNTIS*RNTI_W-1:0] rnti;
    logic [PM_W-1:0]             threshold;
  } fth_dispatch_t;

  // RESULT (fth_pe to fth_srch)
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [HYP_W-1:0]      hyp;
    fth_hyp_code_e         code;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic [PM_W-1:0]       metric;
    logic [K_W-1:0]        k;
    logic [DCI_K_MAX-1:0]  bits;      // decided c' bits, decode order, c'_0 in bit 0
    logic                  err_corr;  // a single error was corrected
    logic                  requeue;   // not decoded, back to the ready queue, no record
  } fth_result_t;

  // FRAME STATE (fth_pe to fth_ras), meaningful while the frame is busy
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [HYP_W-1:0]   hyp;
    logic [LOG_N_W-1:0] n_log;
  } fth_frame_info_t;

  // Uncorrectable error kinds of an engine
  typedef enum logic [1:0] {
    PE_ERR_STAGE = 2'd0,  // channel and stage LLR memories
    PE_ERR_BITS  = 2'd1,  // bit memory
    PE_ERR_CRC   = 2'd2   // CRC state buffer
  } fth_pe_err_e;
  localparam int unsigned PE_ERR_KINDS = 3;

  // LLR LOAD REQUEST (fth_pe to fth_llr)
  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [CAND_W-1:0]  cand;
    logic [LOG_N_W-1:0] n_log;
    logic [E_W-1:0]     e;
    logic [K_W-1:0]     k;
    fth_rm_mode_e       mode;
  } fth_load_req_t;

  // Load beat: 16 natural-order LLRs of 8 bits, LLR i of the beat in lane i.
  typedef logic [LLR_LANES-1:0][LLR_W-1:0] fth_llr_beat_t;

  // Program request (fth_pe to fth_frz)
  typedef struct packed {
    logic [FRAME_W-1:0]     frame;
    logic [PROG_SLOT_W-1:0] prog;
  } fth_prog_req_t;

  // COMPILE REQUEST (fth_srch to fth_frz)
  typedef struct packed {
    logic [LOG_N_W-1:0] n_log;
    logic [E_W-1:0]     e;
    logic [K_W-1:0]     k;
    fth_rm_mode_e       mode;
  } fth_compile_req_t;

  // SATURATION HELPERS
  localparam logic signed [LLR_W+1:0] SAT_LLR_HI = (LLR_W + 2)'(LLR_MAX);
  localparam logic signed [LLR_W+1:0] SAT_LLR_LO = -(LLR_W + 2)'(LLR_MAX);
  localparam logic [PM_W+7:0] SAT_PM_HI = (PM_W + 8)'(PM_MAX);

  function automatic logic signed [LLR_W-1:0] sat_llr(input logic signed [LLR_W+1:0] value);
    if (value > SAT_LLR_HI) begin
      return SAT_LLR_HI[LLR_W-1:0];
    end else if (value < SAT_LLR_LO) begin
      return SAT_LLR_LO[LLR_W-1:0];
    end
    return value[LLR_W-1:0];
  endfunction

  function automatic logic [PM_W-1:0] sat_pm(input logic [PM_W+7:0] value);
    return (value > SAT_PM_HI) ? SAT_PM_HI[PM_W-1:0] : value[PM_W-1:0];
  endfunction

  // ROUND ROBIN
  // Index k places after start, wrapping at count. Callers keep start below
  // count and k at most count, so one compare-subtract stands in for a modulo.
  function automatic int unsigned index_after(input int unsigned start, input int unsigned k,
                                              input int unsigned count);
    int unsigned index;
    index = start + k;
    if (index >= count) index = index - count;
    return index;
  endfunction

endpackage
