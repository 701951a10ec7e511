// Combiner that flips and adds stored bursts into one bank candidate per hypothesis.
module fth_pbch_combine
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_pbch_pkg::*;
  import fth_pbch_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job, held while the combiner runs
    input logic                               i_start,
    input logic                               i_stop,
    input logic [     BANK_W-1:0]             i_bank,
    input logic [  PBCH_HYPS-1:0]             i_hyp_mask,
    input logic [STORE_SLOTS-1:0]             i_slots,     // bursts to combine
    input logic [STORE_SLOTS-1:0][DIST_W-1:0] i_dist,      // 0 for the new burst
    input logic [    OFFSETS-1:0][MASK_W-1:0] i_masks,

    // Store reads
    output logic          [ STORE_SLOTS-1:0] o_rd_valid,
    output logic          [STORE_WORD_W-1:0] o_rd_word,
    input  fth_llr_beat_t [ STORE_SLOTS-1:0] i_rd_data,
    input  logic          [ STORE_SLOTS-1:0] i_err_corr,
    input  logic          [ STORE_SLOTS-1:0] i_err_uncorr,

    // Bank writes
    output logic         o_bank_wr_valid,
    output fth_bank_wr_t o_bank_wr,

    // Hypothesis events
    output logic             o_hyp_valid,
    output logic [HYP_W-1:0] o_hyp_index,
    output logic             o_hyp_corr,
    output logic             o_fail_valid,
    output logic [HYP_W-1:0] o_fail_index,

    // Uncorrectable read, in the cycle after it
    output logic                   o_err_valid,
    output logic [STORE_SLOTS-1:0] o_err_slots,
    output logic [      HYP_W-1:0] o_err_hyp,

    output logic [CNT_INC_W-1:0] o_corr_inc,
    output logic [CNT_INC_W-1:0] o_uncorr_inc,
    output logic                 o_busy
);

  localparam int unsigned BASIS_WORDS = 5;  // half-frame, SFN bit 0, offsets 1 to 3
  localparam int unsigned BASIS_HALF = 0;
  localparam int unsigned BASIS_SFN = 1;
  localparam int unsigned BASIS_OFFSET = 2;  // offset v in BASIS_OFFSET + v - 1
  localparam int unsigned SUM_W = LLR_W + 2;  // four bursts add exactly
  localparam int unsigned FAIL_DELAY = 5;  // detection at t + 1, event at t + 6
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(STORE_SLOTS * LLR_MAX);

  typedef logic [LLR_LANES-1:0] lane_bits_t;
  typedef logic [BASIS_WORDS-1:0] select_t;

  // Read walk
  logic                                                run_r;
  logic          [               HYP_W-1:0]            hyp_r;
  logic          [        STORE_WORD_W-1:0]            word_r;
  logic          [            PBCH_P_W-1:0]            p_r;
  logic          [           PBCH_HYPS-1:0]            remain_r;
  logic          [            PBCH_P_W-1:0]            first_p;
  logic          [            PBCH_P_W-1:0]            next_p;
  logic                                                stopped_r;
  logic                                                quiet;

  // Basis words and flip selects
  logic          [              MASK_W-1:0]            offset_payload  [OFFSETS];
  lane_bits_t    [         BASIS_WORDS-1:0]            basis;
  select_t       [         STORE_SLOTS-1:0]            select;

  // Check stage, t + 1
  logic                                                check_valid_r;
  logic                                                check_last_r;
  logic          [               HYP_W-1:0]            check_hyp_r;
  logic          [        STORE_WORD_W-1:0]            check_word_r;
  logic          [         STORE_SLOTS-1:0]            check_use_r;
  select_t       [         STORE_SLOTS-1:0]            check_select_r;
  lane_bits_t    [         BASIS_WORDS-1:0]            basis_r;
  logic          [         STORE_SLOTS-1:0]            corr_slots;
  logic          [         STORE_SLOTS-1:0]            uncorr_slots;
  logic                                                fail_now;
  logic                                                hyp_corr_r;
  logic                                                hyp_corr;
  lane_bits_t    [         STORE_SLOTS-1:0]            flip;
  logic                                                word_corr;

  // Flip stage, t + 2
  logic                                                flip_valid_r;
  logic                                                flip_last_r;
  logic                                                flip_corr_r;
  logic          [               HYP_W-1:0]            flip_hyp_r;
  logic          [        STORE_WORD_W-1:0]            flip_word_r;
  logic          [         STORE_SLOTS-1:0]            flip_use_r;
  fth_llr_beat_t [         STORE_SLOTS-1:0]            flip_data_r;
  lane_bits_t    [         STORE_SLOTS-1:0]            flip_r;
  logic          [           LLR_LANES-1:0][SUM_W-1:0] sum;

  // Limit stage, t + 3
  logic                                                sum_valid_r;
  logic                                                sum_last_r;
  logic                                                sum_corr_r;
  logic          [               HYP_W-1:0]            sum_hyp_r;
  logic          [        STORE_WORD_W-1:0]            sum_word_r;
  logic          [           LLR_LANES-1:0][SUM_W-1:0] sum_r;

  // Bank write, t + 4, and events
  logic                                                out_valid_r;
  logic                                                out_last_r;
  logic                                                out_corr_r;
  logic          [               HYP_W-1:0]            out_hyp_r;
  logic          [        STORE_WORD_W-1:0]            out_word_r;
  fth_llr_beat_t                                       out_data_r;
  logic                                                written_valid_r;
  logic                                                written_corr_r;
  logic          [               HYP_W-1:0]            written_hyp_r;
  logic                                                event_valid_r;
  logic                                                event_corr_r;
  logic          [               HYP_W-1:0]            event_hyp_r;
  logic          [$clog2(FAIL_DELAY+1)-1:0]            fail_wait_r;
  logic          [               HYP_W-1:0]            fail_hyp_r;

  function automatic logic [SUM_W-1:0] widen(input logic [LLR_W-1:0] value);
    return {{(SUM_W - LLR_W) {value[LLR_W-1]}}, value};
  endfunction

  function automatic logic [PBCH_P_W-1:0] lowest(input logic [PBCH_HYPS-1:0] mask);
    logic [PBCH_P_W-1:0] index;
    index = '0;
    for (int p = PBCH_HYPS - 1; p >= 0; p--) begin
      if (mask[p]) index = PBCH_P_W'(p);
    end
    return index;
  endfunction

  // READ WALK
  // Hypotheses follow in ascending p, 32 words each, with no gap. A stop or
  // an uncorrectable read ends the walk after the read of the same cycle.
  assign first_p = lowest(i_hyp_mask);
  assign next_p  = lowest(remain_r);
  assign quiet   = stopped_r | i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      hyp_r     <= '0;
      word_r    <= '0;
      p_r       <= '0;
      remain_r  <= '0;
      stopped_r <= 1'b0;
    end else if (i_start) begin
      run_r     <= 1'b1;
      hyp_r     <= '0;
      word_r    <= '0;
      p_r       <= first_p;
      remain_r  <= i_hyp_mask & ~(PBCH_HYPS'(1) << first_p);
      stopped_r <= 1'b0;
    end else begin
      if (i_stop) stopped_r <= 1'b1;
      if (run_r) begin
        word_r <= word_r + 1'b1;
        if (word_r == STORE_WORD_W'(STORE_WORDS - 1)) begin
          hyp_r    <= hyp_r + 1'b1;
          p_r      <= next_p;
          remain_r <= remain_r & ~(PBCH_HYPS'(1) << next_p);
          if (remain_r == '0) run_r <= 1'b0;
        end
        if (i_stop || fail_now) run_r <= 1'b0;
      end
    end
  end

  assign o_rd_valid = run_r ? i_slots : '0;
  assign o_rd_word  = word_r;

  // FLIP SELECTS
  // A burst at q = p - D differs from the reference at p in the half-frame
  // and SFN bits that change and in the scrambling offsets of p and q. SFN
  // bits 1 and 2 change only with the offset, so they are folded into the
  // offset words, and offset 0 is the reference of the other three.
  always_comb begin
    for (int s = 0; s < STORE_SLOTS; s++) begin
      logic [PBCH_P_W-1:0] q;

      q = p_r - i_dist[s];
      select[s] = '0;
      select[s][BASIS_HALF] = p_r[0] ^ q[0];
      select[s][BASIS_SFN] = p_r[1] ^ q[1];
      for (int v = 1; v < OFFSETS; v++) begin
        select[s][BASIS_OFFSET+v-1] = (PBCH_V[p_r] == 2'(v)) ^ (PBCH_V[q] == 2'(v));
      end
    end
  end

  // BASIS WORDS
  // Word w of enc(x) is the XOR of the unit codeword rows of the ones of x.
  always_comb begin
    for (int v = 0; v < OFFSETS; v++) begin
      offset_payload[v] = i_masks[v] ^ i_masks[0];
      offset_payload[v][PBCH_TPOS[2]] = offset_payload[v][PBCH_TPOS[2]] ^ v[0];
      offset_payload[v][PBCH_TPOS[3]] = offset_payload[v][PBCH_TPOS[3]] ^ v[1];
    end

    basis[BASIS_HALF] = PBCH_UNIT[PBCH_TPOS[0]][word_r];
    basis[BASIS_SFN]  = PBCH_UNIT[PBCH_TPOS[1]][word_r];
    for (int v = 1; v < OFFSETS; v++) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        logic [MASK_W-1:0] terms;

        for (int i = 0; i < MASK_W; i++) begin
          terms[i] = offset_payload[v][i] & PBCH_UNIT[i][word_r][lane];
        end
        basis[BASIS_OFFSET+v-1][lane] = ^terms;
      end
    end
  end

  // CHECK STAGE
  // The read of the cycle in which an uncorrectable word is found is still
  // made, and it is dropped here uncounted along with the failing word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      check_use_r   <= '0;
    end else begin
      check_valid_r <= run_r && !fail_now;
      check_use_r   <= run_r ? i_slots : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    check_last_r   <= word_r == STORE_WORD_W'(STORE_WORDS - 1);
    check_hyp_r    <= hyp_r;
    check_word_r   <= word_r;
    check_select_r <= select;
    basis_r        <= basis;
  end

  assign corr_slots   = check_valid_r ? i_err_corr & check_use_r : '0;
  assign uncorr_slots = check_valid_r ? i_err_uncorr & check_use_r : '0;
  assign fail_now     = |uncorr_slots;
  assign word_corr    = |corr_slots;

  assign o_err_valid  = fail_now;
  assign o_err_slots  = uncorr_slots;
  assign o_err_hyp    = check_hyp_r;
  assign o_corr_inc   = CNT_INC_W'($countones(corr_slots));
  assign o_uncorr_inc = CNT_INC_W'($countones(uncorr_slots));

  // Corrected reads of the hypothesis so far
  assign hyp_corr     = (check_word_r != '0 && hyp_corr_r) || word_corr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hyp_corr_r <= 1'b0;
    else if (check_valid_r) hyp_corr_r <= hyp_corr;
  end

  // Flip words of the next cycle, one per burst
  always_comb begin
    for (int s = 0; s < STORE_SLOTS; s++) begin
      for (int lane = 0; lane < LLR_LANES; lane++) begin
        logic [BASIS_WORDS-1:0] terms;

        for (int b = 0; b < BASIS_WORDS; b++) begin
          terms[b] = check_select_r[s][b] & basis_r[b][lane];
        end
        flip[s][lane] = ^terms;
      end
    end
  end

  // FLIP STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flip_valid_r <= 1'b0;
    else flip_valid_r <= check_valid_r && !fail_now;
  end

  always_ff @(posedge i_clk) begin
    flip_last_r <= check_last_r;
    flip_corr_r <= hyp_corr;
    flip_hyp_r  <= check_hyp_r;
    flip_word_r <= check_word_r;
    flip_use_r  <= check_use_r;
    flip_data_r <= i_rd_data;
    flip_r      <= flip;
  end

  // Flip and add. Stored values lie in [-127, 127], so a negation never
  // overflows.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      logic [STORE_SLOTS-1:0][SUM_W-1:0] terms;

      for (int s = 0; s < STORE_SLOTS; s++) begin
        terms[s] = widen(flip_data_r[s][lane]);
        if (flip_r[s][lane]) terms[s] = -terms[s];
        if (!flip_use_r[s]) terms[s] = '0;
      end
      sum[lane] = (terms[0] + terms[1]) + (terms[2] + terms[3]);
    end
  end

  // LIMIT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sum_valid_r <= 1'b0;
    else sum_valid_r <= flip_valid_r;
  end

  always_ff @(posedge i_clk) begin
    sum_last_r <= flip_last_r;
    sum_corr_r <= flip_corr_r;
    sum_hyp_r  <= flip_hyp_r;
    sum_word_r <= flip_word_r;
    sum_r      <= sum;
  end

  // BANK WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= sum_valid_r;
  end

  always_ff @(posedge i_clk) begin
    out_last_r <= sum_last_r;
    out_corr_r <= sum_corr_r;
    out_hyp_r  <= sum_hyp_r;
    out_word_r <= sum_word_r;
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      out_data_r[lane] <= sat_llr(sum_r[lane]);
    end
  end

  assign o_bank_wr_valid = out_valid_r;
  assign o_bank_wr.bank  = i_bank;
  assign o_bank_wr.word  = {CAND_W'(out_hyp_r), out_word_r};
  assign o_bank_wr.data  = out_data_r;

  // HYPOTHESIS EVENTS
  // The event follows the cycle in which the last word is written. None is
  // sent after a stop, and pending ones are dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_valid_r <= 1'b0;
      event_valid_r   <= 1'b0;
    end else begin
      written_valid_r <= out_valid_r && out_last_r && !quiet;
      event_valid_r   <= written_valid_r && !quiet;
    end
  end

  always_ff @(posedge i_clk) begin
    written_corr_r <= out_corr_r;
    written_hyp_r  <= out_hyp_r;
    event_corr_r   <= written_corr_r;
    event_hyp_r    <= written_hyp_r;
  end

  assign o_hyp_valid = event_valid_r;
  assign o_hyp_index = event_hyp_r;
  assign o_hyp_corr  = event_corr_r;

  // FAILURE EVENT
  // Sent five cycles after the check, behind the event of every hypothesis
  // read in full before the failing word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_wait_r <= '0;
    end else if (quiet) begin
      fail_wait_r <= '0;
    end else if (fail_now) begin
      fail_wait_r <= ($clog2(FAIL_DELAY + 1))'(FAIL_DELAY);
    end else if (fail_wait_r != '0) begin
      fail_wait_r <= fail_wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fail_now) fail_hyp_r <= check_hyp_r;
  end

  assign o_fail_valid = fail_wait_r == ($clog2(FAIL_DELAY + 1))'(1);
  assign o_fail_index = fail_hyp_r;

  assign o_busy = run_r | check_valid_r | flip_valid_r | sum_valid_r | out_valid_r |
      written_valid_r | event_valid_r | (fail_wait_r != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_start_idle :
  assert property (i_start |-> !o_busy && !i_stop && i_hyp_mask != '0 && i_slots != '0)
  else $error("fth_pbch_combine: start while busy, stopped or without work");

  a_one_failure :
  assert property (fail_now |-> fail_wait_r == '0 ##1 !run_r)
  else $error("fth_pbch_combine: reads go on after an uncorrectable one");

  a_no_event_with_failure :
  assert property (o_fail_valid |-> !o_hyp_valid)
  else $error("fth_pbch_combine: hypothesis event with the failure");

  for (genvar s = 0; s < STORE_SLOTS; s++) begin : g_check
    a_reference_inside :
    assert property (run_r && i_slots[s] |-> i_dist[s] <= p_r)
    else $error("fth_pbch_combine: slot %0d leaves the TTI under p %0d", s, p_r);
  end

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_sum_check
    a_sum_exact :
    assert property (flip_valid_r |-> $signed(
        sum[lane]
    ) <= SUM_MAX && $signed(
        sum[lane]
    ) >= -SUM_MAX)
    else $error("fth_pbch_combine: sum of lane %0d out of range", lane);
  end
`endif

endmodule
