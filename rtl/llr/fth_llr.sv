// LLR ingest, candidate banks and engine loads with rate recovery.
module fth_llr
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter string BANK_MACRO = "fakeram7_256x256",
    parameter string STAGE_MACRO = "fakeregfile_32x46",
    parameter int unsigned LOAD_WINDOW = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scrub_busy,
    input logic i_seq_restart,

    // LLR stream
    input  logic                  i_llr_tvalid,
    output logic                  o_llr_tready,
    input  logic [LLR_DATA_W-1:0] i_llr_tdata,
    input  logic [ LLR_LANES-1:0] i_llr_tkeep,
    input  logic                  i_llr_tlast,
    input  logic [LLR_USER_W-1:0] i_llr_tuser,

    // Search unit
    input  logic                        i_batch_valid,
    output logic                        o_batch_ready,
    input  fth_llr_batch_t              i_batch,
    input  logic                        i_close_valid,
    input  logic           [BANK_W-1:0] i_close_bank,
    input  logic                        i_release_valid,
    input  logic           [BANK_W-1:0] i_release_bank,
    output logic                        o_cand_valid,
    output fth_llr_cand_t               o_cand,
    output logic                        o_end_valid,
    output logic           [BANK_W-1:0] o_end_bank,

    // Engine loads
    input  logic          [NUM_ENGINES-1:0] i_load_req_valid,
    output logic          [NUM_ENGINES-1:0] o_load_req_ready,
    input  fth_load_req_t [NUM_ENGINES-1:0] i_load_req,
    output logic          [NUM_ENGINES-1:0] o_load_valid,
    output fth_llr_beat_t [NUM_ENGINES-1:0] o_load_data,
    output logic          [NUM_ENGINES-1:0] o_load_last,
    output logic          [NUM_ENGINES-1:0] o_load_err,

    // Counters and error log
    output logic          [CNT_INC_W-1:0] o_cnt_drop_inc,
    output logic          [CNT_INC_W-1:0] o_cnt_err_inc,
    output logic          [CNT_INC_W-1:0] o_ecc_corr_inc,
    output logic          [CNT_INC_W-1:0] o_ecc_uncorr_inc,
    output logic                          o_log_valid,
    input  logic                          i_log_ready,
    output fth_log_word_t                 o_log_word
);

  // Input register
  logic                                                             stream_ready;
  logic                                                             stream_take;
  fth_llr_in_t                                                      stream_in;
  logic                                                             beat_valid;
  logic                                                             beat_ready;
  fth_llr_in_t                                                      beat;

  // Ingest to staging
  logic                                                             wr_valid;
  fth_stage_wr_t                                                    wr;
  logic                                                             hand_valid;
  fth_stage_hand_t                                                  hand;
  logic                                                             stage_ev_valid;
  fth_llr_cand_t                                                    stage_ev;
  logic            [  NUM_BANKS-1:0]                                stage_busy;
  logic            [  NUM_BANKS-1:0]                                bound;
  logic                                                             stage_corr;
  logic                                                             stage_uncorr;

  // Bank ports
  logic                                                             next_valid;
  logic            [     BANK_W-1:0]                                next_bank;
  logic            [      SUB_W-1:0]                                next_sub;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 wr_next;
  logic                                                             bw_valid;
  logic            [     BANK_W-1:0]                                bw_bank;
  logic            [BANK_ADDR_W-1:0]                                bw_addr;
  fth_llr_word_t                                                    bw_data;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 load_rd_valid;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0][SUB_ADDR_W-1:0] load_rd_addr;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 sub_we;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 sub_corr;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 sub_uncorr;
  logic            [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 sub_rvalid;
  fth_llr_word_t   [  NUM_BANKS-1:0][SUB_BANKS-1:0]                 sub_rdata;
  logic            [  NUM_BANKS-1:0]                                load_busy;
  logic            [  CNT_INC_W-1:0]                                ecc_corr_r;
  logic            [  CNT_INC_W-1:0]                                ecc_uncorr_r;

  // INPUT REGISTER
  // The port is closed in reset and during the scrub.
  assign o_llr_tready   = stream_ready & i_rst_n & ~i_scrub_busy;
  assign stream_take    = i_llr_tvalid & o_llr_tready;
  assign stream_in.data = i_llr_tdata;
  assign stream_in.keep = i_llr_tkeep;
  assign stream_in.last = i_llr_tlast;
  assign stream_in.user = i_llr_tuser;

  fth_llr_skid #(
      .WIDTH($bits(fth_llr_in_t))
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stream_take),
      .o_ready(stream_ready),
      .i_data (stream_in),
      .o_valid(beat_valid),
      .i_ready(beat_ready),
      .o_data (beat)
  );

  // INGEST
  fth_llr_ingest u_ingest (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_seq_restart   (i_seq_restart),
      .i_beat_valid    (beat_valid),
      .o_beat_ready    (beat_ready),
      .i_beat          (beat),
      .i_batch_valid   (i_batch_valid),
      .o_batch_ready   (o_batch_ready),
      .i_batch         (i_batch),
      .i_close_valid   (i_close_valid),
      .i_close_bank    (i_close_bank),
      .i_release_valid (i_release_valid),
      .i_release_bank  (i_release_bank),
      .o_cand_valid    (o_cand_valid),
      .o_cand          (o_cand),
      .o_end_valid     (o_end_valid),
      .o_end_bank      (o_end_bank),
      .o_bound         (bound),
      .o_wr_valid      (wr_valid),
      .o_wr            (wr),
      .o_hand_valid    (hand_valid),
      .o_hand          (hand),
      .i_stage_ev_valid(stage_ev_valid),
      .i_stage_ev      (stage_ev),
      .i_stage_busy    (stage_busy),
      .o_cnt_drop_inc  (o_cnt_drop_inc),
      .o_cnt_err_inc   (o_cnt_err_inc),
      .o_log_valid     (o_log_valid),
      .i_log_ready     (i_log_ready),
      .o_log_word      (o_log_word)
  );

  // STAGING
  fth_llr_stage #(
      .MACRO(STAGE_MACRO)
  ) u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (wr_valid),
      .i_wr        (wr),
      .i_hand_valid(hand_valid),
      .i_hand      (hand),
      .o_next_valid(next_valid),
      .o_next_bank (next_bank),
      .o_next_sub  (next_sub),
      .o_bw_valid  (bw_valid),
      .o_bw_bank   (bw_bank),
      .o_bw_addr   (bw_addr),
      .o_bw_data   (bw_data),
      .o_ev_valid  (stage_ev_valid),
      .o_ev        (stage_ev),
      .o_busy      (stage_busy),
      .o_err_corr  (stage_corr),
      .o_err_uncorr(stage_uncorr)
  );

  // LOADS
  fth_llr_load #(
      .NUM_ENGINES(NUM_ENGINES),
      .WINDOW     (LOAD_WINDOW)
  ) u_load (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(i_load_req_valid),
      .o_req_ready(o_load_req_ready),
      .i_req      (i_load_req),
      .o_valid    (o_load_valid),
      .o_data     (o_load_data),
      .o_last     (o_load_last),
      .o_err      (o_load_err),
      .i_wr_next  (wr_next),
      .o_rd_valid (load_rd_valid),
      .o_rd_addr  (load_rd_addr),
      .i_rd_data  (sub_rdata),
      .i_rd_uncorr(sub_uncorr),
      .o_bank_busy(load_busy)
  );

  // BANKS
  // Each bank is split by word address into eight one-port sub-banks, so
  // word w of a candidate sits in sub-bank w mod 8. The staging write goes
  // first, and the load ports choose their reads a cycle ahead among the
  // sub-banks that it leaves free.
  always_comb begin
    wr_next = '0;
    wr_next[next_bank][next_sub] = next_valid;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar h = 0; h < SUB_BANKS; h++) begin : g_sub
      logic [SUB_ADDR_W-1:0] addr;

      assign sub_we[b][h] = bw_valid && bw_bank == BANK_W'(b) && bw_addr[SUB_W-1:0] == SUB_W'(h);
      assign addr = sub_we[b][h] ? bw_addr[BANK_ADDR_W-1:SUB_W] : load_rd_addr[b][h];

      fth_ram_sp #(
          .WORDS (SUB_WORDS),
          .DATA_W($bits(fth_llr_word_t)),
          .MACRO (BANK_MACRO)
      ) u_ram (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_en        (sub_we[b][h] | load_rd_valid[b][h]),
          .i_we        (sub_we[b][h]),
          .i_addr      (addr),
          .i_wdata     (bw_data),
          .o_rdata     (sub_rdata[b][h]),
          .o_rvalid    (sub_rvalid[b][h]),
          .o_err_corr  (sub_corr[b][h]),
          .o_err_uncorr(sub_uncorr[b][h])
      );
    end
  end

  // ECC COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_r   <= '0;
      ecc_uncorr_r <= '0;
    end else begin
      ecc_corr_r   <= CNT_INC_W'(stage_corr) + CNT_INC_W'($countones(sub_corr));
      ecc_uncorr_r <= CNT_INC_W'(stage_uncorr) + CNT_INC_W'($countones(sub_uncorr));
    end
  end

  assign o_ecc_corr_inc   = ecc_corr_r;
  assign o_ecc_uncorr_inc = ecc_uncorr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Candidates reported complete, for the load check only
  logic [NUM_BANKS-1:0][MAX_CANDS-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || (i_batch_valid && o_batch_ready && i_batch.bound &&
                       i_batch.bank == BANK_W'(b))) begin
        ready_r[b] <= '0;
      end else if (o_cand_valid && o_cand.bank == BANK_W'(b) && o_cand.status == CAND_OK) begin
        ready_r[b][o_cand.cand] <= 1'b1;
      end
    end
  end

  a_stream_held :
  assert property (i_llr_tvalid && !o_llr_tready |=> i_llr_tvalid && $stable(
      {i_llr_tdata, i_llr_tkeep, i_llr_tlast, i_llr_tuser}
  ))
  else $error("fth_llr: stream beat withdrawn or changed while stalled");

  a_closed_in_scrub :
  assert property (i_scrub_busy |-> !o_llr_tready)
  else $error("fth_llr: stream open during the scrub");

  a_batch_held :
  assert property (i_batch_valid && !o_batch_ready |=> i_batch_valid && $stable(i_batch))
  else $error("fth_llr: batch withdrawn or changed while stalled");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_write_bound :
    assert property (|sub_we[b] |-> bound[b])
    else $error("fth_llr: write to bank %0d, which is not bound", b);

    a_one_access :
    assert property ((sub_we[b] & load_rd_valid[b]) == '0)
    else $error("fth_llr: bank %0d sub-bank read and written together", b);

    // A reset of one edge cancels the read asked for in its own cycle.
    a_read_latency :
    assert property (sub_rvalid[b] == $past(i_rst_n ? load_rd_valid[b] : '0))
    else $error("fth_llr: bank %0d read latency is not one cycle", b);

    a_release_idle :
    assert property (i_release_valid && i_release_bank == BANK_W'(b) |->
      !load_busy[b] && !stage_busy[b])
    else $error("fth_llr: bank %0d released while in use", b);
  end

  // A candidate is written only before its event, and loaded only after it.
  a_write_before_ready :
  assert property (bw_valid |-> !ready_r[bw_bank][bw_addr[BANK_ADDR_W-1:WORD_W]])
  else
    $error(
        "fth_llr: write to candidate %0d of bank %0d after its event",
        bw_addr[BANK_ADDR_W-1:WORD_W],
        bw_bank
    );

  for (genvar j = 0; j < NUM_ENGINES; j++) begin : g_load_check
    a_load_ready_cand :
    assert property (i_load_req_valid[j] && o_load_req_ready[j] |->
      bound[i_load_req[j].bank] && ready_r[i_load_req[j].bank][i_load_req[j].cand])
    else
      $error(
          "fth_llr: engine %0d loads candidate %0d of bank %0d before it is complete",
          j,
          i_load_req[j].cand,
          i_load_req[j].bank
      );
  end
`endif

endmodule
