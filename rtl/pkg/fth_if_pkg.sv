// Ring, job, status, error log and memory request types of the top-level units.
package fth_if_pkg;
  import fth_pkg::*;

  // RINGS
  localparam int unsigned RING_IDX_W = 8;
  localparam int unsigned RING_SIZE_W = 4;
  localparam int unsigned RING_LOG_MAX = 8;
  localparam int unsigned LINE_W = AXI_ADDR_W - 4;  // address in 16-byte units

  typedef struct packed {
    logic [LINE_W-1:0]      base;   // address bits 39:4
    logic [RING_SIZE_W-1:0] size;   // log2 of entries
    logic [RING_IDX_W-1:0]  prod;
    logic [RING_IDX_W-1:0]  cons;
    logic                   phase;  // status rings, phase of the current lap
  } fth_ring_t;

  // SIZE values above 8 act as 8, and 0 gives a ring of one entry.
  function automatic logic [RING_IDX_W-1:0] ring_mask(input logic [RING_SIZE_W-1:0] size);
    logic [RING_SIZE_W-1:0] log_size;
    log_size = (size > RING_SIZE_W'(RING_LOG_MAX)) ? RING_SIZE_W'(RING_LOG_MAX) : size;
    return RING_IDX_W'((9'd1 << log_size) - 9'd1);
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_SIZE_W-1:0] size);
    return (index + RING_IDX_W'(1)) & ring_mask(size);
  endfunction

  // Entries between consumer and producer.
  function automatic logic [RING_IDX_W-1:0] ring_fill(input logic [RING_IDX_W-1:0] prod,
                                                      input logic [RING_IDX_W-1:0] cons,
                                                      input logic [RING_SIZE_W-1:0] size);
    return (prod - cons) & ring_mask(size);
  endfunction

  function automatic logic ring_full(input logic [RING_IDX_W-1:0] prod,
                                     input logic [RING_IDX_W-1:0] cons,
                                     input logic [RING_SIZE_W-1:0] size);
    return ring_next(prod, size) == (cons & ring_mask(size));
  endfunction

  // AXI CONSTANTS
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;
  localparam int unsigned NUM_AXI_IDS = 8;
  localparam int unsigned PAGE_BEATS = 256;  // 4 KB of 16-byte beats

  // Beats from a 16-byte line (address bits 11:4) to the end of its 4 KB page.
  function automatic logic [8:0] page_beats(input logic [7:0] line);
    return 9'(PAGE_BEATS) - {1'b0, line};
  endfunction

  // Worst of two responses, with EXOKAY taken as SLVERR.
  function automatic logic [1:0] resp_merge(input logic [1:0] first, input logic [1:0] second);
    if (first == AXI_DECERR || second == AXI_DECERR) return AXI_DECERR;
    if (first != AXI_OKAY || second != AXI_OKAY) return AXI_SLVERR;
    return AXI_OKAY;
  endfunction

  // READ REQUESTS (fetchers to the read engine)
  localparam int unsigned RD_BEATS_MAX = 8;
  localparam int unsigned RD_LEN_W = 3;  // beats minus one
  localparam int unsigned RD_BEAT_W = 4;  // beat counts 0 to 8
  localparam int unsigned RD_DEST_W = 6;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [RD_LEN_W-1:0]   len;
    logic [RD_DEST_W-1:0]  dest;  // returned with every beat and the done
  } fth_rd_req_t;

  typedef struct packed {
    logic [RD_DEST_W-1:0]  dest;
    logic [RD_LEN_W-1:0]   beat;  // beat within the burst
    logic [AXI_DATA_W-1:0] data;
    logic                  err;
  } fth_rd_beat_t;

  typedef struct packed {
    logic [RD_DEST_W-1:0] dest;
    logic                 err;   // some beat of the burst had an error response
  } fth_rd_done_t;

  // JOB REFERENCE (tag of a result write and of its error log entry)
  typedef struct packed {
    logic [BATCH_SEQ_W-1:0] seq;
    logic [SLOT_W-1:0]      slot;
    logic [HYP_W-1:0]       hyp;
  } fth_job_ref_t;

  // WRITE REQUESTS
  localparam int unsigned WR_LEN_W = 5;  // beats minus one, up to 32 beats

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [WR_LEN_W-1:0]   len;
    fth_job_ref_t          job;
  } fth_wr_req_t;

  typedef struct packed {
    fth_job_ref_t job;
    logic [1:0]   resp;  // OKAY, SLVERR or DECERR over every burst
  } fth_wr_done_t;

  // SEARCH BATCH DESCRIPTOR
  localparam int unsigned CAND_COUNT_W = CAND_W + 1;
  localparam int unsigned CAND_ENTRY_W = 16;
  localparam int unsigned CANDS_PER_BEAT = AXI_DATA_W / CAND_ENTRY_W;
  localparam int unsigned SRCH_DESC_BEATS = 4;

  typedef struct packed {
    logic [CAND_COUNT_W-1:0]             cand_count;
    logic                                cand_et;
    logic [MAX_SIZES-1:0]                size_valid;
    logic [MAX_RNTIS-1:0]                rnti_valid;
    logic [31:0]                         deadline;
    logic [MAX_SIZES-1:0][A_W-1:0]       a;
    logic [MAX_SIZES-1:0][MAX_RNTIS-1:0] rnti_mask;
    logic [MAX_RNTIS-1:0][RNTI_W-1:0]    rnti;
    logic [AXI_ADDR_W-1:0]               cand_addr;
    logic [AXI_ADDR_W-1:0]               result_addr;
  } fth_srch_desc_t;

  localparam int unsigned SRCH_DESC_W = $bits(fth_srch_desc_t);

  typedef struct packed {
    fth_srch_desc_t         desc;
    logic [RING_IDX_W-1:0]  ring_idx;
    logic [BATCH_SEQ_W-1:0] seq;
    logic                   axi_err;     // descriptor or candidate table read failed
    logic [RD_BEAT_W-1:0]   cand_beats;  // candidate beats that follow
  } fth_srch_job_t;

  typedef struct packed {
    logic [CANDS_PER_BEAT-1:0][CAND_ENTRY_W-1:0] entry;
    logic                                        last;
    logic                                        mem_err;  // uncorrectable landing buffer error
  } fth_cand_beat_t;

  function automatic fth_srch_desc_t srch_desc_merge(
      input fth_srch_desc_t desc, input logic [1:0] beat, input logic [AXI_DATA_W-1:0] data);
    fth_srch_desc_t merged;
    logic           unused_reserved;
    merged          = desc;
    unused_reserved = ^{data[15:12], data[31:24], data[63:40], data[127:104]};
    unique case (beat)
      2'd0: begin
        merged.cand_count = data[6:0];
        merged.cand_et    = data[7];
        merged.size_valid = data[11:8];
        merged.rnti_valid = data[23:16];
        merged.deadline   = data[63:32];
        merged.a          = data[95:64];
        merged.rnti_mask  = data[127:96];
      end
      2'd1: merged.rnti = data;
      2'd2: begin
        merged.cand_addr   = data[39:0];
        merged.result_addr = data[103:64];
      end
      default: ;
    endcase
    return merged;
  endfunction

  // A table that cannot be read as given (count out of range, unaligned) is
  // skipped, and validation rejects the batch.
  function automatic logic [RD_BEAT_W-1:0] srch_cand_beats(
      input logic [CAND_COUNT_W-1:0] cand_count, input logic [3:0] addr_low);
    if (cand_count == '0 || cand_count > CAND_COUNT_W'(MAX_CANDS)) return '0;
    if (addr_low != 4'd0) return '0;
    return RD_BEAT_W'((cand_count + CAND_COUNT_W'(CANDS_PER_BEAT - 1)) >> 3);
  endfunction

  // ENCODE DESCRIPTOR
  localparam int unsigned ENC_DESC_BEATS = 2;

  typedef struct packed {
    logic [ENC_A_W-1:0]    a;
    logic [CB_TAG_W-1:0]   tag;
    logic [ENC_E_W-1:0]    e;
    logic [AXI_ADDR_W-1:0] payload_addr;
  } fth_enc_desc_t;

  localparam int unsigned ENC_DESC_W = $bits(fth_enc_desc_t);

  typedef struct packed {
    fth_enc_desc_t         desc;
    logic [RING_IDX_W-1:0] ring_idx;
    logic                  axi_err;    // descriptor or payload read failed
    logic [RD_BEAT_W-1:0]  pay_beats;  // payload beats that follow
  } fth_enc_job_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic                  mem_err;
  } fth_pay_beat_t;

  function automatic fth_enc_desc_t enc_desc_merge(
      input fth_enc_desc_t desc, input logic [1:0] beat, input logic [AXI_DATA_W-1:0] data);
    fth_enc_desc_t merged;
    logic          unused_reserved;
    merged          = desc;
    unused_reserved = ^{data[15:10], data[31:24], data[63:46], data[127:104]};
    if (beat == 2'd0) begin
      merged.a            = data[9:0];
      merged.tag          = data[23:16];
      merged.e            = data[45:32];
      merged.payload_addr = data[103:64];
    end
    return merged;
  endfunction

  function automatic logic [RD_BEAT_W-1:0] enc_pay_beats(input logic [ENC_A_W-1:0] a);
    return RD_BEAT_W'((11'(a) + 11'd127) >> 7);
  endfunction

  // ENCODE MASKS (fth_enc to fth_frz)
  localparam int unsigned ENC_K_W = 10;
  localparam int unsigned CW_BEAT_W = 64;  // mask and codeword beats, u or d positions 64c to 64c + 63

  typedef struct packed {
    logic [ENC_K_W-1:0] k;  // A plus the CRC length
    logic [ENC_E_W-1:0] e;
  } fth_emask_req_t;

  typedef struct packed {
    logic [LOG_N_W-1:0]   n_log;
    fth_rm_mode_e         mode;
    logic [CW_BEAT_W-1:0] info;   // positions that carry CRC-attached payload bits
    logic [CW_BEAT_W-1:0] pc;     // parity-check positions
    logic                 last;
    logic                 err;    // mask not built, the job fails
  } fth_emask_beat_t;

  // ENCODED FRAMES (fth_enc to fth_rm)
  typedef struct packed {
    logic [RING_IDX_W-1:0] ring_idx;
    logic [CB_TAG_W-1:0]   tag;
    logic [ENC_E_W-1:0]    e;
    logic [LOG_N_W-1:0]    n_log;
    fth_rm_mode_e          mode;
    fth_job_code_e         code;          // JOB_OK when codeword beats follow
    logic [31:0]           accept_cycle;  // cycle counter when fth_enc took the job
    logic [31:0]           ready_cycle;   // cycle the outcome of a failed job was settled
  } fth_enc_frame_t;

  typedef struct packed {
    logic [CW_BEAT_W-1:0] data;  // d bits in natural order, d_64c in bit 0
    logic                 last;
  } fth_cw_beat_t;

  // STATUS ENTRY (memory layout, bit 0 first)
  typedef struct packed {
    logic [31:0]           rsvd_3;
    logic [31:0]           cycles;
    logic [15:0]           rsvd_2;
    logic [15:0]           seq_tag;     // batch sequence number or encode TAG
    logic                  rsvd_1;
    logic [HYP_CNT_W-1:0]  hyp_errors;
    logic                  rsvd_0;
    logic [HYP_CNT_W-1:0]  detections;
    logic [1:0]            rsvd;
    fth_job_code_e         code;
    fth_job_type_e         job_type;
    logic                  phase;
    logic [RING_IDX_W-1:0] ring_idx;
  } fth_status_t;

  // ERROR LOG
  typedef enum logic [3:0] {
    LOG_NONE   = 4'd0,
    LOG_ECC    = 4'd1,
    LOG_WDOG   = 4'd2,
    LOG_AXI    = 4'd3,
    LOG_LLR    = 4'd4,
    LOG_STATUS = 4'd5
  } fth_log_kind_e;

  typedef struct packed {
    logic [BATCH_SEQ_W-1:0] seq;
    logic [2:0]             rsvd;
    logic [SLOT_W-1:0]      slot;
    logic [HYP_W-1:0]       hyp;
    logic [ENGINE_W-1:0]    engine;
    fth_log_kind_e          kind;
  } fth_log_word_t;

  // ERRLOG_DATA0 in the low word, then the status of a failed status write
  typedef struct packed {
    fth_status_t   status;
    fth_log_word_t word;
  } fth_log_entry_t;

  // ERROR COUNTERS
  typedef enum logic [3:0] {
    CNT_ECC_CORR   = 4'd0,
    CNT_ECC_UNCORR = 4'd1,
    CNT_AXI_ERR    = 4'd2,
    CNT_WDOG       = 4'd3,
    CNT_LLR_DROP   = 4'd4,
    CNT_LLR_ERR    = 4'd5,
    CNT_RESTART    = 4'd6,
    CNT_LOG_DROP   = 4'd7,
    CNT_UNC_LLR    = 4'd8,   // LLR banks and staging accumulator
    CNT_UNC_STAGE  = 4'd9,   // engine channel and stage LLR memories
    CNT_UNC_BITS   = 4'd10,  // engine bit memories
    CNT_UNC_CRC    = 4'd11,  // engine CRC state buffers
    CNT_UNC_PROG   = 4'd12,  // program store and compiler buffers
    CNT_UNC_DMA    = 4'd13,  // DMA landing buffers
    CNT_UNC_ENC    = 4'd14,  // encoder and rate-matcher buffers
    CNT_UNC_LOG    = 4'd15   // error log RAM
  } fth_cnt_e;

  localparam int unsigned NUM_CNT = 16;
  localparam int unsigned CNT_W = 32;
  // Events per cycle for one counter. CNT_ECC_UNCORR can see 21 in one cycle
  // (three engine kinds on each of four engines among them), so 5 bits.
  localparam int unsigned CNT_INC_W = 5;

endpackage
