// Engine loads that fill punctured and shortened positions and deinterleave into natural order.
module fth_llr_load
  import fth_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter int unsigned GATHER = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Engine ports
    input  logic          [NUM_ENGINES-1:0] i_req_valid,
    output logic          [NUM_ENGINES-1:0] o_req_ready,
    input  fth_load_req_t [NUM_ENGINES-1:0] i_req,
    output logic          [NUM_ENGINES-1:0] o_valid,
    output fth_llr_beat_t [NUM_ENGINES-1:0] o_data,
    output logic          [NUM_ENGINES-1:0] o_last,
    output logic          [NUM_ENGINES-1:0] o_err,

    // Bank reads
    output logic          [NUM_BANKS-1:0]                  o_rd_valid,
    output logic          [NUM_BANKS-1:0][BANK_ADDR_W-1:0] o_rd_addr,
    input  logic          [NUM_BANKS-1:0]                  i_rd_grant,
    input  fth_llr_word_t [NUM_BANKS-1:0]                  i_rd_data,
    input  logic          [NUM_BANKS-1:0]                  i_rd_uncorr,
    output logic          [NUM_BANKS-1:0]                  o_bank_busy
);

  localparam int unsigned SLOTS = NUM_ENGINES;
  localparam int unsigned SLOT_IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned GATHER_W = $clog2(GATHER + 1);

  typedef enum logic [1:0] {
    LOAD_IDLE  = 2'd0,
    LOAD_WAIT  = 2'd1,
    LOAD_RUN   = 2'd2,
    LOAD_FLUSH = 2'd3
  } load_state_e;

  typedef struct packed {
    fth_chunk_kind_e      kind;
    logic [BANK_W-1:0]    bank;
    logic [LLR_LANES-1:0] mask;
    logic                 beat_end;
    logic                 last;
  } chunk_pipe_t;

  // Slots, one per engine
  load_state_e   [    SLOTS-1:0]                 state_r;
  fth_load_ctx_t [    SLOTS-1:0]                 ctx_r;
  logic          [    SLOTS-1:0][SUBBLOCK_W-1:0] sub_r;
  fth_chunk_t    [    SLOTS-1:0]                 chunk_r;
  logic          [    SLOTS-1:0][  GATHER_W-1:0] gather_r;

  // Per-slot chunk pipeline
  logic          [    SLOTS-1:0]                 q1_valid_r;
  chunk_pipe_t   [    SLOTS-1:0]                 q1_r;
  logic          [    SLOTS-1:0]                 q2_valid_r;
  chunk_pipe_t   [    SLOTS-1:0]                 q2_r;
  fth_llr_word_t [    SLOTS-1:0]                 build_r;
  logic          [    SLOTS-1:0]                 build_err_r;
  logic          [    SLOTS-1:0]                 out_valid_r;
  fth_llr_beat_t [    SLOTS-1:0]                 out_data_r;
  logic          [    SLOTS-1:0]                 out_last_r;
  logic          [    SLOTS-1:0]                 out_err_r;

  // Per-bank read pipeline
  logic          [NUM_BANKS-1:0][SLOT_IDX_W-1:0] rr_r;
  logic          [NUM_BANKS-1:0]                 b1_valid_r;
  logic          [NUM_BANKS-1:0][    LANE_W-1:0] b1_turn_r;
  fth_llr_word_t [NUM_BANKS-1:0]                 b2_data_r;
  logic          [NUM_BANKS-1:0]                 b2_err_r;

  logic          [    SLOTS-1:0]                 accept;
  logic          [    SLOTS-1:0]                 eligible;
  logic          [    SLOTS-1:0]                 start;
  logic          [    SLOTS-1:0]                 wants_read;
  logic          [    SLOTS-1:0]                 fill;
  logic          [    SLOTS-1:0]                 served;
  logic          [    SLOTS-1:0]                 issue;
  logic          [NUM_BANKS-1:0][SLOT_IDX_W-1:0] leader;
  fth_chunk_t    [    SLOTS-1:0]                 chunk_next;

  if (GATHER < 1) begin : g_gather_check
    $error("fth_llr_load: GATHER must be at least 1");
  end

  // ACCEPT AND GATHER
  // A load starts GATHER + 1 cycles after it is accepted, and every waiting
  // load of the same candidate and code starts with it. Siblings requested
  // on consecutive cycles then run in step and share every bank read.
  always_comb begin
    logic none_idle;
    none_idle = 1'b1;
    for (int j = 0; j < SLOTS; j++) begin
      if (state_r[j] == LOAD_IDLE) none_idle = 1'b0;
    end
    for (int j = 0; j < SLOTS; j++) begin
      accept[j]   = (state_r[j] == LOAD_IDLE) && i_req_valid[j];
      eligible[j] = (state_r[j] == LOAD_WAIT) && (gather_r[j] == GATHER_W'(GATHER) || none_idle);
    end
    for (int j = 0; j < SLOTS; j++) begin
      start[j] = 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        if (eligible[i] && state_r[j] == LOAD_WAIT && ctx_r[i] == ctx_r[j]) start[j] = 1'b1;
      end
    end
  end

  // BANK REQUESTS
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      wants_read[j] = (state_r[j] == LOAD_RUN) && (chunk_r[j].kind == CHUNK_READ);
      fill[j]       = (state_r[j] == LOAD_RUN) && (chunk_r[j].kind != CHUNK_READ);
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_req
    logic [SLOTS-1:0] asking;

    always_comb begin
      for (int j = 0; j < SLOTS; j++) asking[j] = wants_read[j] && (ctx_r[j].bank == BANK_W'(b));
    end

    // Round robin from the slot after the last leader
    always_comb begin
      leader[b] = rr_r[b];
      for (int k = SLOTS - 1; k >= 0; k--) begin
        if (asking[slot_after(rr_r[b], (SLOT_IDX_W+1)'(k))]) begin
          leader[b] = slot_after(rr_r[b], (SLOT_IDX_W + 1)'(k));
        end
      end
    end

    assign o_rd_valid[b] = |asking;
    assign o_rd_addr[b]  = {ctx_r[leader[b]].cand, chunk_r[leader[b]].word};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) rr_r[b] <= '0;
      else if (o_rd_valid[b] && i_rd_grant[b])
        rr_r[b] <= slot_after(leader[b], (SLOT_IDX_W + 1)'(1));
    end

    // Rotate the word so that the chunk's lanes land at their place in the beat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) b1_valid_r[b] <= 1'b0;
      else b1_valid_r[b] <= o_rd_valid[b] && i_rd_grant[b];
    end

    always_ff @(posedge i_clk) begin
      b1_turn_r[b] <= chunk_r[leader[b]].lane - chunk_r[leader[b]].place;
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        b2_data_r[b][lane] <= i_rd_data[b][LANE_W'(lane)+b1_turn_r[b]];
      end
      b2_err_r[b] <= b1_valid_r[b] && i_rd_uncorr[b];
    end
  end

  // A read serves every slot that wants the same chunk of the same word.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      logic [    BANK_W-1:0] bank;
      logic [SLOT_IDX_W-1:0] lead;
      bank = ctx_r[j].bank;
      lead = leader[bank];
      served[j] = wants_read[j] && i_rd_grant[bank] && o_rd_valid[bank] &&
          ctx_r[j].cand == ctx_r[lead].cand && ctx_r[j].n_log == ctx_r[lead].n_log &&
          sub_r[j] == sub_r[lead] && chunk_r[j].word == chunk_r[lead].word &&
          chunk_r[j].lane == chunk_r[lead].lane;
      issue[j] = fill[j] || served[j];
      chunk_next[j] =
          chunk_info(ctx_r[j].n_log, ctx_r[j].mode, ctx_r[j].bound, sub_r[j] + SUBBLOCK_W'(1));
    end
  end

  // SLOT STATE
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[j]  <= LOAD_IDLE;
        gather_r[j] <= '0;
        sub_r[j]    <= '0;
      end else begin
        unique case (state_r[j])
          LOAD_IDLE: begin
            if (accept[j]) begin
              state_r[j]  <= LOAD_WAIT;
              gather_r[j] <= '0;
              sub_r[j]    <= '0;
            end
          end
          LOAD_WAIT: begin
            if (start[j]) state_r[j] <= LOAD_RUN;
            else if (gather_r[j] != GATHER_W'(GATHER)) gather_r[j] <= gather_r[j] + GATHER_W'(1);
          end
          LOAD_RUN: begin
            if (issue[j]) begin
              sub_r[j] <= sub_r[j] + SUBBLOCK_W'(1);
              if (chunk_r[j].last) state_r[j] <= LOAD_FLUSH;
            end
          end
          LOAD_FLUSH: begin
            if (q2_valid_r[j] && q2_r[j].last) state_r[j] <= LOAD_IDLE;
          end
          default: state_r[j] <= LOAD_IDLE;
        endcase
      end
    end

    fth_load_ctx_t req_ctx;

    assign req_ctx = load_ctx(
        i_req[j].bank, i_req[j].cand, i_req[j].n_log, i_req[j].e, i_req[j].mode
    );

    always_ff @(posedge i_clk) begin
      if (accept[j]) begin
        ctx_r[j]   <= req_ctx;
        chunk_r[j] <= chunk_info(req_ctx.n_log, req_ctx.mode, req_ctx.bound, '0);
      end else if (issue[j]) begin
        chunk_r[j] <= chunk_next[j];
      end
    end

    // CHUNK PIPELINE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        q1_valid_r[j]  <= 1'b0;
        q2_valid_r[j]  <= 1'b0;
        out_valid_r[j] <= 1'b0;
        build_err_r[j] <= 1'b0;
      end else begin
        q1_valid_r[j]  <= issue[j];
        q2_valid_r[j]  <= q1_valid_r[j];
        out_valid_r[j] <= q2_valid_r[j] && q2_r[j].beat_end;
        if (q2_valid_r[j]) begin
          build_err_r[j] <= q2_r[j].beat_end ? 1'b0 : (build_err_r[j] | chunk_err(j));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      q1_r[j].kind     <= chunk_r[j].kind;
      q1_r[j].bank     <= ctx_r[j].bank;
      q1_r[j].mask     <= chunk_r[j].mask;
      q1_r[j].beat_end <= chunk_r[j].beat_end;
      q1_r[j].last     <= chunk_r[j].last;
      q2_r[j]          <= q1_r[j];
    end

    // BEAT BUILD
    always_ff @(posedge i_clk) begin
      if (q2_valid_r[j]) begin
        build_r[j] <= merged(j);
        if (q2_r[j].beat_end) begin
          out_data_r[j] <= merged(j);
          out_last_r[j] <= q2_r[j].last;
          out_err_r[j]  <= build_err_r[j] | chunk_err(j);
        end
      end
    end
  end

  // Slot index k places after a slot, wrapping at SLOTS
  function automatic logic [SLOT_IDX_W-1:0] slot_after(input logic [SLOT_IDX_W-1:0] slot,
                                                       input logic [SLOT_IDX_W:0] k);
    logic [SLOT_IDX_W:0] index;
    index = {1'b0, slot} + k;
    if (32'(index) >= SLOTS) index = index - (SLOT_IDX_W + 1)'(SLOTS);
    return index[SLOT_IDX_W-1:0];
  endfunction

  function automatic logic chunk_err(input int j);
    return (q2_r[j].kind == CHUNK_READ) && b2_err_r[q2_r[j].bank];
  endfunction

  function automatic fth_llr_word_t merged(input int j);
    fth_llr_word_t word;
    word = build_r[j];
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      if (q2_r[j].mask[lane]) begin
        unique case (q2_r[j].kind)
          CHUNK_ZERO: word[lane] = '0;
          CHUNK_MAX: word[lane] = LLR_W'(LLR_MAX);
          default: word[lane] = b2_data_r[q2_r[j].bank][lane];
        endcase
      end
    end
    return word;
  endfunction

  always_comb begin
    for (int j = 0; j < SLOTS; j++) o_req_ready[j] = (state_r[j] == LOAD_IDLE);
    o_bank_busy = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (state_r[j] != LOAD_IDLE) o_bank_busy[ctx_r[j].bank] = 1'b1;
    end
  end

  // The load needs no K, because the request's mode already follows from it.
  logic [SLOTS-1:0] unused_k;

  for (genvar j = 0; j < SLOTS; j++) begin : g_unused_k
    assign unused_k[j] = ^i_req[j].k;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;
  assign o_last  = out_valid_r & out_last_r;
  assign o_err   = out_valid_r & out_err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [SLOTS-1:0][5:0] beats_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SLOTS; j++) begin
      if (!i_rst_n || accept[j]) beats_r[j] <= '0;
      else if (o_valid[j]) beats_r[j] <= beats_r[j] + 6'd1;
    end
  end

  for (genvar j = 0; j < SLOTS; j++) begin : g_check
    a_req_held :
    assert property (i_req_valid[j] && !o_req_ready[j] |=> i_req_valid[j] && $stable(i_req[j]))
    else $error("fth_llr_load: engine %0d withdrew or changed its request", j);

    a_one_load :
    assert property (accept[j] |-> state_r[j] == LOAD_IDLE)
    else $error("fth_llr_load: engine %0d second load while one is outstanding", j);

    a_req_code :
    assert property (accept[j] |->
      i_req[j].n_log >= LOG_N_W'(SUBBLOCK_LOG) && i_req[j].n_log <= LOG_N_W'(DEC_LOG_N_MAX) &&
      i_req[j].mode != 2'd3)
    else $error("fth_llr_load: engine %0d request with n_log %0d", j, i_req[j].n_log);

    // Punctured and shortened spans must cover whole sub-blocks.
    a_req_aligned :
    assert property (accept[j] && i_req[j].mode != RM_REPEAT |->
      ((32'(g_slot[j].req_ctx.bound) & ((32'(1) << (32'(i_req[j].n_log) - 5)) - 1)) == 0))
    else $error("fth_llr_load: engine %0d E %0d does not fill whole sub-blocks", j, i_req[j].e);

    a_req_rate :
    assert property (accept[j] |->
      (i_req[j].mode == RM_REPEAT) == (32'(i_req[j].e) >= (32'(1) << i_req[j].n_log)))
    else $error("fth_llr_load: engine %0d mode does not match E and N", j);

    a_beat_count :
    assert property (o_last[j] |-> 32'(beats_r[j]) + 1 == (32'(1) << (32'(ctx_r[j].n_log) - LANE_W)))
    else $error("fth_llr_load: engine %0d load ended after %0d beats", j, beats_r[j] + 1);

    a_lockstep :
    assert property (issue[j] |-> state_r[j] == LOAD_RUN)
    else $error("fth_llr_load: engine %0d chunk outside a load", j);
  end
`endif

endmodule
