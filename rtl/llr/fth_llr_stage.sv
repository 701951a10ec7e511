// Staging accumulator that sums repeated LLRs and writes each finished word to its bank.
module fth_llr_stage
  import fth_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter string MACRO = "fakeregfile_32x46"
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beats and handovers from ingest
    input logic            i_wr_valid,
    input fth_stage_wr_t   i_wr,
    input logic            i_hand_valid,
    input fth_stage_hand_t i_hand,

    // Bank write, and the sub-bank of the next cycle's write
    output logic                            o_next_valid,
    output logic          [     BANK_W-1:0] o_next_bank,
    output logic          [      SUB_W-1:0] o_next_sub,
    output logic                            o_bw_valid,
    output logic          [     BANK_W-1:0] o_bw_bank,
    output logic          [BANK_ADDR_W-1:0] o_bw_addr,
    output fth_llr_word_t                   o_bw_data,

    // Candidate complete
    output logic                          o_ev_valid,
    output fth_llr_cand_t                 o_ev,
    output logic          [NUM_BANKS-1:0] o_busy,

    output logic o_err_corr,
    output logic o_err_uncorr
);

  // RAM port
  logic                              ram_re;
  logic                              ram_we;
  fth_llr_word_t                     ram_rdata;
  logic                              ram_rvalid;
  logic                              ram_uncorr;

  // Accumulate pipeline
  logic                              s1_valid_r;
  fth_stage_wr_t                     s1_r;
  logic                              s1_hand_valid_r;
  fth_stage_hand_t                   s1_hand_r;
  logic                              s2_valid_r;
  fth_stage_wr_t                     s2_r;
  fth_llr_word_t                     s2_old_r;
  logic                              s2_uncorr_r;
  logic                              s2_hand_valid_r;
  fth_stage_hand_t                   s2_hand_r;
  fth_llr_word_t                     sum;
  logic                              cand_err_r;

  // Bank write and event
  logic                              s3_valid_r;
  logic            [     BANK_W-1:0] s3_bank_r;
  logic            [BANK_ADDR_W-1:0] s3_addr_r;
  fth_llr_word_t                     s3_data_r;
  logic                              ev_valid_r;
  fth_llr_cand_t                     ev_r;

  // STAGING RAM
  // A repeated beat reads its word here, and a sum that more beats will add
  // to is written back. The read for a beat of pass p + 1 comes 32 cycles
  // after the write of pass p, so no read meets a write in flight.
  assign ram_re = i_wr_valid && i_wr.rmw;
  assign ram_we = s2_valid_r && !s2_r.complete;

  fth_ram_1r1w #(
      .WORDS (CAND_WORDS),
      .DATA_W($bits(fth_llr_word_t)),
      .MACRO (MACRO)
  ) u_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (ram_re),
      .i_raddr     (i_wr.word),
      .i_we        (ram_we),
      .i_waddr     (s2_r.word),
      .i_wdata     (sum),
      .o_rdata     (ram_rdata),
      .o_rvalid    (ram_rvalid),
      .o_err_corr  (o_err_corr),
      .o_err_uncorr(ram_uncorr)
  );

  assign o_err_uncorr = ram_uncorr;

  // ACCUMULATE PIPELINE
  // The handover travels with the last beat of its candidate, or alone for
  // a bad one, so events keep the order of the candidates.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r      <= 1'b0;
      s1_hand_valid_r <= 1'b0;
      s2_valid_r      <= 1'b0;
      s2_hand_valid_r <= 1'b0;
    end else begin
      s1_valid_r      <= i_wr_valid;
      s1_hand_valid_r <= i_hand_valid;
      s2_valid_r      <= s1_valid_r;
      s2_hand_valid_r <= s1_hand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r        <= i_wr;
    s1_hand_r   <= i_hand;
    s2_r        <= s1_r;
    s2_hand_r   <= s1_hand_r;
    s2_old_r    <= ram_rdata;
    s2_uncorr_r <= s1_r.rmw & ram_uncorr;
  end

  // At most four copies of a 6-bit LLR meet in one sum, so eight bits hold
  // it exactly and the limit is applied once, on the way to the bank.
  always_comb begin
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      sum[lane] = s2_r.rmw ? s2_old_r[lane] + s2_r.data[lane] : s2_r.data[lane];
    end
  end

  // An uncorrectable staging read fails the candidate.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_err_r <= 1'b0;
    end else if (s2_valid_r) begin
      if (s2_r.first) cand_err_r <= 1'b0;
      else if (s2_uncorr_r) cand_err_r <= 1'b1;
    end
  end

  // BANK WRITE AND EVENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      ev_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && s2_r.complete;
      ev_valid_r <= s2_hand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_bank_r <= s2_r.bank;
    s3_addr_r <= {s2_r.cand, s2_r.word};
    for (int lane = 0; lane < LLR_LANES; lane++) begin
      s3_data_r[lane] <= (sum[lane] == 8'h80) ? LLR_W'(-LLR_MAX) : sum[lane];
    end
  end

  // The event leaves with the bank write of the candidate's last word.
  always_ff @(posedge i_clk) begin
    ev_r.bank <= s2_hand_r.bank;
    ev_r.slot <= s2_hand_r.slot;
    ev_r.cand <= s2_hand_r.cand;
    if (s2_hand_r.bad) ev_r.status <= CAND_LLR_ERROR;
    else if (s2_uncorr_r || (!s2_r.first && cand_err_r)) ev_r.status <= CAND_MEM_ERROR;
    else ev_r.status <= CAND_OK;
  end

  assign o_next_valid = s2_valid_r && s2_r.complete;
  assign o_next_bank  = s2_r.bank;
  assign o_next_sub   = s2_r.word[SUB_W-1:0];
  assign o_bw_valid   = s3_valid_r;
  assign o_bw_bank    = s3_bank_r;
  assign o_bw_addr    = s3_addr_r;
  assign o_bw_data    = s3_data_r;
  assign o_ev_valid   = ev_valid_r;
  assign o_ev         = ev_r;

  // BUSY BANKS
  always_comb begin
    o_busy = '0;
    if (s1_valid_r) o_busy[s1_r.bank] = 1'b1;
    if (s1_hand_valid_r) o_busy[s1_hand_r.bank] = 1'b1;
    if (s2_valid_r) o_busy[s2_r.bank] = 1'b1;
    if (s2_hand_valid_r) o_busy[s2_hand_r.bank] = 1'b1;
    if (s3_valid_r) o_busy[s3_bank_r] = 1'b1;
    if (ev_valid_r) o_busy[ev_r.bank] = 1'b1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  // A reset of one edge cancels the read asked for in its own cycle.
  default disable iff (!i_rst_n); a_read_latency :
  assert property (ram_rvalid == $past(i_rst_n && ram_re))
  else $error("fth_llr_stage: read latency is not one cycle");

  a_no_read_write_same_word :
  assert property (ram_re && ram_we |-> i_wr.word != s2_r.word)
  else $error("fth_llr_stage: word %0d read and written together", s2_r.word);

  a_hand_with_last :
  assert property (i_hand_valid && !i_hand.bad |-> i_wr_valid && i_wr.complete &&
    i_wr.bank == i_hand.bank && i_wr.cand == i_hand.cand)
  else $error("fth_llr_stage: good handover without the last beat of its candidate");

  a_first_not_added :
  assert property (i_wr_valid && i_wr.first |-> !i_wr.rmw)
  else $error("fth_llr_stage: first beat of a candidate adds to a staged word");

  for (genvar lane = 0; lane < LLR_LANES; lane++) begin : g_sum_check
    logic signed [LLR_W:0] exact;

    assign exact = $signed(
        {s2_old_r[lane][LLR_W-1], s2_old_r[lane]}
    ) + $signed(
        {s2_r.data[lane][LLR_W-1], s2_r.data[lane]}
    );

    // Once a staged word of the candidate has read back uncorrectable, the
    // candidate fails and its sums may be anything.
    a_sum_exact :
    assert property (s2_valid_r && s2_r.rmw && !s2_uncorr_r && !cand_err_r |-> exact >= -(LLR_W + 1)'(LLR_MAX + 1) &&
      exact <= (LLR_W + 1)'(LLR_MAX))
    else $error("fth_llr_stage: repetition sum overflows in lane %0d", lane);
  end
`endif

endmodule
