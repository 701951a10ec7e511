module fth_enc_job_env
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_rm_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_now,
    input logic        i_enc_abort,

    input logic          i_ejob_valid,
    input fth_enc_job_t  i_ejob,
    input logic          i_epay_valid,
    input fth_pay_beat_t i_epay,

    input logic            i_emask_req_ready,
    input logic            i_emask_valid,
    input fth_emask_beat_t i_emask,

    input logic       i_cb_tready,
    input logic       i_estat_ready,
    input logic [3:0] i_rm_watch      // formal only, the job that the rate matcher proof follows
);

  localparam int unsigned ENC_JOBS = 4;
  localparam int unsigned HDR_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;

  // ENCODER AND RATE MATCHER
  logic                           ejob_ready;
  logic                           epay_ready;
  logic                           emask_req_valid;
  fth_emask_req_t                 emask_req;
  logic                           emask_ready;
  logic                           frame_valid;
  logic                           frame_ready;
  fth_enc_frame_t                 frame;
  logic                           cw_valid;
  logic                           cw_ready;
  fth_cw_beat_t                   cw;
  logic                           cb_tvalid;
  logic           [CB_DATA_W-1:0] cb_tdata;
  logic                           cb_tlast;
  logic           [CB_USER_W-1:0] cb_tuser;
  logic                           estat_valid;
  fth_status_t                    estat;
  logic           [          5:0] unused_out;

  fth_enc u_enc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (i_now),
      .i_enc_abort      (i_enc_abort),
      .i_ejob_valid     (i_ejob_valid),
      .o_ejob_ready     (ejob_ready),
      .i_ejob           (i_ejob),
      .i_epay_valid     (i_epay_valid),
      .o_epay_ready     (epay_ready),
      .i_epay           (i_epay),
      .o_emask_req_valid(emask_req_valid),
      .i_emask_req_ready(i_emask_req_ready),
      .o_emask_req      (emask_req),
      .i_emask_valid    (i_emask_valid),
      .o_emask_ready    (emask_ready),
      .i_emask          (i_emask),
      .o_frame_valid    (frame_valid),
      .i_frame_ready    (frame_ready),
      .o_frame          (frame),
      .o_cw_valid       (cw_valid),
      .i_cw_ready       (cw_ready),
      .o_cw             (cw),
      .o_idle           (unused_out[0]),
      .o_ecc_corr       (unused_out[1]),
      .o_ecc_uncorr     (unused_out[2])
  );

  fth_rm u_rm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (i_now),
      .i_enc_abort  (i_enc_abort),
      .i_frame_valid(frame_valid),
      .o_frame_ready(frame_ready),
      .i_frame      (frame),
      .i_cw_valid   (cw_valid),
      .o_cw_ready   (cw_ready),
      .i_cw         (cw),
      .o_cb_tvalid  (cb_tvalid),
      .i_cb_tready  (i_cb_tready),
      .o_cb_tdata   (cb_tdata),
      .o_cb_tlast   (cb_tlast),
      .o_cb_tuser   (cb_tuser),
      .o_estat_valid(estat_valid),
      .i_estat_ready(i_estat_ready),
      .o_estat      (estat),
      .o_idle       (unused_out[3]),
      .o_ecc_corr   (unused_out[4]),
      .o_ecc_uncorr (unused_out[5])
  );

  // RECORDS OF THE TWO UNITS
  logic            [ ENC_JOBS-1:0][RING_IDX_W-1:0] enc_ring;
  logic            [ ENC_JOBS-1:0][  CB_TAG_W-1:0] enc_tag;
  logic            [ ENC_JOBS-1:0][   ENC_E_W-1:0] enc_e;
  logic            [ ENC_JOBS-1:0]                 enc_axi;
  logic            [ ENC_JOBS-1:0]                 enc_illegal;
  logic            [ ENC_JOBS-1:0]                 enc_mem;
  logic            [ ENC_JOBS-1:0]                 enc_aborted;
  logic            [ ENC_JOBS-1:0]                 enc_pay_done;
  logic            [          1:0]                 crc_lasts;
  logic                                            crc_ordered;
  fth_enc_frame_t  [HDR_DEPTH-1:0]                 hdr;
  fth_rm_out_job_t [OUT_DEPTH-1:0]                 out;

  for (genvar j = 0; j < ENC_JOBS; j++) begin : g_enc
    assign enc_ring[j]     = u_enc.entry_r[j].ring_idx;
    assign enc_tag[j]      = u_enc.entry_r[j].tag;
    assign enc_e[j]        = u_enc.entry_r[j].e;
    assign enc_axi[j]      = u_enc.entry_r[j].axi_err;
    assign enc_illegal[j]  = u_enc.entry_r[j].illegal;
    assign enc_mem[j]      = u_enc.entry_r[j].mem_err;
    assign enc_aborted[j]  = u_enc.entry_r[j].aborted;
    assign enc_pay_done[j] = u_enc.entry_r[j].pay_done;
  end

  assign crc_lasts = 2'(u_enc.u_crc.beat_valid_r && u_enc.u_crc.last_r) +
      2'(u_enc.u_crc.aligned_valid_r && u_enc.u_crc.aligned_last_r) + 2'(u_enc.u_crc.tail_r);

  assign crc_ordered = !(u_enc.u_crc.tail_r && (u_enc.u_crc.beat_valid_r ||
      u_enc.u_crc.aligned_valid_r)) && !(u_enc.u_crc.aligned_valid_r &&
      u_enc.u_crc.aligned_last_r && u_enc.u_crc.beat_valid_r);

  for (genvar j = 0; j < HDR_DEPTH; j++) begin : g_hdr
    assign hdr[j] = fth_enc_frame_t'(u_rm.u_header_fifo.data_r[j]);
  end

  for (genvar j = 0; j < OUT_DEPTH; j++) begin : g_out
    assign out[j] = fth_rm_out_job_t'(u_rm.u_out_fifo.data_r[j]);
  end

  fth_enc_job_check #(
      .ENC_JOBS(ENC_JOBS)
  ) u_job_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_enc_abort),
      .i_take_job    (i_ejob_valid && ejob_ready),
      .i_ejob        (i_ejob),
      .i_take_beat   (i_epay_valid && epay_ready),
      .i_beat_mem_err(i_epay.mem_err),
      .i_head        (u_enc.head_r),
      .i_tail        (u_enc.tail_r),
      .i_ring        (enc_ring),
      .i_tag         (enc_tag),
      .i_e           (enc_e),
      .i_axi         (enc_axi),
      .i_illegal     (enc_illegal),
      .i_mem         (enc_mem),
      .i_aborted     (enc_aborted),
      .i_pay_done    (enc_pay_done),
      .i_intake_beats(u_enc.beats_left_r),
      .i_intake_job  (u_enc.intake_job_r),
      .i_intake_store(u_enc.intake_store_r),
      .i_crc_busy    (u_enc.crc_busy),
      .i_crc_lasts   (crc_lasts),
      .i_crc_ordered (crc_ordered),
      .i_frame_valid (frame_valid),
      .i_frame       (frame)
  );

  // The proof follows one job of a free count. Simulation follows every
  // count at once.
`ifdef FORMAL
  localparam int unsigned WATCHES = 1;
`else
  localparam int unsigned WATCHES = 16;
`endif

  logic [3:0] rm_watch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rm_watch_r <= i_rm_watch;
  end

  for (genvar w = 0; w < WATCHES; w++) begin : g_rm_check
    fth_enc_rm_check #(
        .HDR_DEPTH(HDR_DEPTH),
        .OUT_DEPTH(OUT_DEPTH)
    ) u_rm_check (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_abort        (i_enc_abort),
        .i_watch        ((WATCHES == 1) ? rm_watch_r : 4'(w)),
        .i_frame_valid  (frame_valid),
        .i_frame        (frame),
        .i_hdr          (hdr),
        .i_hdr_mark     (u_rm.u_header_fifo.mark_r),
        .i_hdr_rd       (u_rm.u_header_fifo.rd_ptr_r),
        .i_hdr_wr       (u_rm.u_header_fifo.wr_ptr_r),
        .i_hdr_count    (u_rm.u_header_fifo.count_r),
        .i_prep_held    (u_rm.prep_held_r),
        .i_prep_work    (u_rm.u_prep.state_r != 2'd0),
        .i_prep_done    (u_rm.u_prep.done_r),
        .i_prep_job     (u_rm.prep_job_r),
        .i_prep_aborted (u_rm.prep_aborted_r),
        .i_out          (out),
        .i_out_mark     (u_rm.u_out_fifo.mark_r),
        .i_out_rd       (u_rm.u_out_fifo.rd_ptr_r),
        .i_out_wr       (u_rm.u_out_fifo.wr_ptr_r),
        .i_out_count    (u_rm.u_out_fifo.count_r),
        .i_drain_state  (u_rm.u_drain.state_r),
        .i_drain_job    (u_rm.u_drain.job_r),
        .i_drain_code   (u_rm.u_drain.code_r),
        .i_drain_started(u_rm.u_drain.started_r),
        .i_drain_cut    (u_rm.u_drain.cut_pending_r),
        .i_drain_beats  (u_rm.u_drain.beats_left_r),
        .i_drain_words  (u_rm.u_drain.words_left_r),
        .i_drain_half   (u_rm.u_drain.half_r),
        .i_estat_valid  (estat_valid),
        .i_estat_ready  (i_estat_ready),
        .i_estat        (estat)
    );
  end

  // INPUT RULES
  // The fetcher holds a job until it is taken, hands out ring indices in
  // sequence on a ring of 256 entries, and sends the payload beats that A
  // asks for, none after a failed read.
  logic         ejob_wait_r;
  fth_enc_job_t ejob_r;
  logic         ejob_held;
  logic         ejob_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ejob_wait_r <= 1'b0;
    else ejob_wait_r <= i_ejob_valid & ~ejob_ready;
  end

  always_ff @(posedge i_clk) ejob_r <= i_ejob;

  assign ejob_held = !ejob_wait_r || (i_ejob_valid && i_ejob == ejob_r);
  assign ejob_legal = !i_ejob_valid || (i_ejob.ring_idx == u_job_check.accepted_r &&
      i_ejob.pay_beats == (i_ejob.axi_err ? '0 : enc_pay_beats(
      i_ejob.desc.a
  )));

  // The rate matcher proof cuts fth_enc at its outputs. Its headers then
  // follow what the encoder proof shows of them: each is taken in the cycle
  // it is offered, and a JOB_OK header has a legal E.
  logic frame_legal;

  assign frame_legal = !frame_valid ||
      (frame_ready && (frame.code != JOB_OK || (frame.e != '0 && 32'(frame.e) <= ENC_E_MAX)));

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb if (first_r) assume (!i_rst_n);

  m_ejob_held :
  assume property (@(posedge i_clk) !i_rst_n || ejob_held);
  m_ejob_legal :
  assume property (@(posedge i_clk) !i_rst_n || ejob_legal);
`ifdef FTH_ENC_RM_SIDE
  m_frame_legal :
  assume property (@(posedge i_clk) !i_rst_n || frame_legal);
`endif
`else
  m_ejob_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ejob_held)
  else $error("fth_enc_job_env: job changed before it was taken");
  m_ejob_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ejob_legal)
  else $error("fth_enc_job_env: job out of sequence or with the wrong beat count");
  m_frame_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) frame_legal)
  else $error("fth_enc_job_env: header not taken or with an illegal E");
`endif

endmodule
