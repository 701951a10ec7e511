// Rate matcher: sub-block interleaving, bit selection and the coded-bit interleaver.
module fth_rm
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_rm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic           [         31:0] i_now,
    input  logic                           i_enc_abort,
    input  logic                           i_frame_valid,
    output logic                           o_frame_ready,
    input  fth_enc_frame_t                 i_frame,
    input  logic                           i_cw_valid,
    output logic                           o_cw_ready,
    input  fth_cw_beat_t                   i_cw,
    output logic                           o_cb_tvalid,
    input  logic                           i_cb_tready,
    output logic           [CB_DATA_W-1:0] o_cb_tdata,
    output logic                           o_cb_tlast,
    output logic           [CB_USER_W-1:0] o_cb_tuser,
    output logic                           o_estat_valid,
    input  logic                           i_estat_ready,
    output fth_status_t                    o_estat,
    output logic                           o_idle,
    output logic                           o_ecc_corr,
    output logic                           o_ecc_uncorr
);

  localparam int unsigned HEADER_DEPTH = 4;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned HEADER_W = $bits(fth_enc_frame_t);
  localparam int unsigned OUT_JOB_W = $bits(fth_rm_out_job_t);

  // HEADER QUEUE
  logic                                        header_full;
  logic                                        header_empty;
  logic            [  HEADER_W-1:0]            header_data;
  logic                                        header_mark;
  logic            [          31:0]            header_mark_cycle;
  logic                                        header_pop;
  fth_enc_frame_t                              header_frame;

  // SHAPE
  logic                                        prep_ready;
  logic                                        prep_valid;
  fth_rm_shape_t                               prep_shape;
  logic                                        prep_held_r;
  fth_enc_frame_t                              prep_job_r;
  logic                                        prep_aborted_r;
  logic                                        prep_aborted;
  logic                                        prep_ok;

  // JOB START
  logic                                        walk_bank_r;
  logic                                        take;
  logic                                        start_walk;
  fth_rm_group_t                               start_group;
  fth_rm_out_job_t                             out_push_job;
  logic            [  CW_BANKS-1:0]            abort_release;

  // DATAPATH
  logic            [  CW_BANKS-1:0]            cw_fresh;
  logic            [  CW_BANKS-1:0]            claim;
  logic                                        cw_empty;
  logic            [ ENC_N_MAX-1:0]            read_bits;
  logic                                        read_err;
  logic                                        read_bank;
  logic            [  CW_BANKS-1:0]            select_release;
  logic                                        walk_ready;
  logic                                        walk_busy;
  logic                                        space_ok;
  logic                                        lane_valid;
  logic            [     LANES-1:0][IDX_W-1:0] lane_idx;
  logic            [LANE_CNT_W-1:0]            lane_count;
  fth_rm_group_t                               lane_group;
  logic                                        bits_valid;
  logic            [     LANES-1:0]            bits;
  logic            [LANE_CNT_W-1:0]            bits_count;
  logic                                        bits_last;
  logic                                        bits_err;
  logic                                        select_busy;
  logic                                        wr_valid;
  logic            [ FB_WORD_W-1:0]            wr_data;
  logic                                        wr_poison;
  logic                                        store_err_event;
  logic                                        pack_busy;
  logic                                        word_valid;
  logic            [ FB_WORD_W-1:0]            word_data;
  logic                                        word_poison;
  logic                                        word_pop;
  logic                                        fbuf_empty;
  logic                                        fb_corr;
  logic                                        fb_uncorr;

  // OUTPUT JOBS
  logic                                        out_full;
  logic                                        out_empty;
  logic            [ OUT_JOB_W-1:0]            out_data;
  logic                                        out_mark;
  logic            [          31:0]            out_mark_cycle;
  logic                                        out_pop;
  logic                                        drain_busy;
  logic            [           1:0]            uncorr_pending_r;
  logic                                        uncorr_out;

  // HEADER QUEUE
  assign o_frame_ready = i_rst_n && !header_full;

  fth_rm_fifo #(
      .WIDTH     (HEADER_W),
      .DEPTH     (HEADER_DEPTH),
      .MARK_STAMP(1'b1)
  ) u_header_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (i_now),
      .i_push      (i_frame_valid && o_frame_ready),
      .i_data      (i_frame),
      .i_pop       (header_pop),
      .i_mark      (i_enc_abort),
      .o_full      (header_full),
      .o_empty     (header_empty),
      .o_data      (header_data),
      .o_mark      (header_mark),
      .o_mark_cycle(header_mark_cycle)
  );

  // SHAPE
  assign header_frame = fth_enc_frame_t'(header_data);
  assign header_pop   = !header_empty && prep_ready;

  fth_rm_prep u_prep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(!header_empty),
      .o_ready(prep_ready),
      .i_e    (header_frame.e),
      .i_n_log(header_frame.n_log),
      .o_valid(prep_valid),
      .i_take (take),
      .o_shape(prep_shape)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_held_r    <= 1'b0;
      prep_aborted_r <= 1'b0;
    end else begin
      if (header_pop) prep_held_r <= 1'b1;
      else if (take) prep_held_r <= 1'b0;
      if (header_pop) prep_aborted_r <= header_mark | i_enc_abort;
      else if (i_enc_abort) prep_aborted_r <= 1'b1;
    end
  end

  // A JOB_OK header has no use for the encoder's ready stamp, so its field
  // keeps the cycle the job was first marked instead.
  always_ff @(posedge i_clk) begin
    if (header_pop) begin
      prep_job_r <= header_frame;
      if (header_frame.code == JOB_OK) begin
        prep_job_r.ready_cycle <= header_mark ? header_mark_cycle : i_now;
      end
    end else if (prep_ok && !prep_aborted_r && i_enc_abort) begin
      prep_job_r.ready_cycle <= i_now;
    end
  end

  // JOB START
  // Jobs leave for the drain in order. A job without a codeword goes at once,
  // and a job aborted before its walk frees its bank without reading it.
  assign prep_aborted = prep_aborted_r | i_enc_abort;
  assign prep_ok = (prep_job_r.code == JOB_OK);
  assign take = prep_valid && !out_full &&
      (!prep_ok || (cw_fresh[walk_bank_r] && (prep_aborted || walk_ready)));
  assign start_walk = take && prep_ok && !prep_aborted;

  // A bank stays full until its last group has read it, so a walk claims
  // its bank at the start and the next job waits for a fresh one.
  always_comb begin
    claim         = '0;
    abort_release = '0;
    if (start_walk) claim[walk_bank_r] = 1'b1;
    if (take && prep_ok && prep_aborted) abort_release[walk_bank_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) walk_bank_r <= 1'b0;
    else if (take && prep_ok) walk_bank_r <= ~walk_bank_r;
  end

  always_comb begin
    start_group          = '0;
    start_group.bank     = walk_bank_r;
    start_group.n_log    = prep_job_r.n_log;
    start_group.mode     = prep_job_r.mode;
    start_group.offset   = prep_shape.offset;
    out_push_job         = '0;
    out_push_job.frame   = prep_job_r;
    out_push_job.aborted = prep_aborted;
    out_push_job.words   = start_walk;
    if (prep_ok && !prep_aborted_r) out_push_job.frame.ready_cycle = i_now;  // pulse at the take
  end

  // CODEWORD STORE
  fth_rm_cw_store u_cw_store (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cw_valid (i_cw_valid),
      .o_cw_ready (o_cw_ready),
      .i_cw       (i_cw),
      .i_claim    (claim),
      .i_release  (select_release | abort_release),
      .i_read_bank(read_bank),
      .o_read_bits(read_bits),
      .o_read_err (read_err),
      .o_fresh    (cw_fresh),
      .o_empty    (cw_empty)
  );

  // INTERLEAVER WALK
  fth_rm_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start_walk),
      .i_shape      (prep_shape),
      .i_group      (start_group),
      .i_space_ok   (space_ok),
      .i_next_single(32'(prep_job_r.e) <= LANES),
      .o_ready      (walk_ready),
      .o_busy       (walk_busy),
      .o_lane_valid (lane_valid),
      .o_lane_idx   (lane_idx),
      .o_lane_count (lane_count),
      .o_lane_group (lane_group)
  );

  // BIT SELECTION
  fth_rm_select u_select (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lane_valid(lane_valid),
      .i_lane_idx  (lane_idx),
      .i_lane_count(lane_count),
      .i_lane_group(lane_group),
      .o_read_bank (read_bank),
      .i_read_bits (read_bits),
      .i_read_err  (read_err),
      .o_release   (select_release),
      .o_bits_valid(bits_valid),
      .o_bits      (bits),
      .o_bits_count(bits_count),
      .o_bits_last (bits_last),
      .o_bits_err  (bits_err),
      .o_busy      (select_busy)
  );

  // PACKING
  fth_rm_pack u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (bits_valid),
      .i_bits     (bits),
      .i_count    (bits_count),
      .i_last     (bits_last),
      .i_err      (bits_err),
      .o_wr_valid (wr_valid),
      .o_wr_data  (wr_data),
      .o_wr_poison(wr_poison),
      .o_err_event(store_err_event),
      .o_busy     (pack_busy)
  );

  // FRAME BUFFER
  fth_rm_fbuf u_fbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_data    (wr_data),
      .i_wr_poison  (wr_poison),
      .o_space_ok   (space_ok),
      .o_word_valid (word_valid),
      .o_word_data  (word_data),
      .o_word_poison(word_poison),
      .i_word_pop   (word_pop),
      .o_empty      (fbuf_empty),
      .o_ecc_corr   (fb_corr),
      .o_ecc_uncorr (fb_uncorr)
  );

  // OUTPUT JOBS
  fth_rm_fifo #(
      .WIDTH     (OUT_JOB_W),
      .DEPTH     (JOB_DEPTH),
      .MARK_STAMP(1'b1)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (i_now),
      .i_push      (take),
      .i_data      (out_push_job),
      .i_pop       (out_pop),
      .i_mark      (i_enc_abort),
      .o_full      (out_full),
      .o_empty     (out_empty),
      .o_data      (out_data),
      .o_mark      (out_mark),
      .o_mark_cycle(out_mark_cycle)
  );

  fth_rm_drain u_drain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_enc_abort     (i_enc_abort),
      .i_job_valid     (!out_empty),
      .i_job           (fth_rm_out_job_t'(out_data)),
      .i_job_mark      (out_mark),
      .i_job_mark_cycle(out_mark_cycle),
      .o_job_pop       (out_pop),
      .i_word_valid    (word_valid),
      .i_word_data     (word_data),
      .i_word_poison   (word_poison),
      .o_word_pop      (word_pop),
      .o_cb_tvalid     (o_cb_tvalid),
      .i_cb_tready     (i_cb_tready),
      .o_cb_tdata      (o_cb_tdata),
      .o_cb_tlast      (o_cb_tlast),
      .o_cb_tuser      (o_cb_tuser),
      .o_estat_valid   (o_estat_valid),
      .i_estat_ready   (i_estat_ready),
      .o_estat         (o_estat),
      .o_busy          (drain_busy)
  );

  // ERROR PULSES
  // A frame buffer error and a codeword parity event can land in one cycle,
  // so the extra one waits and leaves as its own pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncorr_pending_r <= '0;
    end else begin
      uncorr_pending_r <= uncorr_pending_r + {1'b0, fb_uncorr} + {1'b0, store_err_event}
          - {1'b0, uncorr_out};
    end
  end

  assign uncorr_out = fb_uncorr | store_err_event | (uncorr_pending_r != '0);
  assign o_ecc_corr = fb_corr;
  assign o_ecc_uncorr = uncorr_out;

  assign o_idle = header_empty && !prep_held_r && !walk_busy && !select_busy && !pack_busy &&
      out_empty && !drain_busy && fbuf_empty && cw_empty && (uncorr_pending_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_valid && !o_frame_ready |=> i_frame_valid && $stable(
      i_frame
  ))
  else $error("fth_rm: frame header changed before it was taken");

  a_cb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cb_tvalid && !i_cb_tready |=> o_cb_tvalid && $stable(
      {o_cb_tdata, o_cb_tlast, o_cb_tuser}
  ));

  a_ok_frame_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_valid && i_frame.code == JOB_OK |->
      i_frame.e != '0 && 32'(i_frame.e) <= ENC_E_MAX && i_frame.n_log >= LOG_N_W'(5) &&
      i_frame.n_log <= LOG_N_W'(ENC_LOG_N_MAX));

  a_prep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep_valid |-> prep_held_r);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (select_release & abort_release) == '0);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_frame_ready && !o_cw_ready &&
      !o_cb_tvalid && !o_estat_valid);
`endif

endmodule
