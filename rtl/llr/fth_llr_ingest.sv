// Ingest sequence rules, candidate checks and batch bookkeeping of the LLR banks.
module fth_llr_ingest
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter int unsigned OUTCOME_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_seq_restart,

    // Beats from the input register
    input  logic        i_beat_valid,
    output logic        o_beat_ready,
    input  fth_llr_in_t i_beat,

    // Batch control
    input  logic                        i_batch_valid,
    output logic                        o_batch_ready,
    input  fth_llr_batch_t              i_batch,
    input  logic                        i_close_valid,
    input  logic           [BANK_W-1:0] i_close_bank,
    input  logic                        i_release_valid,
    input  logic           [BANK_W-1:0] i_release_bank,

    // Batch events
    output logic                          o_cand_valid,
    output fth_llr_cand_t                 o_cand,
    output logic                          o_end_valid,
    output logic          [   BANK_W-1:0] o_end_bank,
    output logic          [NUM_BANKS-1:0] o_bound,

    // Staging
    output logic                            o_wr_valid,
    output fth_stage_wr_t                   o_wr,
    output logic                            o_hand_valid,
    output fth_stage_hand_t                 o_hand,
    input  logic                            i_stage_ev_valid,
    input  fth_llr_cand_t                   i_stage_ev,
    input  logic            [NUM_BANKS-1:0] i_stage_busy,

    // Counters and error log
    output logic          [CNT_INC_W-1:0] o_cnt_drop_inc,
    output logic          [CNT_INC_W-1:0] o_cnt_err_inc,
    output logic                          o_log_valid,
    input  logic                          i_log_ready,
    output fth_log_word_t                 o_log_word
);

  localparam int unsigned OUTCOME_PTR_W = $clog2(OUTCOME_DEPTH);
  localparam int unsigned OUTCOME_CNT_W = OUTCOME_PTR_W + 1;
  localparam int unsigned DEBT_W = 10;
  localparam int unsigned WALK_W = CAND_W + 1;
  localparam int unsigned INC_MAX = (1 << CNT_INC_W) - 1;

  typedef enum logic [1:0] {
    XFER_IDLE    = 2'd0,
    XFER_STORE   = 2'd1,
    XFER_DISCARD = 2'd2
  } xfer_state_e;

  typedef enum logic [1:0] {
    END_IDLE = 2'd0,
    END_WALK = 2'd1,
    END_WAIT = 2'd2
  } end_state_e;

  // PER-BANK BATCH STATE
  logic            [    NUM_BANKS-1:0]                            bound_r;
  logic            [    NUM_BANKS-1:0]                            closed_r;
  logic            [    NUM_BANKS-1:0]                            ended_r;
  logic            [    NUM_BANKS-1:0]                            end_sent_r;
  logic            [    NUM_BANKS-1:0]                            shut_r;  // closed, before or after its end
  logic            [    NUM_BANKS-1:0][BATCH_SEQ_W-1:0]           seq_r;
  logic            [    NUM_BANKS-1:0][     SLOT_W-1:0]           slot_r;
  logic            [    NUM_BANKS-1:0][ CAND_CNT_W-1:0]           count_r;
  logic            [    NUM_BANKS-1:0][  MAX_CANDS-1:0][AL_W-1:0] al_r;
  logic            [    NUM_BANKS-1:0][  MAX_CANDS-1:0]           seen_r;
  logic            [    NUM_BANKS-1:0][  MAX_CANDS-1:0]           finished_r;

  // OUTCOME QUEUE (batches in sequence order)
  logic            [OUTCOME_DEPTH-1:0]                            outcome_bound_r;
  logic            [OUTCOME_DEPTH-1:0][     BANK_W-1:0]           outcome_bank_r;
  logic            [OUTCOME_PTR_W-1:0]                            outcome_rd_r;
  logic            [OUTCOME_PTR_W-1:0]                            outcome_wr_r;
  logic            [OUTCOME_CNT_W-1:0]                            outcome_count_r;
  logic            [  BATCH_SEQ_W-1:0]                            ingest_seq_r;

  // TRANSFER
  xfer_state_e                                                    xfer_state_r;
  logic            [       CAND_W-1:0]                            xfer_cand_r;
  logic            [   BEAT_CNT_W-1:0]                            xfer_beat_r;
  logic            [   BEAT_CNT_W-1:0]                            xfer_beats_r;
  logic            [    LLR_LANES-1:0]                            xfer_keep_r;

  // END QUEUE AND WALK
  logic            [              1:0]                            endq_valid_r;
  logic            [              1:0][     BANK_W-1:0]           endq_bank_r;
  logic            [              1:0]                            endq_walk_r;
  end_state_e                                                     end_state_r;
  logic            [       WALK_W-1:0]                            walk_cand_r;
  logic                                                           end_valid_r;
  logic            [       BANK_W-1:0]                            end_bank_r;

  // EVENTS, COUNTERS AND LOG
  logic                                                           cand_valid_r;
  fth_llr_cand_t                                                  cand_r;
  logic            [       DEBT_W-1:0]                            drop_debt_r;
  logic            [    CNT_INC_W-1:0]                            err_inc_r;
  logic                                                           log_valid_r;
  fth_log_word_t                                                  log_word_r;

  // Beat fields
  logic            [  BATCH_SEQ_W-1:0]                            beat_seq;
  logic            [       CAND_W-1:0]                            beat_cand;
  logic signed     [  BATCH_SEQ_W-1:0]                            distance;
  logic                                                           behind;
  logic                                                           ahead;
  fth_llr_word_t                                                  beat_llrs;

  // Outcome queue head
  logic                                                           head_valid;
  logic                                                           head_bound;
  logic            [       BANK_W-1:0]                            head_bank;
  logic                                                           next_open;
  logic            [       BANK_W-1:0]                            next_bank;
  logic                                                           pass_on;
  logic            [       BANK_W-1:0]                            store_bank;
  xfer_state_e                                                    store_state;

  // Decisions
  logic                                                           consume;
  logic                                                           outcome_pop;
  logic                                                           end_ingest;
  logic                                                           end_walk;
  logic            [   BEAT_CNT_W-1:0]                            drop_add;
  logic                                                           err_ingest;
  logic                                                           log_now;
  logic            [       CAND_W-1:0]                            log_cand;
  logic                                                           seen_set;
  logic                                                           finished_set;
  logic            [       CAND_W-1:0]                            finished_cand;
  logic                                                           wr_valid;
  fth_stage_wr_t                                                  wr;
  logic                                                           hand_valid;
  fth_stage_hand_t                                                hand;
  xfer_state_e                                                    xfer_state_nxt;
  logic            [       CAND_W-1:0]                            xfer_cand_nxt;
  logic            [   BEAT_CNT_W-1:0]                            xfer_beat_nxt;
  logic            [   BEAT_CNT_W-1:0]                            xfer_beats_nxt;
  logic            [    LLR_LANES-1:0]                            xfer_keep_nxt;
  logic                                                           batch_take;
  logic                                                           batch_bind;

  // Walk decisions
  logic            [       BANK_W-1:0]                            end_bank;
  logic            [       CAND_W-1:0]                            walk_cand;
  logic                                                           walk_in_range;
  logic                                                           walk_emit;
  logic                                                           walk_shut;
  logic                                                           walk_step;
  logic                                                           end_emit;
  logic            [       DEBT_W-1:0]                            drop_out;

  // BEAT FIELDS
  assign beat_seq  = i_beat.user[LLR_USER_W-1:CAND_W];
  assign beat_cand = i_beat.user[CAND_W-1:0];
  assign distance  = beat_seq - ingest_seq_r;
  assign behind    = distance < 0;
  assign ahead     = distance > 0;

  // Lanes hold 6-bit LLRs and are widened here. Lanes that are not kept read zero.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      beat_llrs[lane] = i_beat.keep[lane] ? LLR_W'(signed'(i_beat.data[lane][CH_LLR_W-1:0])) : '0;
    end
  end

  assign head_valid = (outcome_count_r != '0);
  assign head_bound = outcome_bound_r[outcome_rd_r];
  assign head_bank = outcome_bank_r[outcome_rd_r];

  // The first beat of the batch after P ends P and is stored in the same
  // cycle when that batch is bound and open, so a batch change costs no
  // cycle of the stream.
  assign next_bank = outcome_bank_r[outcome_rd_r+OUTCOME_PTR_W'(1)];
  assign next_open = (outcome_count_r > OUTCOME_CNT_W'(1)) &&
      outcome_bound_r[outcome_rd_r+OUTCOME_PTR_W'(1)] && !closed_r[next_bank];
  assign pass_on = i_beat_valid && (beat_seq == ingest_seq_r + BATCH_SEQ_W'(1)) && head_valid &&
      head_bound && !closed_r[head_bank] && next_open && !log_valid_r;
  assign store_bank = pass_on ? next_bank : head_bank;
  assign store_state = pass_on ? XFER_IDLE : xfer_state_r;

  // BEAT DECISION
  function automatic logic beat_good(
      input logic [LLR_LANES-1:0] keep, input logic last, input logic [BEAT_CNT_W-1:0] beat,
      input logic [BEAT_CNT_W-1:0] beats, input logic [LLR_LANES-1:0] last_keep);
    if (beat + BEAT_CNT_W'(1) == beats) return last && keep == last_keep;
    return !last && keep == '1;
  endfunction

  always_comb begin
    logic [AL_W-1:0] al;
    logic            good;

    consume        = 1'b0;
    outcome_pop    = 1'b0;
    end_ingest     = 1'b0;
    end_walk       = 1'b0;
    drop_add       = '0;
    err_ingest     = 1'b0;
    log_now        = 1'b0;
    log_cand       = beat_cand;
    seen_set       = 1'b0;
    finished_set   = 1'b0;
    finished_cand  = xfer_cand_r;
    wr_valid       = 1'b0;
    wr             = '0;
    wr.bank        = store_bank;
    wr.cand        = xfer_cand_r;
    wr.data        = beat_llrs;
    hand_valid     = 1'b0;
    hand           = '0;
    hand.bank      = store_bank;
    hand.slot      = slot_r[store_bank];
    hand.cand      = xfer_cand_r;
    xfer_state_nxt = xfer_state_r;
    xfer_cand_nxt  = xfer_cand_r;
    xfer_beat_nxt  = xfer_beat_r;
    xfer_beats_nxt = xfer_beats_r;
    xfer_keep_nxt  = xfer_keep_r;
    al             = al_r[store_bank][beat_cand];
    good           = 1'b0;

    if (head_valid && !head_bound) begin
      // Batch failed before a bank, so P moves past it
      outcome_pop = 1'b1;
    end else if (head_valid && closed_r[head_bank]) begin
      outcome_pop    = 1'b1;
      end_ingest     = 1'b1;
      xfer_state_nxt = XFER_IDLE;
    end else if (i_beat_valid && behind) begin
      consume  = 1'b1;
      drop_add = BEAT_CNT_W'(1);
    end else if (i_beat_valid && ahead && !pass_on) begin
      if (head_valid) begin
        outcome_pop    = 1'b1;
        end_ingest     = 1'b1;
        end_walk       = 1'b1;
        xfer_state_nxt = XFER_IDLE;
      end
    end else if (i_beat_valid && head_valid && !log_valid_r) begin
      if (pass_on) begin
        outcome_pop = 1'b1;
        end_ingest  = 1'b1;
        end_walk    = 1'b1;
      end

      // STORE PATH
      if (store_state != XFER_IDLE && beat_cand != xfer_cand_r) begin
        // A new candidate index cuts the current transfer short
        if (store_state == XFER_STORE) begin
          hand_valid   = 1'b1;
          hand.bad     = 1'b1;
          finished_set = 1'b1;
          log_now      = 1'b1;
          log_cand     = xfer_cand_r;
          err_ingest   = 1'b1;
          drop_add     = xfer_beat_r;
        end
        xfer_state_nxt = XFER_IDLE;
      end else if (store_state == XFER_IDLE) begin
        if (CAND_CNT_W'(beat_cand) >= count_r[store_bank] || seen_r[store_bank][beat_cand]) begin
          // Out of range or repeated
          consume        = 1'b1;
          drop_add       = BEAT_CNT_W'(1);
          log_now        = 1'b1;
          err_ingest     = 1'b1;
          xfer_cand_nxt  = beat_cand;
          xfer_state_nxt = i_beat.last ? XFER_IDLE : XFER_DISCARD;
        end else begin
          consume        = 1'b1;
          seen_set       = 1'b1;
          finished_cand  = beat_cand;
          xfer_cand_nxt  = beat_cand;
          xfer_beats_nxt = al_beats(al);
          xfer_keep_nxt  = al_last_keep(al);
          hand.cand      = beat_cand;
          good           = beat_good(i_beat.keep, i_beat.last, '0, al_beats(al), al_last_keep(al));
          if (good) begin
            wr_valid      = 1'b1;
            wr.first      = 1'b1;
            wr.complete   = (al_beats(al) <= BEAT_CNT_W'(CAND_WORDS));
            wr.cand       = beat_cand;
            xfer_beat_nxt = BEAT_CNT_W'(1);
            if (i_beat.last) begin
              hand_valid     = 1'b1;
              finished_set   = 1'b1;
              xfer_state_nxt = XFER_IDLE;
            end else begin
              xfer_state_nxt = XFER_STORE;
            end
          end else begin
            hand_valid     = 1'b1;
            hand.bad       = 1'b1;
            finished_set   = 1'b1;
            log_now        = 1'b1;
            err_ingest     = 1'b1;
            drop_add       = BEAT_CNT_W'(1);
            xfer_state_nxt = i_beat.last ? XFER_IDLE : XFER_DISCARD;
          end
        end
      end else if (store_state == XFER_STORE) begin
        consume = 1'b1;
        good = beat_good(i_beat.keep, i_beat.last, xfer_beat_r, xfer_beats_r, xfer_keep_r);
        if (good) begin
          wr_valid      = 1'b1;
          wr.word       = xfer_beat_r[WORD_W-1:0];
          wr.rmw        = (xfer_beat_r >= BEAT_CNT_W'(CAND_WORDS));
          wr.complete   = (32'(xfer_beat_r) + CAND_WORDS >= 32'(xfer_beats_r));
          xfer_beat_nxt = xfer_beat_r + BEAT_CNT_W'(1);
          if (i_beat.last) begin
            hand_valid     = 1'b1;
            finished_set   = 1'b1;
            xfer_state_nxt = XFER_IDLE;
          end
        end else begin
          hand_valid     = 1'b1;
          hand.bad       = 1'b1;
          finished_set   = 1'b1;
          log_now        = 1'b1;
          log_cand       = xfer_cand_r;
          err_ingest     = 1'b1;
          drop_add       = xfer_beat_r + BEAT_CNT_W'(1);
          xfer_state_nxt = i_beat.last ? XFER_IDLE : XFER_DISCARD;
        end
      end else begin
        // Rest of a dropped transfer
        consume  = 1'b1;
        drop_add = BEAT_CNT_W'(1);
        if (i_beat.last) xfer_state_nxt = XFER_IDLE;
      end
    end
  end

  assign o_beat_ready  = consume;
  assign o_wr_valid    = wr_valid;
  assign o_wr          = wr;
  assign o_hand_valid  = hand_valid;
  assign o_hand        = hand;

  // BATCH CONTROL
  assign o_batch_ready = (outcome_count_r != OUTCOME_CNT_W'(OUTCOME_DEPTH));
  assign batch_take    = i_batch_valid & o_batch_ready;
  assign batch_bind    = batch_take & i_batch.bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_rd_r    <= '0;
      outcome_wr_r    <= '0;
      outcome_count_r <= '0;
      ingest_seq_r <= '0;
    end else if (i_seq_restart) begin
      outcome_rd_r    <= '0;
      outcome_wr_r    <= '0;
      outcome_count_r <= '0;
      ingest_seq_r <= '0;
    end else begin
      if (batch_take) outcome_wr_r <= outcome_wr_r + OUTCOME_PTR_W'(1);
      if (outcome_pop) begin
        outcome_rd_r <= outcome_rd_r + OUTCOME_PTR_W'(1);
        ingest_seq_r <= ingest_seq_r + BATCH_SEQ_W'(1);
      end
      outcome_count_r <= outcome_count_r + OUTCOME_CNT_W'(batch_take) - OUTCOME_CNT_W'(outcome_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (batch_take) begin
      outcome_bound_r[outcome_wr_r] <= i_batch.bound;
      outcome_bank_r[outcome_wr_r]  <= i_batch.bank;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bind_here;
    logic ingest_here;
    logic store_here;

    assign bind_here   = batch_bind & (i_batch.bank == BANK_W'(b));
    assign ingest_here = head_valid & (head_bank == BANK_W'(b));
    assign store_here  = head_valid & (store_bank == BANK_W'(b));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bound_r[b]    <= 1'b0;
        closed_r[b]   <= 1'b0;
        ended_r[b]    <= 1'b0;
        end_sent_r[b] <= 1'b0;
        shut_r[b]     <= 1'b0;
      end else begin
        if (bind_here) begin
          bound_r[b]    <= 1'b1;
          closed_r[b]   <= 1'b0;
          ended_r[b]    <= 1'b0;
          end_sent_r[b] <= 1'b0;
          shut_r[b]     <= 1'b0;
        end else if (i_release_valid && i_release_bank == BANK_W'(b)) begin
          bound_r[b] <= 1'b0;
        end
        if (i_close_valid && i_close_bank == BANK_W'(b) && bound_r[b] && !ended_r[b]) begin
          closed_r[b] <= 1'b1;
        end
        if (i_close_valid && i_close_bank == BANK_W'(b) && bound_r[b]) shut_r[b] <= 1'b1;
        if (end_ingest && ingest_here) ended_r[b] <= 1'b1;
        if (end_emit && end_bank == BANK_W'(b)) end_sent_r[b] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (bind_here) begin
        seq_r[b]   <= i_batch.seq;
        slot_r[b]  <= i_batch.slot;
        count_r[b] <= i_batch.cand_count;
        al_r[b]    <= i_batch.al;
      end
    end

    // Seen and finished marks are control state, so they clear with the bank.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || bind_here) begin
        seen_r[b]     <= '0;
        finished_r[b] <= '0;
      end else begin
        if (seen_set && store_here) seen_r[b][beat_cand] <= 1'b1;
        if (finished_set && store_here) finished_r[b][finished_cand] <= 1'b1;
        if (walk_emit && end_bank == BANK_W'(b)) finished_r[b][walk_cand] <= 1'b1;
      end
    end
  end

  assign o_bound = bound_r;

  // TRANSFER STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_seq_restart) begin
      xfer_state_r <= XFER_IDLE;
      xfer_cand_r  <= '0;
      xfer_beat_r  <= '0;
      xfer_beats_r <= '0;
      xfer_keep_r  <= '0;
    end else begin
      xfer_state_r <= xfer_state_nxt;
      xfer_cand_r  <= xfer_cand_nxt;
      xfer_beat_r  <= xfer_beat_nxt;
      xfer_beats_r <= xfer_beats_nxt;
      xfer_keep_r  <= xfer_keep_nxt;
    end
  end

  // END QUEUE
  // Entry 0 is the head. A bank ends once per binding, so two entries suffice.
  assign end_bank = endq_bank_r[0];
  assign walk_cand = walk_cand_r[CAND_W-1:0];
  assign walk_in_range = (CAND_CNT_W'(walk_cand_r) < count_r[end_bank]);
  // A walk that meets the close of its bank goes on without events, because
  // the search unit has stopped taking them for that batch.
  assign walk_shut = shut_r[end_bank] | (i_close_valid & (i_close_bank == end_bank));
  assign walk_emit = (end_state_r == END_WALK) & walk_in_range & ~finished_r[end_bank][walk_cand] &
      ~i_stage_ev_valid & ~walk_shut;
  assign walk_step = (end_state_r == END_WALK) & walk_in_range &
      (finished_r[end_bank][walk_cand] | ~i_stage_ev_valid | walk_shut);
  assign end_emit = (end_state_r == END_WAIT) & ~i_stage_busy[end_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      endq_valid_r <= '0;
      end_state_r  <= END_IDLE;
      walk_cand_r  <= '0;
      end_valid_r  <= 1'b0;
    end else begin
      end_valid_r <= end_emit;

      // Queue, head in entry 0
      if (end_emit) begin
        endq_valid_r[0] <= endq_valid_r[1] | end_ingest;
        endq_valid_r[1] <= endq_valid_r[1] & end_ingest;
      end else if (end_ingest) begin
        endq_valid_r[0] <= 1'b1;
        endq_valid_r[1] <= endq_valid_r[0];
      end

      unique case (end_state_r)
        END_IDLE: begin
          if (endq_valid_r[0]) begin
            walk_cand_r <= '0;
            end_state_r <= endq_walk_r[0] ? END_WALK : END_WAIT;
          end
        end
        END_WALK: begin
          if (!walk_in_range) end_state_r <= END_WAIT;
          else if (walk_step) walk_cand_r <= walk_cand_r + WALK_W'(1);
        end
        END_WAIT: begin
          if (end_emit) end_state_r <= END_IDLE;
        end
        default: end_state_r <= END_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_emit) begin
      end_bank_r <= end_bank;
      if (endq_valid_r[1]) begin
        endq_bank_r[0] <= endq_bank_r[1];
        endq_walk_r[0] <= endq_walk_r[1];
      end else begin
        endq_bank_r[0] <= head_bank;
        endq_walk_r[0] <= end_walk;
      end
      endq_bank_r[1] <= head_bank;
      endq_walk_r[1] <= end_walk;
    end else if (end_ingest) begin
      if (endq_valid_r[0]) begin
        endq_bank_r[1] <= head_bank;
        endq_walk_r[1] <= end_walk;
      end else begin
        endq_bank_r[0] <= head_bank;
        endq_walk_r[0] <= end_walk;
      end
    end
  end

  assign o_end_valid = end_valid_r;
  assign o_end_bank  = end_bank_r;

  // CANDIDATE EVENTS
  // Staging events go first, and the walk waits a cycle for them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_valid_r <= 1'b0;
    else cand_valid_r <= i_stage_ev_valid | walk_emit;
  end

  always_ff @(posedge i_clk) begin
    if (i_stage_ev_valid) begin
      cand_r <= i_stage_ev;
    end else begin
      cand_r.bank   <= end_bank;
      cand_r.slot   <= slot_r[end_bank];
      cand_r.cand   <= walk_cand;
      cand_r.status <= CAND_LLR_ERROR;
    end
  end

  assign o_cand_valid = cand_valid_r;
  assign o_cand       = cand_r;

  // COUNTERS
  // Dropped beats of a malformed transfer are counted at once, and the debt
  // drains at the counter's increment limit.
  assign drop_out     = (drop_debt_r > DEBT_W'(INC_MAX)) ? DEBT_W'(INC_MAX) : drop_debt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_debt_r <= '0;
      err_inc_r   <= '0;
    end else begin
      drop_debt_r <= drop_debt_r - drop_out + DEBT_W'(drop_add);
      err_inc_r   <= CNT_INC_W'(err_ingest) + CNT_INC_W'(walk_emit);
    end
  end

  assign o_cnt_drop_inc = CNT_INC_W'(drop_out);
  assign o_cnt_err_inc  = err_inc_r;

  // ERROR LOG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_valid_r <= 1'b0;
    else if (log_now) log_valid_r <= 1'b1;
    else if (i_log_ready) log_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (log_now) begin
      log_word_r      <= '0;
      log_word_r.kind <= LOG_LLR;
      log_word_r.hyp  <= log_cand;
      log_word_r.slot <= slot_r[store_bank];
      log_word_r.seq  <= seq_r[store_bank];
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_word  = log_word_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_batch_in_order :
  assert property (batch_take |-> i_batch.seq == ingest_seq_r + BATCH_SEQ_W'(outcome_count_r))
  else $error("fth_llr_ingest: batch %0d out of sequence order", i_batch.seq);

  a_bind_free_bank :
  assert property (batch_bind |-> !bound_r[i_batch.bank])
  else $error("fth_llr_ingest: bind to bank %0d, which is bound", i_batch.bank);

  a_bind_count :
  assert property (batch_bind |->
    i_batch.cand_count != '0 && i_batch.cand_count <= CAND_CNT_W'(MAX_CANDS))
  else $error("fth_llr_ingest: bind with %0d candidates", i_batch.cand_count);

  a_release_after_end :
  assert property (i_release_valid |-> bound_r[i_release_bank] && end_sent_r[i_release_bank])
  else $error("fth_llr_ingest: release of bank %0d before its end event", i_release_bank);

  a_close_bound :
  assert property (i_close_valid |-> bound_r[i_close_bank])
  else $error("fth_llr_ingest: close of unbound bank %0d", i_close_bank);

  a_restart_idle :
  assert property (i_seq_restart |-> outcome_count_r == '0 && bound_r == '0)
  else $error("fth_llr_ingest: sequence restart with batches open");

  a_store_bound :
  assert property (wr_valid || hand_valid |-> bound_r[store_bank] && !ended_r[store_bank])
  else $error("fth_llr_ingest: store into bank %0d, which is not ingesting", store_bank);

  a_walk_after_end :
  assert property (end_state_r != END_IDLE |-> ended_r[end_bank] && !end_sent_r[end_bank])
  else $error("fth_llr_ingest: end processing of an open bank");

  a_walk_open :
  assert property (walk_emit |-> !shut_r[end_bank])
  else $error("fth_llr_ingest: end walk event for closed bank %0d", end_bank);

  a_one_event_per_cand :
  assert property (walk_emit |-> !finished_r[end_bank][walk_cand])
  else $error("fth_llr_ingest: second event for candidate %0d", walk_cand);

  a_finish_once :
  assert property (finished_set |-> !finished_r[store_bank][finished_cand])
  else $error("fth_llr_ingest: candidate %0d finished twice", finished_cand);

  a_end_queue :
  assert property (end_ingest |-> !endq_valid_r[1] || end_emit)
  else $error("fth_llr_ingest: end queue overflow");

  a_drop_debt :
  assert property (32'(drop_debt_r) + 32'(drop_add) < (32'(1) << DEBT_W))
  else $error("fth_llr_ingest: drop count overflow");

  a_log_held :
  assert property (o_log_valid && !i_log_ready |=> o_log_valid && $stable(o_log_word))
  else $error("fth_llr_ingest: log entry dropped");
`endif

endmodule
