// Double-buffered staging accumulator that sums repeated LLRs and drains whole words to the banks.
module fth_llr_stage
  import fth_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter string MACRO = "fakeregfile_32x46"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Writes and handovers from ingest
    input  logic            i_wr_valid,
    input  fth_stage_wr_t   i_wr,
    input  logic            i_hand_valid,
    input  fth_stage_hand_t i_hand,
    output logic            o_fill_free,

    // Bank writes of the queue head and the word behind it
    output logic          [DRAIN_WRITES-1:0]                  o_bw_valid,
    input  logic          [DRAIN_WRITES-1:0]                  i_bw_grant,
    output logic                                              o_bw_urgent,
    output logic          [      BANK_W-1:0]                  o_bw_bank,
    output logic          [DRAIN_WRITES-1:0][BANK_ADDR_W-1:0] o_bw_addr,
    output fth_llr_word_t [DRAIN_WRITES-1:0]                  o_bw_data,

    // Candidate complete
    output logic                          o_ev_valid,
    output fth_llr_cand_t                 o_ev,
    output logic          [NUM_BANKS-1:0] o_busy,

    output logic [1:0] o_err_corr,
    output logic [1:0] o_err_uncorr
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int unsigned URGENT_WORDS = 2;  // queue depth at which the head write goes first

  typedef struct packed {
    logic              nowrite;  // malformed candidate, event only
    logic [BANK_W-1:0] bank;
    logic [SLOT_W-1:0] slot;
    logic [CAND_W-1:0] cand;
    logic [WORD_W-1:0] word;
    logic              last;
    logic              err;
    fth_llr_word_t     data;
  } drain_entry_t;

  // Half RAM ports
  logic            [    HALVES-1:0]             ram_re;
  logic            [    HALVES-1:0][WORD_W-1:0] ram_raddr;
  logic            [    HALVES-1:0]             ram_we;
  logic            [    HALVES-1:0][WORD_W-1:0] ram_waddr;
  fth_llr_word_t   [    HALVES-1:0]             ram_wdata;
  fth_llr_word_t   [    HALVES-1:0]             ram_rdata;
  logic            [    HALVES-1:0]             ram_rvalid;
  logic            [    HALVES-1:0]             ram_corr;
  logic            [    HALVES-1:0]             ram_uncorr;

  // Half ownership
  logic                                         fill_half_r;
  logic                                         drain_half_r;
  logic            [           1:0]             queued_r;
  fth_stage_hand_t [    HALVES-1:0]             entry_r;
  logic            [    HALVES-1:0]             half_err_r;

  // Accumulate pipeline
  logic                                         s1_valid_r;
  logic                                         s1_half_r;
  fth_stage_wr_t                                s1_r;
  logic                                         s2_valid_r;
  logic                                         s2_half_r;
  fth_stage_wr_t                                s2_r;
  fth_llr_word_t                                s2_old_r;
  logic                                         s2_uncorr_r;
  fth_llr_word_t                                sum;

  // Drain read side
  logic            [WORD_CNT_W-1:0]             rd_word_r;
  logic                                         d1_valid_r;
  logic                                         d1_half_r;
  drain_entry_t                                 d1_r;
  drain_entry_t                                 d1_entry;
  fth_stage_hand_t                              drain_head;
  logic                                         half_pending;
  logic                                         word_pending;
  logic                                         credit;
  logic                                         drain_issue;
  logic                                         drain_read;
  logic                                         drain_last;
  fth_llr_word_t                                limited;

  // Drain queue and write side
  drain_entry_t    [FIFO_DEPTH-1:0]             fifo_r;
  logic            [FIFO_PTR_W-1:0]             fifo_rd_r;
  logic            [FIFO_PTR_W-1:0]             fifo_wr_r;
  logic            [FIFO_CNT_W-1:0]             fifo_count_r;
  drain_entry_t                                 fifo_head;
  drain_entry_t                                 fifo_next;
  logic                                         fifo_push;
  logic                                         fifo_pop;
  logic                                         fifo_pop_next;
  logic            [FIFO_CNT_W-1:0]             fifo_pops;
  logic                                         ev_last;
  logic                                         ev_err;
  logic                                         cand_err_r;

  // HALF RAMS
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    fth_ram_1r1w #(
        .WORDS (CAND_WORDS),
        .DATA_W($bits(fth_llr_word_t)),
        .MACRO (MACRO)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_re        (ram_re[h]),
        .i_raddr     (ram_raddr[h]),
        .i_we        (ram_we[h]),
        .i_waddr     (ram_waddr[h]),
        .i_wdata     (ram_wdata[h]),
        .o_rdata     (ram_rdata[h]),
        .o_rvalid    (ram_rvalid[h]),
        .o_err_corr  (ram_corr[h]),
        .o_err_uncorr(ram_uncorr[h])
    );
  end

  // A half serves either the fill or the drain, so each read port has one
  // user at a time.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      ram_re[h]    = 1'b0;
      ram_raddr[h] = i_wr.word;
      ram_we[h]    = s2_valid_r && (s2_half_r == 1'(h));
      ram_waddr[h] = s2_r.word;
      ram_wdata[h] = sum;
      if (i_wr_valid && i_wr.rmw && fill_half_r == 1'(h)) ram_re[h] = 1'b1;
      if (drain_read && drain_half_r == 1'(h)) begin
        ram_re[h]    = 1'b1;
        ram_raddr[h] = rd_word_r[WORD_W-1:0];
      end
    end
  end

  // ACCUMULATE PIPELINE
  // The word read for a repeated beat returns a cycle later and is added in
  // the cycle after, so a word is written two cycles after its read. A pass
  // is 32 words long, so no word is read while its own sum is in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_wr_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r        <= i_wr;
    s1_half_r   <= fill_half_r;
    s2_r        <= s1_r;
    s2_half_r   <= s1_half_r;
    s2_old_r    <= ram_rdata[s1_half_r];
    s2_uncorr_r <= s1_r.rmw & ram_uncorr[s1_half_r];
  end

  // At most four copies of a 6-bit LLR meet in one sum, so eight bits hold
  // it exactly and the limit is applied once, on the way to the bank.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      sum[lane] = s2_r.rmw ? s2_old_r[lane] + s2_r.data[lane] : s2_r.data[lane];
    end
  end

  // HALF OWNERSHIP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_half_r  <= 1'b0;
      drain_half_r <= 1'b0;
      queued_r     <= '0;
      half_err_r   <= '0;
    end else begin
      if (i_hand_valid) fill_half_r <= ~fill_half_r;
      if (drain_issue && drain_last) drain_half_r <= ~drain_half_r;
      queued_r <= queued_r + 2'(i_hand_valid) - 2'(drain_issue && drain_last);
      if (s2_valid_r) begin
        if (s2_r.first) half_err_r[s2_half_r] <= 1'b0;
        else if (s2_uncorr_r) half_err_r[s2_half_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hand_valid) entry_r[fill_half_r] <= i_hand;
  end

  assign o_fill_free = (queued_r != 2'd2);

  // DRAIN READ SIDE
  assign drain_head = entry_r[drain_half_r];
  // The last beats of a candidate are still in the accumulate pipeline when
  // the drain starts at word 0. A read waits only for a sum to its own word,
  // and the last read for every sum, so the error flag of the half is final.
  assign half_pending = (s1_valid_r && s1_half_r == drain_half_r) ||
      (s2_valid_r && s2_half_r == drain_half_r);
  assign word_pending = (s1_valid_r && s1_half_r == drain_half_r &&
                         s1_r.word == rd_word_r[WORD_W-1:0]) ||
      (s2_valid_r && s2_half_r == drain_half_r && s2_r.word == rd_word_r[WORD_W-1:0]);
  assign credit = (32'(fifo_count_r) + 32'(d1_valid_r)) < FIFO_DEPTH;
  assign drain_issue = (queued_r != '0) && credit &&
      (drain_head.bad || (!word_pending && !(drain_last && half_pending)));
  assign drain_read = drain_issue && !drain_head.bad;
  assign drain_last = drain_head.bad || (rd_word_r + WORD_CNT_W'(1) == drain_head.words);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r  <= '0;
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= drain_issue;
      if (drain_read) rd_word_r <= drain_last ? '0 : rd_word_r + WORD_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_issue) begin
      d1_half_r    <= drain_half_r;
      d1_r.nowrite <= drain_head.bad;
      d1_r.bank    <= drain_head.bank;
      d1_r.slot    <= drain_head.slot;
      d1_r.cand    <= drain_head.cand;
      d1_r.word    <= rd_word_r[WORD_W-1:0];
      d1_r.last    <= drain_last;
      d1_r.err     <= drain_last & half_err_r[drain_half_r];
      d1_r.data    <= '0;
    end
  end

  always_comb begin
    d1_entry      = d1_r;
    d1_entry.data = limited;
    d1_entry.err  = d1_r.err | (~d1_r.nowrite & ram_uncorr[d1_half_r]);
  end

  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      limited[lane] = (ram_rdata[d1_half_r][lane] == 8'h80) ?
          LLR_W'(-LLR_MAX) : ram_rdata[d1_half_r][lane];
    end
  end

  // DRAIN QUEUE
  // Up to two entries leave a cycle: the head, and the word behind it when
  // the two are words of one candidate, which always sit in opposite halves.
  assign fifo_push = d1_valid_r;
  assign fifo_head = fifo_r[fifo_rd_r];
  assign fifo_next = fifo_r[fifo_rd_r+FIFO_PTR_W'(1)];
  assign fifo_pop = (fifo_count_r != '0) && (fifo_head.nowrite || i_bw_grant[0]);
  assign fifo_pop_next = fifo_pop && i_bw_grant[1];
  assign fifo_pops = FIFO_CNT_W'(fifo_pop) + FIFO_CNT_W'(fifo_pop_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_rd_r    <= '0;
      fifo_wr_r    <= '0;
      fifo_count_r <= '0;
      cand_err_r   <= 1'b0;
    end else begin
      if (fifo_push) fifo_wr_r <= fifo_wr_r + FIFO_PTR_W'(1);
      fifo_rd_r    <= fifo_rd_r + FIFO_PTR_W'(fifo_pops);
      fifo_count_r <= fifo_count_r + FIFO_CNT_W'(fifo_push) - fifo_pops;
      if (fifo_pop) cand_err_r <= ev_last ? 1'b0 : ev_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) fifo_r[fifo_wr_r] <= d1_entry;
  end

  // BANK WRITES AND EVENT
  assign o_bw_valid[0] = (fifo_count_r != '0) && !fifo_head.nowrite;
  assign o_bw_valid[1] = (fifo_count_r > FIFO_CNT_W'(1)) && !fifo_head.last && !fifo_next.nowrite;
  assign o_bw_urgent = 32'(fifo_count_r) >= URGENT_WORDS;
  assign o_bw_bank = fifo_head.bank;
  assign o_bw_addr[0] = {fifo_head.cand, fifo_head.word};
  assign o_bw_addr[1] = {fifo_next.cand, fifo_next.word};
  assign o_bw_data[0] = fifo_head.data;
  assign o_bw_data[1] = fifo_next.data;

  // A pair is two words of one candidate, so the head names the event.
  logic unused_next_slot;

  assign unused_next_slot = ^fifo_next.slot;
  assign ev_last = fifo_pop_next ? fifo_next.last : fifo_head.last;
  assign ev_err = cand_err_r | fifo_head.err | (fifo_pop_next & fifo_next.err);
  assign o_ev_valid = fifo_pop && ev_last;

  always_comb begin
    o_ev.bank = fifo_head.bank;
    o_ev.slot = fifo_head.slot;
    o_ev.cand = fifo_head.cand;
    if (fifo_head.nowrite) o_ev.status = CAND_LLR_ERROR;
    else if (ev_err) o_ev.status = CAND_MEM_ERROR;
    else o_ev.status = CAND_OK;
  end

  // BUSY BANKS
  always_comb begin
    o_busy = '0;
    if (queued_r != '0) o_busy[entry_r[drain_half_r].bank] = 1'b1;
    if (queued_r == 2'd2) o_busy[entry_r[~drain_half_r].bank] = 1'b1;
    if (d1_valid_r) o_busy[d1_r.bank] = 1'b1;
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      if (FIFO_CNT_W'(k) < fifo_count_r) o_busy[fifo_r[fifo_rd_r+FIFO_PTR_W'(k)].bank] = 1'b1;
    end
  end

  // ECC
  assign o_err_corr   = 2'(ram_corr[0]) + 2'(ram_corr[1]);
  assign o_err_uncorr = 2'(ram_uncorr[0]) + 2'(ram_uncorr[1]);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar h = 0; h < HALVES; h++) begin : g_half_check
    a_no_read_write_same_word :
    assert property (ram_re[h] && ram_we[h] |-> ram_raddr[h] != ram_waddr[h])
    else $error("fth_llr_stage: half %0d word %0d read and written together", h, ram_waddr[h]);
  end

  a_one_reader :
  assert property (!(i_wr_valid && i_wr.rmw && drain_read && fill_half_r == drain_half_r))
  else $error("fth_llr_stage: fill and drain read the same half");

  a_fill_not_draining :
  assert property (i_wr_valid |-> queued_r != 2'd2 && (queued_r == '0 || fill_half_r != drain_half_r))
  else $error("fth_llr_stage: write into a half that is waiting to drain");

  a_hand_free :
  assert property (i_hand_valid |-> queued_r != 2'd2)
  else $error("fth_llr_stage: handover with both halves queued");

  // The parent grants an urgent head write, so the drain never waits for
  // queue credit because of a load.
  a_queue_backlog :
  assert property (32'(fifo_count_r) <= URGENT_WORDS)
  else $error("fth_llr_stage: drain queue holds %0d words", fifo_count_r);

  a_grant_valid :
  assert property ((!i_bw_grant[0] || o_bw_valid[0]) &&
    (!i_bw_grant[1] || (o_bw_valid[1] && i_bw_grant[0])))
  else $error("fth_llr_stage: bank write granted without a word");

  a_urgent_granted :
  assert property (o_bw_urgent && o_bw_valid[0] |-> i_bw_grant[0])
  else $error("fth_llr_stage: urgent bank write held back");

  a_pair_halves :
  assert property (o_bw_valid[1] |->
    fifo_next.bank == fifo_head.bank && fifo_next.cand == fifo_head.cand &&
      fifo_next.word == fifo_head.word + WORD_W'(1) && !fifo_next.nowrite)
  else $error("fth_llr_stage: paired bank write is not the next word of the candidate");

  a_fifo_bounds :
  assert property (32'(fifo_count_r) <= FIFO_DEPTH && !(fifo_push && fifo_count_r == FIFO_CNT_W'(FIFO_DEPTH) && !fifo_pop))
  else $error("fth_llr_stage: drain queue overflow");

  a_words_in_range :
  assert property (i_hand_valid && !i_hand.bad |->
    i_hand.words != '0 && i_hand.words <= WORD_CNT_W'(CAND_WORDS))
  else $error("fth_llr_stage: handover of %0d words", i_hand.words);

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_sum_check
    logic signed [LLR_W:0] exact;

    assign exact = $signed(
        {s2_old_r[lane][LLR_W-1], s2_old_r[lane]}
    ) + $signed(
        {s2_r.data[lane][LLR_W-1], s2_r.data[lane]}
    );

    a_sum_exact :
    assert property (s2_valid_r && s2_r.rmw |-> exact >= -(LLR_W + 1)'(LLR_MAX + 1) &&
      exact <= (LLR_W + 1)'(LLR_MAX))
    else $error("fth_llr_stage: repetition sum overflows in lane %0d", lane);
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_latency_check
    a_read_latency :
    assert property (ram_rvalid[h] == $past(ram_re[h]))
    else $error("fth_llr_stage: half %0d read latency is not one cycle", h);
  end
`endif

endmodule
