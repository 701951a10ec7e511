// Types and rate-recovery tables of the LLR ingest and load unit.
package fth_llr_pkg;
  import fth_pkg::*;
  import fth_tables_pkg::*;

  // BANK GEOMETRY
  localparam int unsigned CAND_WORDS = DEC_N_MAX / LLR_LANES;
  localparam int unsigned WORD_W = $clog2(CAND_WORDS);
  localparam int unsigned BANK_WORDS = MAX_CANDS * CAND_WORDS;
  localparam int unsigned BANK_ADDR_W = CAND_W + WORD_W;
  localparam int unsigned SUB_BANKS = 8;  // bank word w sits in sub-bank w mod 8
  localparam int unsigned SUB_W = 3;
  localparam int unsigned SUB_WORDS = BANK_WORDS / SUB_BANKS;
  localparam int unsigned SUB_ADDR_W = BANK_ADDR_W - SUB_W;
  localparam int unsigned LANE_W = $clog2(LLR_LANES);
  localparam int unsigned CAND_CNT_W = CAND_W + 1;
  localparam int unsigned BEAT_CNT_W = 7;  // 108 beats at AL 16
  localparam int unsigned POS_W = DEC_LOG_N_MAX;

  // SUB-BLOCKS
  localparam int unsigned SUBBLOCKS = 32;
  localparam int unsigned SUBBLOCK_W = 5;
  localparam int unsigned SUBBLOCK_LOG = 5;

  typedef logic [SUBBLOCK_W-1:0] fth_perm_t[SUBBLOCKS];

  function automatic fth_perm_t invert_perm();
    fth_perm_t inverse;
    for (int k = 0; k < SUBBLOCKS; k++) inverse[SUBBLOCK_PERM[k]] = SUBBLOCK_W'(k);
    return inverse;
  endfunction

  // Interleaved sub-block that holds natural sub-block s
  localparam fth_perm_t SUBBLOCK_INV = invert_perm();

  // STREAM BEAT
  typedef logic [LLR_LANES-1:0][LLR_W-1:0] fth_llr_word_t;

  typedef struct packed {
    logic [LLR_USER_W-1:0] user;
    logic                  last;
    logic [LLR_LANES-1:0]  keep;
    fth_llr_word_t         data;
  } fth_llr_in_t;

  // SEARCH INTERFACE
  typedef enum logic [1:0] {
    CAND_OK        = 2'd0,
    CAND_LLR_ERROR = 2'd1,
    CAND_MEM_ERROR = 2'd2
  } fth_cand_status_e;

  typedef struct packed {
    logic [BATCH_SEQ_W-1:0]         seq;
    logic                           bound;       // 0 when the batch failed before a bank
    logic [BANK_W-1:0]              bank;
    logic [SLOT_W-1:0]              slot;
    logic [CAND_CNT_W-1:0]          cand_count;
    logic [MAX_CANDS-1:0][AL_W-1:0] al;          // fth_al_e of each candidate
  } fth_llr_batch_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [SLOT_W-1:0] slot;
    logic [CAND_W-1:0] cand;
    fth_cand_status_e  status;
  } fth_llr_cand_t;

  // STAGING COMMANDS
  typedef struct packed {
    logic              first;     // beat 0 of a candidate
    logic              rmw;       // add to the staged word
    logic              complete;  // no later beat adds to the word, so the sum goes to the bank
    logic [BANK_W-1:0] bank;
    logic [CAND_W-1:0] cand;
    logic [WORD_W-1:0] word;
    fth_llr_word_t     data;
  } fth_stage_wr_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [SLOT_W-1:0] slot;
    logic [CAND_W-1:0] cand;
    logic              bad;   // malformed candidate, event only
  } fth_stage_hand_t;

  // AGGREGATION LEVEL TABLES
  function automatic logic [E_W-1:0] al_e(input logic [AL_W-1:0] al);
    return E_W'(E_PER_CCE) << al;
  endfunction

  // Every legal DCI K gives n2 = 9, so the mother code follows from E alone.
  function automatic logic [LOG_N_W-1:0] al_n_log(input logic [AL_W-1:0] al);
    unique case (al)
      AL_1: return LOG_N_W'(7);
      AL_2: return LOG_N_W'(8);
      default: return LOG_N_W'(DEC_LOG_N_MAX);
    endcase
  endfunction

  function automatic logic [BEAT_CNT_W-1:0] al_beats(input logic [AL_W-1:0] al);
    return BEAT_CNT_W'((al_e(al) + E_W'(LLR_LANES - 1)) >> LANE_W);
  endfunction

  function automatic logic [LLR_LANES-1:0] al_last_keep(input logic [AL_W-1:0] al);
    logic [LANE_W-1:0] rest;
    rest = al_e(al) [LANE_W-1:0];
    if (rest == '0) return '1;
    return LLR_LANES'((17'd1 << rest) - 17'd1);
  endfunction

  // Longest load, request to last beat
  localparam int unsigned LOAD_BOUND = 61;  // cycles, both ends counted

  // LOAD CHUNKS
  // A load walks the 32 natural sub-blocks in order. Sub-block s of a code
  // of size N is N/32 LLRs, all in one bank word or all filled.
  typedef enum logic [1:0] {
    CHUNK_READ = 2'd0,
    CHUNK_ZERO = 2'd1,
    CHUNK_MAX  = 2'd2
  } fth_chunk_kind_e;

  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [CAND_W-1:0]  cand;
    logic [LOG_N_W-1:0] n_log;
    fth_rm_mode_e       mode;
    logic [POS_W-1:0]   bound;  // N - E when punctured, E when shortened
  } fth_load_ctx_t;

  typedef struct packed {
    fth_chunk_kind_e      kind;
    logic [WORD_W-1:0]    word;
    logic [LANE_W-1:0]    lane;
    logic [LANE_W-1:0]    place;
    logic [LLR_LANES-1:0] mask;
    logic                 beat_end;
    logic                 last;
  } fth_chunk_t;

  function automatic fth_load_ctx_t load_ctx(
      input logic [BANK_W-1:0] bank, input logic [CAND_W-1:0] cand, input logic [LOG_N_W-1:0] n_log,
      input logic [E_W-1:0] e, input fth_rm_mode_e mode);
    fth_load_ctx_t ctx;
    logic [E_W-1:0] size;
    size      = E_W'(1) << n_log;
    ctx.bank  = bank;
    ctx.cand  = cand;
    ctx.n_log = n_log;
    ctx.mode  = mode;
    unique case (mode)
      RM_PUNCTURE: ctx.bound = POS_W'(size - e);
      RM_SHORTEN: ctx.bound = POS_W'(e);
      default: ctx.bound = '0;
    endcase
    return ctx;
  endfunction

  function automatic fth_chunk_t chunk_info(input logic [LOG_N_W-1:0] n_log,
                                            input fth_rm_mode_e mode, input logic [POS_W-1:0] bound,
                                            input logic [SUBBLOCK_W-1:0] s);
    fth_chunk_t               chunk;
    logic       [LOG_N_W-1:0] shift;
    logic       [  POS_W-1:0] start;
    logic       [  POS_W-1:0] pos;
    logic       [   LANE_W:0] span_end;

    shift = n_log - LOG_N_W'(SUBBLOCK_LOG);
    start = POS_W'(SUBBLOCK_INV[s]) << shift;
    pos = start;
    chunk.kind = CHUNK_READ;
    unique case (mode)
      RM_PUNCTURE: begin
        if (start < bound) chunk.kind = CHUNK_ZERO;
        pos = start - bound;
      end
      RM_SHORTEN: begin
        if (start >= bound) chunk.kind = CHUNK_MAX;
      end
      default: ;
    endcase

    chunk.word = pos[WORD_W+LANE_W-1:LANE_W];
    chunk.lane = pos[LANE_W-1:0];
    chunk.place = LANE_W'(POS_W'(s) << shift);
    chunk.mask = LLR_LANES'(((17'd1 << (17'd1 << shift)) - 17'd1) << chunk.place);
    span_end = (LANE_W + 1)'(chunk.place) + ((LANE_W + 1)'(1) << shift);
    chunk.beat_end = span_end[LANE_W];
    chunk.last = (s == SUBBLOCK_W'(SUBBLOCKS - 1));
    return chunk;
  endfunction

endpackage
