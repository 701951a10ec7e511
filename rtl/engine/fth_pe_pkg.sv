// Internal sizes and beat formats of the fth_pe engine.
package fth_pe_pkg;

  import fth_pkg::*;

  // TREE SIZES
  localparam int unsigned CHUNK = 8;  // LLRs per PE group and beat
  localparam int unsigned CHUNK_W = CHUNK * LLR_W;
  localparam int unsigned NUM_STAGES = DEC_LOG_N_MAX;  // stored stages 0 to 8
  localparam int unsigned STAGE_W = LOG_N_W;
  localparam int unsigned FLOP_STAGES = (NUM_STAGES < 7) ? NUM_STAGES : 7;  // flops up to stage 6
  localparam int unsigned WIDE_STAGE_LO = FLOP_STAGES;
  localparam int unsigned NUM_WIDE = NUM_STAGES - FLOP_STAGES;  // stages 7 and 8 in macros
  localparam int unsigned CH_CHUNKS = DEC_N_MAX / CHUNK;
  localparam int unsigned CH_CHUNK_W = $clog2(CH_CHUNKS);
  localparam int unsigned BEAT_W = 6;  // beat count of an op, up to 32

  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned POS_W = $clog2(NODE_MAX);
  localparam int unsigned PEN_W = 16;
  localparam int unsigned CNT_W = $clog2(LIST_SIZE + 1);
  localparam int unsigned WORD_LLRS = 2 * CHUNK;  // one macro word holds a chunk pair
  localparam int unsigned WORD_W = WORD_LLRS * LLR_W;

  // BIT MEMORY
  localparam int unsigned LEAF_BITS_W = NODE_MAX;
  localparam int unsigned INFO_CNT_W = $clog2(NODE_MAX + 1);
  // Leaf words per frame, split over two banks. A leaf with splits decides at
  // least one bit, so a code below N = 64 needs no more than N words.
  localparam int unsigned BIT_WORDS = (DEC_N_MAX < 64) ? DEC_N_MAX : 64;
  localparam int unsigned BIT_WORD_W = $clog2(BIT_WORDS);
  localparam int unsigned BIT_DATA_W = LIST_SIZE * (LEAF_BITS_W + PATH_W) + INFO_CNT_W + K_W;

  typedef logic [CHUNK-1:0][LLR_W-1:0] chunk_t;
  typedef logic [LIST_SIZE-1:0][PATH_W-1:0] path_map_t;
  typedef logic [LIST_SIZE-1:0][CHUNK-1:0] chunk_bits_t;

  // SOURCE AND DESTINATION OF A BEAT
  typedef enum logic [1:0] {
    MEM_FLOP    = 2'd0,
    MEM_WIDE    = 2'd1,
    MEM_CHANNEL = 2'd2
  } mem_kind_e;

  // Leaf fed by the F or G of a beat
  typedef enum logic [1:0] {
    FEED_NONE = 2'd0,
    FEED_R0   = 2'd1,
    FEED_LEAF = 2'd2
  } feed_e;

  // ONE BEAT OF AN F, G OR GC
  typedef struct packed {
    logic [FRAME_W-1:0]   frame;
    fth_op_e              op;
    logic [STAGE_W-1:0]   stage;    // source stage
    logic [BEAT_W-1:0]    chunk;    // child chunk written by the beat
    logic                 first;
    logic                 last;
    logic                 pair_hi;  // second chunk of a macro word
    mem_kind_e            src;
    mem_kind_e            dst;
    logic [LIST_SIZE-1:0] live;
    path_map_t            rslot;    // source slot of each path
    path_map_t            wslot;    // destination slot of each path
    feed_e                feed;
  } beat_t;

  // LEAF STATISTICS OF ONE PATH
  typedef struct packed {
    logic [PEN_W-1:0]                pen0;    // sum of |a| over negative a
    logic [PEN_W-1:0]                pen1;    // sum of |a| over the others
    logic [LIST_SIZE-1:0][MAG_W-1:0] mag;     // |a[q_t]|
    logic [LIST_SIZE-1:0][POS_W-1:0] pos;     // q_t
    logic [NODE_MAX-1:0]             hard;
    logic                            parity;
  } leaf_stat_t;

  typedef leaf_stat_t [LIST_SIZE-1:0] leaf_stats_t;

  // Chunks of a slot at a stage, at least one.
  function automatic int unsigned stage_chunks(input int unsigned stage);
    return (stage >= 3) ? (1 << (stage - 3)) : 1;
  endfunction

  // LLRs held in one chunk word of a stage.
  function automatic int unsigned chunk_llrs(input int unsigned stage);
    return (stage >= 3) ? CHUNK : (1 << stage);
  endfunction

  // The older of two requesting frames, or the other one when it alone asks.
  function automatic logic [FRAME_W-1:0] older_pick(input logic [NUM_FRAMES-1:0] want,
                                                    input logic [FRAME_W-1:0] older);
    return want[older] ? older : ~older;
  endfunction

endpackage
