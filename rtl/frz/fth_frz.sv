// Node compiler and shared program store of the decoder engines.
module fth_frz
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter string PROG_MACRO = "fakeram7_2048x39",
    parameter int unsigned SLOT_WORDS = 128,
    parameter int unsigned FIFO_DEPTH = 4,
    localparam int unsigned STREAMS = NUM_ENGINES * NUM_FRAMES
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // compile requests
    input  logic                                                i_cmp_valid,
    output logic                                                o_cmp_ready,
    input  fth_compile_req_t                                    i_cmp,
    input  logic             [  HYP_CNT_W-1:0]                  i_cmp_uses,
    output logic                                                o_cmp_done_valid,
    output logic             [PROG_SLOT_W-1:0]                  o_cmp_slot,
    output logic                                                o_cmp_err,
    // uses released without a stream
    input  logic                                                i_release_valid,
    input  logic             [PROG_SLOT_W-1:0]                  i_release_slot,
    input  logic             [  HYP_CNT_W-1:0]                  i_release_count,
    // program streams
    input  logic             [NUM_ENGINES-1:0]                  i_prog_req_valid,
    output logic             [NUM_ENGINES-1:0]                  o_prog_req_ready,
    input  fth_prog_req_t    [NUM_ENGINES-1:0]                  i_prog_req,
    output logic             [NUM_ENGINES-1:0]                  o_prog_valid,
    output logic             [NUM_ENGINES-1:0][    FRAME_W-1:0] o_prog_frame,
    output logic             [NUM_ENGINES-1:0][PROG_WORD_W-1:0] o_prog_data,
    output logic             [NUM_ENGINES-1:0]                  o_prog_err,
    input  logic             [NUM_ENGINES-1:0][ NUM_FRAMES-1:0] i_prog_ready,
    input  logic             [NUM_ENGINES-1:0]                  i_prog_cancel_valid,
    input  logic             [NUM_ENGINES-1:0][    FRAME_W-1:0] i_prog_cancel_frame,
    // encode masks
    input  logic                                                i_emask_req_valid,
    output logic                                                o_emask_req_ready,
    input  fth_emask_req_t                                      i_emask_req,
    output logic                                                o_emask_valid,
    input  logic                                                i_emask_ready,
    output fth_emask_beat_t                                     o_emask,
    // memory errors
    output logic                                                o_err_corr,
    output logic                                                o_err_uncorr
);

  localparam int unsigned WORD_IDX_W = $clog2(SLOT_WORDS);
  localparam int unsigned STORE_ADDR_W = PROG_SLOT_W + WORD_IDX_W;
  localparam int unsigned LENGTH_W = WORD_IDX_W + 1;
  localparam int unsigned N_MAX = ENC_N_MAX;
  localparam int unsigned BEATS = ENC_N_MAX / CW_BEAT_W;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned BEAT_LOG = $clog2(CW_BEAT_W);
  localparam int unsigned PC_W = 2;
  localparam int unsigned CALC_W = ENC_E_W + 4;
  // Two open batches can hold 64 uses each on one program.
  localparam int unsigned REF_W = HYP_CNT_W + 1;
  localparam int unsigned REF_MAX = (1 << REF_W) - 1;
  localparam int unsigned DELTA_W = REF_W + 2;

  // Key of a decode program. With repetition every E gives the same
  // program, so E is left out of the key and AL 8 and AL 16 share.
  typedef struct packed {
    logic [LOG_N_W-1:0] n_log;
    logic [K_W-1:0]     k;
    fth_rm_mode_e       mode;
    logic [E_W-1:0]     e;
  } key_t;

  typedef enum logic [2:0] {
    C_IDLE,
    C_LOOKUP,
    C_MASK,
    C_WALK,
    C_COPY
  } cmp_state_e;

  function automatic key_t make_key(input fth_compile_req_t request);
    key_t key;
    key.n_log = request.n_log;
    key.k     = request.k;
    key.mode  = request.mode;
    key.e     = (request.mode == RM_REPEAT) ? '0 : request.e;
    return key;
  endfunction

  function automatic logic [LOG_N_W-1:0] ceil_log2(input logic [ENC_E_W-1:0] value);
    logic [ENC_E_W-1:0] below;
    logic [LOG_N_W-1:0] result;
    below  = value - ENC_E_W'(1);
    result = '0;
    for (int unsigned b = 0; b < ENC_E_W; b++) begin
      if (below[b]) result = LOG_N_W'(b + 1);
    end
    return (value > ENC_E_W'(1)) ? result : '0;
  endfunction

  // REQUEST
  cmp_state_e                         state_r;
  fth_compile_req_t                   req_r;
  key_t                               req_key_r;
  logic             [  HYP_CNT_W-1:0] uses_r;
  logic             [PROG_SLOT_W-1:0] target_r;

  always_ff @(posedge i_clk) begin
    if (i_cmp_valid && o_cmp_ready) begin
      req_r     <= i_cmp;
      req_key_r <= make_key(i_cmp);
      uses_r    <= i_cmp_uses;
    end
  end

  // ENCODE REQUESTS
  // A request is held until the compiler takes it. Its code size terms are
  // registered in the cycle after it is taken, and it competes from then on.
  fth_emask_req_t               enc_req_r;
  logic                         enc_held_r;
  logic                         enc_prep_r;
  logic                         enc_wait;
  logic                         enc_turn_r;  // an encode request goes next when both wait
  logic                         enc_job_r;  // the running compile is an encode mask
  logic                         dec_start;
  logic                         enc_start;
  logic           [LOG_N_W-1:0] e_log_r;  // ceil(log2 E)
  logic                         size_cut_r;  // n1 is one below ceil(log2 E)
  logic           [LOG_N_W-1:0] k_log_r;  // ceil(log2 8K)
  logic                         puncture_r;  // 16 K <= 7 E
  logic           [   PC_W-1:0] n_pc_r;
  logic                         pc_wm_r;
  logic           [LOG_N_W-1:0] enc_n_log;
  fth_rm_mode_e                 enc_mode;
  logic                         ans_pending_r;

  assign o_emask_req_ready = i_rst_n && !enc_held_r;

  always_ff @(posedge i_clk) begin
    if (i_emask_req_valid && o_emask_req_ready) enc_req_r <= i_emask_req;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_held_r <= 1'b0;
      enc_prep_r <= 1'b0;
    end else begin
      if (i_emask_req_valid && o_emask_req_ready) enc_held_r <= 1'b1;
      else if (enc_start) enc_held_r <= 1'b0;
      enc_prep_r <= enc_held_r && !enc_start;
    end
  end

  // Mother code size, mode and parity checks, TS 38.212 sections 5.3.1 and
  // 6.3.1.3.1 with n_max = 10
  always_ff @(posedge i_clk) begin
    logic [ CALC_W-1:0] e_wide;
    logic [ CALC_W-1:0] k_wide;
    logic [LOG_N_W-1:0] e_log;
    e_wide = CALC_W'(enc_req_r.e);
    k_wide = CALC_W'(enc_req_r.k);
    e_log  = ceil_log2(enc_req_r.e);
    e_log_r <= e_log;
    size_cut_r <= (e_log != '0) && ((e_wide << 3) <= (CALC_W'(9) << (e_log - LOG_N_W'(1))))
                  && ((k_wide << 4) < (e_wide << 3) + e_wide);
    k_log_r <= ceil_log2(ENC_E_W'(enc_req_r.k)) + LOG_N_W'(3);
    puncture_r <= (k_wide << 4) <= (e_wide << 3) - e_wide;
    n_pc_r <= ((enc_req_r.k >= ENC_K_W'(18)) && (enc_req_r.k <= ENC_K_W'(25))) ? PC_W'(3) : '0;
    pc_wm_r <= CALC_W'(enc_req_r.e) > CALC_W'(enc_req_r.k) + CALC_W'(189);
  end

  always_comb begin
    logic [LOG_N_W-1:0] n1;
    n1        = size_cut_r ? e_log_r - LOG_N_W'(1) : e_log_r;
    enc_n_log = (n1 < k_log_r) ? n1 : k_log_r;
    if (enc_n_log > LOG_N_W'(ENC_LOG_N_MAX)) enc_n_log = LOG_N_W'(ENC_LOG_N_MAX);
    if (enc_n_log < LOG_N_W'(5)) enc_n_log = LOG_N_W'(5);
    if ((enc_req_r.e >> enc_n_log) != '0) enc_mode = RM_REPEAT;
    else if (puncture_r) enc_mode = RM_PUNCTURE;
    else enc_mode = RM_SHORTEN;
  end

  // ARBITRATION
  // Decode compiles and encode masks take turns when both wait, so neither
  // starves. An encode waits for the answer buffer to drain.
  assign enc_wait = enc_prep_r && !ans_pending_r;
  assign o_cmp_ready = i_rst_n && (state_r == C_IDLE) && !(enc_wait && enc_turn_r);
  assign dec_start = i_cmp_valid && o_cmp_ready;
  assign enc_start = i_rst_n && (state_r == C_IDLE) && enc_wait && !dec_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_turn_r <= 1'b0;
      enc_job_r  <= 1'b0;
    end else if (dec_start) begin
      enc_turn_r <= 1'b1;
      enc_job_r  <= 1'b0;
    end else if (enc_start) begin
      enc_turn_r <= 1'b0;
      enc_job_r  <= 1'b1;
    end
  end

  // SLOT TABLE
  logic [NUM_PROG_SLOTS-1:0] key_valid_r;
  key_t key_r[NUM_PROG_SLOTS];
  logic [NUM_PROG_SLOTS-1:0][REF_W-1:0] refs_r;
  logic [NUM_PROG_SLOTS-1:0][WORD_IDX_W-1:0] last_r;
  logic [NUM_PROG_SLOTS-1:0] hit;
  logic [NUM_PROG_SLOTS-1:0] free;
  logic [PROG_SLOT_W-1:0] hit_slot;
  logic [PROG_SLOT_W-1:0] free_slot;
  logic any_free;
  logic [PROG_SLOT_W-1:0] victim_r;  // next resident slot to evict

  // A free slot without a program is taken first, then the resident free
  // slot next in turn from the eviction pointer.
  always_comb begin
    hit_slot  = '0;
    free_slot = '0;
    for (int unsigned s = 0; s < NUM_PROG_SLOTS; s++) begin
      hit[s]  = key_valid_r[s] && (key_r[s] == req_key_r);
      free[s] = (refs_r[s] == '0);
      if (hit[s]) hit_slot = PROG_SLOT_W'(s);
    end
    any_free = |free;
    for (int unsigned offset = NUM_PROG_SLOTS; offset > 0; offset--) begin
      logic [PROG_SLOT_W-1:0] s;
      s = victim_r + PROG_SLOT_W'(offset - 1);
      if (free[s]) free_slot = s;
    end
    for (int unsigned s = NUM_PROG_SLOTS; s > 0; s--) begin
      if (free[s-1] && !key_valid_r[s-1]) free_slot = PROG_SLOT_W'(s - 1);
    end
  end

  // COMPILE SEQUENCE
  logic                              mask_start;
  logic                              mask_busy;
  logic                              mask_done;
  logic                              mask_short;
  logic           [       N_MAX-1:0] mask;
  logic           [       N_MAX-1:0] mask_pc;
  logic                              compiling;
  logic                              copy_last;
  logic                              walk_start;
  logic                              walk_busy;
  logic                              walk_done;
  logic                              walk_fail;
  logic           [    LENGTH_W-1:0] walk_words;
  logic                              crc_ready;
  logic           [ DCI_CRC_LEN-1:0] syndrome;
  logic                              crc_err;
  logic                              lookup_req;
  logic           [         K_W-1:0] lookup_index;
  logic                              lookup_valid;
  fth_crc_entry_t                    lookup_entry;
  logic                              wr_valid;
  logic                              wr_ready;
  logic           [STORE_ADDR_W-1:0] wr_addr;
  logic           [ PROG_WORD_W-1:0] wr_data;
  logic                              lookup_hit;
  logic                              compile_start;
  logic                              compile_ok;
  logic                              compile_fail;
  logic                              done_valid_r;
  logic           [ PROG_SLOT_W-1:0] done_slot_r;
  logic                              done_err_r;
  logic                              fail_err_r;

  assign lookup_hit = (state_r == C_LOOKUP) && (|hit);
  assign compile_start = (state_r == C_LOOKUP) && !(|hit) && any_free;
  assign mask_start = compile_start || enc_start;
  assign walk_start = (state_r == C_MASK) && !enc_job_r && mask_done && !mask_short;
  assign compile_ok = (state_r == C_WALK) && walk_done && !walk_fail && !crc_err;
  assign compile_fail  = ((state_r == C_WALK) && walk_done && (walk_fail || crc_err))
                         || ((state_r == C_MASK) && !enc_job_r && mask_done && mask_short);
  assign compiling = (state_r inside {C_MASK, C_WALK}) && !enc_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
    end else begin
      case (state_r)
        C_IDLE: begin
          if (dec_start) state_r <= C_LOOKUP;
          else if (enc_start) state_r <= C_MASK;
        end
        C_LOOKUP: state_r <= compile_start ? C_MASK : C_IDLE;
        C_MASK: begin
          if (mask_done && enc_job_r) state_r <= C_COPY;
          else if (mask_done) state_r <= mask_short ? C_IDLE : C_WALK;
        end
        C_WALK:   if (walk_done) state_r <= C_IDLE;
        C_COPY:   if (copy_last) state_r <= C_IDLE;
        default:  state_r <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (compile_start) target_r <= free_slot;
  end

  // The slot advances the eviction pointer only when a resident program
  // is evicted, so programs leave in the order they were evicted before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) victim_r <= '0;
    else if (compile_start && key_valid_r[free_slot]) victim_r <= free_slot + PROG_SLOT_W'(1);
  end

  // RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= ((state_r == C_LOOKUP) && !compile_start) || compile_ok || compile_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == C_LOOKUP) begin
      done_slot_r <= hit_slot;
      done_err_r  <= !(|hit);
    end else begin
      done_slot_r <= target_r;
      done_err_r  <= compile_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fail_err_r <= 1'b0;
    else fail_err_r <= compile_fail && crc_err;
  end

  assign o_cmp_done_valid = done_valid_r;
  assign o_cmp_slot       = done_slot_r;
  assign o_cmp_err        = done_err_r;

  // REFERENCE COUNTS
  logic                                       end_valid;
  logic [   PROG_SLOT_W-1:0]                  end_slot;
  logic [   NUM_ENGINES-1:0]                  cancel_release;
  logic [   NUM_ENGINES-1:0][PROG_SLOT_W-1:0] cancel_slot;
  logic                                       read_uncorr;
  logic [   PROG_SLOT_W-1:0]                  read_slot;
  logic [       STREAMS-1:0]                  stream_active;
  logic [       STREAMS-1:0][PROG_SLOT_W-1:0] stream_slot;
  logic                                       store_uncorr;
  logic [NUM_PROG_SLOTS-1:0][    DELTA_W-1:0] refs_add;
  logic [NUM_PROG_SLOTS-1:0][    DELTA_W-1:0] refs_sub;

  // Releases are registered before they reach the counts, so a slot
  // turns free one cycle late, which is always safe.
  logic                                       end_valid_r;
  logic [   PROG_SLOT_W-1:0]                  end_slot_r;
  logic [   NUM_ENGINES-1:0]                  cancel_release_r;
  logic [   NUM_ENGINES-1:0][PROG_SLOT_W-1:0] cancel_slot_r;
  logic                                       release_valid_r;
  logic [   PROG_SLOT_W-1:0]                  release_slot_r;
  logic [     HYP_CNT_W-1:0]                  release_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_valid_r      <= 1'b0;
      cancel_release_r <= '0;
      release_valid_r  <= 1'b0;
    end else begin
      end_valid_r      <= end_valid;
      cancel_release_r <= cancel_release;
      release_valid_r  <= i_release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    end_slot_r      <= end_slot;
    cancel_slot_r   <= cancel_slot;
    release_slot_r  <= i_release_slot;
    release_count_r <= i_release_count;
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_PROG_SLOTS; s++) begin
      refs_add[s] = '0;
      refs_sub[s] = '0;
      if ((lookup_hit && hit[s]) || (compile_ok && (target_r == PROG_SLOT_W'(s)))) begin
        refs_add[s] = DELTA_W'(uses_r);
      end
      if (end_valid_r && (end_slot_r == PROG_SLOT_W'(s))) begin
        refs_sub[s] = refs_sub[s] + DELTA_W'(1);
      end
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (cancel_release_r[e] && (cancel_slot_r[e] == PROG_SLOT_W'(s))) begin
          refs_sub[s] = refs_sub[s] + DELTA_W'(1);
        end
      end
      if (release_valid_r && (release_slot_r == PROG_SLOT_W'(s))) begin
        refs_sub[s] = refs_sub[s] + DELTA_W'(release_count_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refs_r <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_PROG_SLOTS; s++) begin
        refs_r[s] <= REF_W'(DELTA_W'(refs_r[s]) + refs_add[s] - refs_sub[s]);
      end
    end
  end

  // KEYS
  // A slot is emptied when it is chosen for a compile and filled when the
  // compile ends. An uncorrectable read error empties it, so the next
  // request for its code compiles afresh.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_valid_r <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_PROG_SLOTS; s++) begin
        if (compile_ok && (target_r == PROG_SLOT_W'(s))) key_valid_r[s] <= 1'b1;
        else if (compile_start && (free_slot == PROG_SLOT_W'(s))) key_valid_r[s] <= 1'b0;
        else if (read_uncorr && (read_slot == PROG_SLOT_W'(s))) key_valid_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (compile_ok) begin
      key_r[target_r]  <= req_key_r;
      last_r[target_r] <= WORD_IDX_W'(walk_words - LENGTH_W'(1));
    end
  end

  // UNITS
  fth_frz_mask #(
      .LOG_N_MAX(ENC_LOG_N_MAX)
  ) u_mask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(mask_start),
      .i_n_log(enc_start ? enc_n_log : req_r.n_log),
      .i_e    (enc_start ? enc_req_r.e : ENC_E_W'(req_r.e)),
      .i_k    (enc_start ? enc_req_r.k : ENC_K_W'(req_r.k)),
      .i_mode (enc_start ? enc_mode : req_r.mode),
      .i_n_pc (enc_start ? n_pc_r : '0),
      .i_pc_wm(enc_start && pc_wm_r),
      .o_busy (mask_busy),
      .o_done (mask_done),
      .o_short(mask_short),
      .o_mask (mask),
      .o_pc   (mask_pc)
  );

  fth_frz_crc u_crc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (compile_start),
      .i_a           (A_W'(req_r.k - K_W'(DCI_CRC_LEN))),
      .i_k           (req_r.k),
      .o_ready       (crc_ready),
      .o_syndrome    (syndrome),
      .i_lookup_valid(lookup_req),
      .i_lookup_index(lookup_index),
      .o_lookup_valid(lookup_valid),
      .o_lookup_entry(lookup_entry),
      .o_err         (crc_err)
  );

  fth_frz_walk #(
      .SLOT_WORDS(SLOT_WORDS)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (walk_start),
      .i_n_log       (req_r.n_log),
      .i_k           (req_r.k),
      .i_slot        (target_r),
      .i_mask        (mask[DEC_N_MAX-1:0]),
      .i_crc_ready   (crc_ready),
      .i_syndrome    (syndrome),
      .o_lookup_valid(lookup_req),
      .o_lookup_index(lookup_index),
      .i_lookup_valid(lookup_valid),
      .i_lookup_entry(lookup_entry),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_busy        (walk_busy),
      .o_done        (walk_done),
      .o_fail        (walk_fail),
      .o_words       (walk_words)
  );

  fth_frz_store #(
      .NUM_ENGINES(NUM_ENGINES),
      .MACRO      (PROG_MACRO),
      .SLOT_WORDS (SLOT_WORDS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .i_wr_addr          (wr_addr),
      .i_wr_data          (wr_data),
      .i_slot_last        (last_r),
      .i_prog_req_valid   (i_prog_req_valid),
      .o_prog_req_ready   (o_prog_req_ready),
      .i_prog_req         (i_prog_req),
      .o_prog_valid       (o_prog_valid),
      .o_prog_frame       (o_prog_frame),
      .o_prog_data        (o_prog_data),
      .o_prog_err         (o_prog_err),
      .i_prog_ready       (i_prog_ready),
      .i_prog_cancel_valid(i_prog_cancel_valid),
      .i_prog_cancel_frame(i_prog_cancel_frame),
      .o_end_valid        (end_valid),
      .o_end_slot         (end_slot),
      .o_cancel_release   (cancel_release),
      .o_cancel_slot      (cancel_slot),
      .o_read_uncorr      (read_uncorr),
      .o_read_slot        (read_slot),
      .o_err_corr         (o_err_corr),
      .o_err_uncorr       (store_uncorr),
      .o_stream_active    (stream_active),
      .o_stream_slot      (stream_slot)
  );

  // ENCODE ANSWER
  // The finished mask is copied into the answer buffer, one beat a cycle, so
  // the compiler is free again however long fth_enc takes to read it.
  logic            [    LOG_N_W-1:0] enc_n_log_r;
  fth_rm_mode_e                      enc_mode_r;
  logic            [     BEAT_W-1:0] enc_last_r;  // index of the last beat
  logic            [     BEAT_W-1:0] copy_index_r;
  logic            [     BEAT_W-1:0] read_index_r;
  logic                              ans_err_r;  // every later beat of the answer carries err
  logic                              ans_read;
  logic                              out_valid_r;
  fth_emask_beat_t                   out_r;
  logic                              buffer_en;
  logic            [     BEAT_W-1:0] buffer_addr;
  logic            [2*CW_BEAT_W-1:0] buffer_wdata;
  logic            [2*CW_BEAT_W-1:0] buffer_rdata;
  logic                              buffer_parity;
  logic                              ans_uncorr_r;
  logic                              unused_buffer_rvalid;

  always_ff @(posedge i_clk) begin
    if (enc_start) begin
      enc_n_log_r <= enc_n_log;
      enc_mode_r <= enc_mode;
      enc_last_r  <= (enc_n_log > LOG_N_W'(BEAT_LOG)) ?
          BEAT_W'((1 << (enc_n_log - LOG_N_W'(BEAT_LOG))) - 1) : '0;
    end
  end

  assign copy_last = (state_r == C_COPY) && (copy_index_r == enc_last_r);
  assign ans_read  = ans_pending_r && (!out_valid_r || i_emask_ready);

  always_ff @(posedge i_clk) begin
    if (enc_start) copy_index_r <= '0;
    else if (state_r == C_COPY) copy_index_r <= copy_index_r + BEAT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_pending_r <= 1'b0;
      out_valid_r   <= 1'b0;
      ans_uncorr_r  <= 1'b0;
    end else begin
      if (copy_last) ans_pending_r <= 1'b1;
      else if (ans_read && (read_index_r == enc_last_r)) ans_pending_r <= 1'b0;
      if (ans_read) out_valid_r <= 1'b1;
      else if (i_emask_ready) out_valid_r <= 1'b0;
      ans_uncorr_r <= buffer_parity;
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_last) begin
      read_index_r <= '0;
      ans_err_r    <= mask_short;
    end else if (ans_read) begin
      read_index_r <= read_index_r + BEAT_W'(1);
      ans_err_r    <= ans_err_r | buffer_parity;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ans_read) begin
      out_r.n_log <= enc_n_log_r;
      out_r.mode  <= enc_mode_r;
      out_r.info  <= buffer_rdata[CW_BEAT_W-1:0];
      out_r.pc    <= buffer_rdata[2*CW_BEAT_W-1:CW_BEAT_W];
      out_r.last  <= (read_index_r == enc_last_r);
      out_r.err   <= ans_err_r | buffer_parity;
    end
  end

  assign o_emask_valid = i_rst_n && out_valid_r;
  assign o_emask = out_r;

  assign buffer_en = (state_r == C_COPY) || ans_read;
  assign buffer_addr = (state_r == C_COPY) ? copy_index_r : read_index_r;
  assign buffer_wdata = {
    mask_pc[{copy_index_r, BEAT_LOG'(0)}+:CW_BEAT_W], mask[{copy_index_r, BEAT_LOG'(0)}+:CW_BEAT_W]
  };

  fth_flop_par #(
      .WORDS   (BEATS),
      .DATA_W  (2 * CW_BEAT_W),
      .READ_LAT(0)
  ) u_answer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (buffer_en),
      .i_we        (state_r == C_COPY),
      .i_addr      (buffer_addr),
      .i_wdata     (buffer_wdata),
      .o_rdata     (buffer_rdata),
      .o_rvalid    (unused_buffer_rvalid),
      .o_err_parity(buffer_parity)
  );

  // A parity error in the compile or answer buffers counts as an
  // uncorrectable error.
  assign o_err_uncorr = store_uncorr | fail_err_r | ans_uncorr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmp_valid && !o_cmp_ready |=> i_cmp_valid && $stable(
      i_cmp
  ) && $stable(
      i_cmp_uses
  ));

  a_emask_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_emask_req_valid && !o_emask_req_ready |=> i_emask_req_valid && $stable(
      i_emask_req
  ));

  a_emask_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_emask_valid && !i_emask_ready |=> o_emask_valid && $stable(
      o_emask
  ));

  a_emask_req_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_emask_req_valid && o_emask_req_ready |-> i_emask_req.k != '0
      && i_emask_req.e <= ENC_E_W'(ENC_E_MAX));

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_start && enc_start));

  a_buffer_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((state_r == C_COPY) && ans_read));

  // A waiting request is passed over at most once.
  logic dec_passed_r;
  logic enc_passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_passed_r <= 1'b0;
      enc_passed_r <= 1'b0;
    end else begin
      if (dec_start) dec_passed_r <= 1'b0;
      else if (enc_start && i_cmp_valid) dec_passed_r <= 1'b1;
      if (enc_start) enc_passed_r <= 1'b0;
      else if (dec_start && enc_wait) enc_passed_r <= 1'b1;
    end
  end

  a_decode_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      enc_start |-> !(i_cmp_valid && dec_passed_r));

  a_encode_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_start |-> !(enc_wait && enc_passed_r));

  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit));

  a_compile_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compile_start |-> refs_r[free_slot] == '0);

  a_mask_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mask_start |-> !mask_busy && !walk_busy);

  for (genvar s = 0; s < NUM_PROG_SLOTS; s++) begin : g_slot_checks
    a_refs_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        DELTA_W'(refs_r[s]) + refs_add[s] >= refs_sub[s])
    else $error("fth_frz: slot %0d released below zero", s);

    a_refs_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        DELTA_W'(refs_r[s]) + refs_add[s] <= DELTA_W'(REF_MAX) + refs_sub[s]);

    a_no_reuse_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        compiling && (target_r == PROG_SLOT_W'(s)) |-> refs_r[s] == '0);
  end

  for (genvar f = 0; f < STREAMS; f++) begin : g_stream_checks
    a_stream_holds_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stream_active[f] |-> refs_r[stream_slot[f]] != '0)
    else $error("fth_frz: stream %0d reads slot %0d with no use", f, stream_slot[f]);

    a_stream_not_compiling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stream_active[f] && compiling |-> stream_slot[f] != target_r);
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_request_checks
    a_request_holds_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_prog_req_valid[e] && o_prog_req_ready[e] |-> refs_r[i_prog_req[e].prog] != '0);
  end
`endif

endmodule
