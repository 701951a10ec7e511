module fth_enc_rm_check
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_rm_pkg::*;
#(
    parameter  int unsigned HDR_DEPTH = 4,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned HDR_PTR_W = $clog2(HDR_DEPTH),
    localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_abort,
    input logic [3:0] i_watch,  // the job followed, counted modulo 16

    // headers, taken whenever offered
    input logic           i_frame_valid,
    input fth_enc_frame_t i_frame,

    // header queue and shape stage
    input fth_enc_frame_t [HDR_DEPTH-1:0] i_hdr,
    input logic           [HDR_DEPTH-1:0] i_hdr_mark,
    input logic           [HDR_PTR_W-1:0] i_hdr_rd,
    input logic           [HDR_PTR_W-1:0] i_hdr_wr,
    input logic           [  HDR_PTR_W:0] i_hdr_count,
    input logic                           i_prep_held,
    input logic                           i_prep_work,    // fth_rm_prep computing a shape
    input logic                           i_prep_done,
    input fth_enc_frame_t                 i_prep_job,
    input logic                           i_prep_aborted,

    // output queue and drain
    input fth_rm_out_job_t [ OUT_DEPTH-1:0] i_out,
    input logic            [ OUT_DEPTH-1:0] i_out_mark,
    input logic            [ OUT_PTR_W-1:0] i_out_rd,
    input logic            [ OUT_PTR_W-1:0] i_out_wr,
    input logic            [   OUT_PTR_W:0] i_out_count,
    input logic            [           2:0] i_drain_state,
    input fth_enc_frame_t                   i_drain_job,
    input fth_job_code_e                    i_drain_code,
    input logic                             i_drain_started,
    input logic                             i_drain_cut,
    input logic            [BEAT_CNT_W-1:0] i_drain_beats,    // beats not yet loaded
    input logic            [  FB_CNT_W-1:0] i_drain_words,    // words not yet popped
    input logic                             i_drain_half,

    // status port
    input logic        i_estat_valid,
    input logic        i_estat_ready,
    input fth_status_t i_estat
);

  // Jobs are counted modulo 16, more than the unit holds, so a count names
  // one held job.
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned HELD_MAX = HDR_DEPTH + OUT_DEPTH + 3;
  localparam logic [2:0] D_IDLE = 3'd0;
  localparam logic [2:0] D_STREAM = 3'd1;
  localparam logic [2:0] D_LAST = 3'd2;
  localparam logic [2:0] D_DROP = 3'd3;
  localparam logic [2:0] D_STATUS = 3'd4;

  // JOB COUNTS
  logic             take_status;
  logic [SEQ_W-1:0] headers_r;
  logic [SEQ_W-1:0] statuses_r;
  logic [SEQ_W-1:0] held;

  assign take_status = i_estat_valid & i_estat_ready;
  assign held = headers_r - statuses_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      headers_r  <= '0;
      statuses_r <= '0;
    end else begin
      headers_r  <= headers_r + SEQ_W'(i_frame_valid);
      statuses_r <= statuses_r + SEQ_W'(take_status);
    end
  end

  // POSITIONS
  // Held jobs in age order: the offered status, the drain, the output queue,
  // the shape stage and the header queue.
  logic             drain_busy;
  logic [SEQ_W-1:0] drain_pos;
  logic [SEQ_W-1:0] out_pos;
  logic [SEQ_W-1:0] prep_pos;
  logic [SEQ_W-1:0] hdr_pos;
  logic [SEQ_W-1:0] abort_from;

  assign drain_busy = (i_drain_state != D_IDLE);
  assign drain_pos = statuses_r + SEQ_W'(i_estat_valid);
  assign out_pos = drain_pos + SEQ_W'(drain_busy);
  assign prep_pos = out_pos + SEQ_W'(i_out_count);
  assign hdr_pos = prep_pos + SEQ_W'(i_prep_held);

  // An abort catches every held job down to a drain frame that has not
  // loaded its last beat, and a header taken in the pulse cycle.
  assign abort_from = drain_pos + SEQ_W'(drain_busy && i_drain_state != D_STREAM);

  // WATCHED JOB
  // One job is followed, the next header whose count matches i_watch, which
  // the proof leaves free. Records at other positions are not compared.
  logic                           watch_seen_r;
  logic          [RING_IDX_W-1:0] ring_r;
  logic          [  CB_TAG_W-1:0] tag_r;
  fth_job_code_e                  code_r;
  logic                           abort_r;
  logic                           watch_held;

  assign watch_held = watch_seen_r && SEQ_W'(i_watch - statuses_r) < held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_seen_r <= 1'b0;
    end else if (i_frame_valid && headers_r == i_watch) begin
      watch_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_abort && SEQ_W'(i_watch - abort_from) < headers_r - abort_from) abort_r <= 1'b1;
    if (i_frame_valid && headers_r == i_watch) begin
      ring_r  <= i_frame.ring_idx;
      tag_r   <= i_frame.tag;
      code_r  <= i_frame.code;
      abort_r <= i_abort;
    end
  end

  // A failed header keeps its code. A JOB_OK header ends as JOB_OK, or as
  // JOB_ABORTED or JOB_MEM_ERROR when its frame is dropped or cut.
  function automatic logic code_fits(input fth_job_code_e code, input logic ok_allowed);
    if (code_r != JOB_OK) return code == code_r;
    if (code == JOB_OK) return ok_allowed;
    return code == JOB_MEM_ERROR || code == JOB_ABORTED;
  endfunction

  // A held record fits its job, and the watched job's record is its header.
  function automatic logic record_fits(input logic [SEQ_W-1:0] job, input fth_enc_frame_t frame);
    if (frame.code == JOB_OK && (frame.e == '0 || 32'(frame.e) > ENC_E_MAX)) return 1'b0;
    if (!watch_seen_r || job != i_watch) return 1'b1;
    return frame.ring_idx == ring_r && frame.tag == tag_r && frame.code == code_r;
  endfunction

  // STATUS
  logic watch_status;
  logic status_in_order;
  logic status_tagged;
  logic status_code;
  logic status_abort;

  assign watch_status = watch_seen_r && statuses_r == i_watch;
  assign status_in_order = !watch_status || i_estat.ring_idx == ring_r;
  assign status_tagged = !watch_status || i_estat.seq_tag == 16'(tag_r);
  assign status_code = !watch_status || code_fits(i_estat.code, 1'b1);
  assign status_abort = !watch_status || !abort_r || i_estat.code != JOB_OK;

  // TRACKING
  // Each record must agree with the job at its position, which the
  // induction cannot learn on its own.
  logic hdr_tracked;
  logic out_tracked;
  logic prep_tracked;
  logic drain_tracked;
  logic count_tracked;
  logic tracked;

  always_comb begin
    hdr_tracked = i_hdr_count <= (HDR_PTR_W + 1)'(HDR_DEPTH) &&
        i_hdr_wr == i_hdr_rd + HDR_PTR_W'(i_hdr_count);
    for (int i = 0; i < HDR_DEPTH; i++) begin
      logic [HDR_PTR_W-1:0] h;
      logic [    SEQ_W-1:0] job;
      h   = i_hdr_rd + HDR_PTR_W'(i);
      job = hdr_pos + SEQ_W'(i);
      if ((HDR_PTR_W + 1)'(i) < i_hdr_count && (!record_fits(
              job, i_hdr[h]
          ) || (job == i_watch && watch_held && abort_r && !i_hdr_mark[h]))) begin
        hdr_tracked = 1'b0;
      end
    end
  end

  always_comb begin
    out_tracked = i_out_count <= (OUT_PTR_W + 1)'(OUT_DEPTH) &&
        i_out_wr == i_out_rd + OUT_PTR_W'(i_out_count);
    for (int i = 0; i < OUT_DEPTH; i++) begin
      logic [OUT_PTR_W-1:0] o;
      logic [    SEQ_W-1:0] job;
      o   = i_out_rd + OUT_PTR_W'(i);
      job = out_pos + SEQ_W'(i);
      if ((OUT_PTR_W + 1)'(i) < i_out_count && (!record_fits(
              job, i_out[o].frame
          ) || (job == i_watch && watch_held && abort_r && !i_out_mark[o] && !i_out[o].aborted))
              ) begin
        out_tracked = 1'b0;
      end
    end
  end

  assign prep_tracked = i_prep_held == (i_prep_work || i_prep_done) &&
      !(i_prep_work && i_prep_done) && (!i_prep_held || (record_fits(
      prep_pos, i_prep_job
  ) && !(prep_pos == i_watch && watch_held && abort_r && !i_prep_aborted)));

  // A frame that an abort caught has a cut pending, and a decided code fits
  // the job. Words follow beats two to one, so a frame that loads its
  // natural last beat has popped its last word.
  always_comb begin
    logic                watched;
    logic                ok_allowed;
    logic [BEAT_CNT_W:0] words_due;
    watched = drain_pos == i_watch && watch_held;
    ok_allowed = !(watched && abort_r);
    words_due = ((BEAT_CNT_W + 1)'(i_drain_beats) + (BEAT_CNT_W + 1)'(i_drain_half) +
        (BEAT_CNT_W + 1)'(1)) >> 1;
    drain_tracked = 1'b1;
    if (drain_busy) begin
      if (!record_fits(drain_pos, i_drain_job) || i_drain_state > D_STATUS) drain_tracked = 1'b0;
      if (i_drain_job.code != JOB_OK &&
          (i_drain_state != D_STATUS || i_drain_code != i_drain_job.code)) begin
        drain_tracked = 1'b0;
      end
      if (i_drain_state == D_STREAM && (i_drain_code != JOB_OK || i_drain_beats == '0 ||
          FB_CNT_W'(words_due) != i_drain_words || (i_drain_cut && !i_drain_started) ||
          (watched && abort_r && !(i_drain_started && i_drain_cut)))) begin
        drain_tracked = 1'b0;
      end
      if (i_drain_state == D_LAST && i_drain_code == JOB_OK && i_drain_words != '0) begin
        drain_tracked = 1'b0;
      end
      if ((i_drain_state == D_LAST || i_drain_state == D_STATUS) && ((watched && !code_fits(
              i_drain_code, ok_allowed
          )) || (!ok_allowed && i_drain_code == JOB_OK))) begin
        drain_tracked = 1'b0;
      end
      if (i_drain_state == D_DROP && (i_drain_code == JOB_OK || (watched && !code_fits(
              i_drain_code, 1'b0
          )))) begin
        drain_tracked = 1'b0;
      end
    end
    if (i_estat_valid && !(status_in_order && status_tagged && status_code && status_abort)) begin
      drain_tracked = 1'b0;
    end
  end

  assign count_tracked = hdr_pos + SEQ_W'(i_hdr_count) == headers_r && held <= SEQ_W'(HELD_MAX) &&
      (watch_seen_r || SEQ_W'(i_watch - statuses_r) >= held);

  assign tracked = hdr_tracked && out_tracked && prep_tracked && drain_tracked && count_tracked;

`ifdef FORMAL
  // ONE-EXPRESSION FORM
`ifdef FTH_ENC_RM_SIDE
  a_rm_tracked :
  assert property (@(posedge i_clk) !i_rst_n || tracked);
`endif

`ifdef FTH_ENC_OFFER
  a_status_has_job :
  assert property (@(posedge i_clk) !i_rst_n || !take_status || held != '0);
  a_status_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !take_status || status_in_order);
  a_status_tagged :
  assert property (@(posedge i_clk) !i_rst_n || !take_status || status_tagged);
  a_status_code :
  assert property (@(posedge i_clk) !i_rst_n || !take_status || status_code);
  a_status_abort :
  assert property (@(posedge i_clk) !i_rst_n || !take_status || status_abort);
  a_rm_jobs_held :
  assert property (@(posedge i_clk)
      !i_rst_n || held == SEQ_W'(i_hdr_count) + SEQ_W'(i_prep_held) + SEQ_W'(i_out_count) +
      SEQ_W'(drain_busy) + SEQ_W'(i_estat_valid));
`endif

`ifdef FTH_ENC_COVER
  c_abort_mid_frame :
  cover property (@(posedge i_clk)
      i_rst_n && i_abort && i_drain_state == D_STREAM && i_drain_started);
  c_cut_status :
  cover property (@(posedge i_clk)
      i_rst_n && take_status && watch_status && code_r == JOB_OK && i_estat.code == JOB_ABORTED);
  c_dropped_status :
  cover property (@(posedge i_clk)
      i_rst_n && i_drain_state == D_DROP && !i_drain_started && i_drain_words != '0);
  c_failed_header_behind :
  cover property (@(posedge i_clk)
      i_rst_n && take_status && i_estat.code == JOB_ILLEGAL && i_drain_state == D_STREAM);
  c_queues_full :
  cover property (@(posedge i_clk) i_rst_n && i_hdr_count == 3'd4 && i_out_count == 3'd4);
`endif

`else
  // CONCURRENT FORM
  a_rm_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked)
  else
    $error(
        "fth_enc_rm_check: records out of step (hdr %0d out %0d prep %0d drain %0d count %0d)",
        hdr_tracked,
        out_tracked,
        prep_tracked,
        drain_tracked,
        count_tracked
    );

  a_status_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> held != '0)
  else $error("fth_enc_rm_check: status with no job held");

  a_status_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_in_order)
  else $error("fth_enc_rm_check: status of ring index %0d, header %0d", i_estat.ring_idx, ring_r);

  a_status_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_tagged)
  else $error("fth_enc_rm_check: status TAG %0h, header %0h", i_estat.seq_tag, tag_r);

  a_status_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_code)
  else $error("fth_enc_rm_check: code %0d for a header of code %0d", i_estat.code, code_r);

  a_status_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_abort)
  else $error("fth_enc_rm_check: job caught by an abort ends JOB_OK");

  a_rm_jobs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held == SEQ_W'(i_hdr_count) + SEQ_W'(i_prep_held) + SEQ_W'(i_out_count) +
      SEQ_W'(drain_busy) + SEQ_W'(i_estat_valid))
  else $error("fth_enc_rm_check: %0d jobs without a status, the unit holds another count", held);
`endif

endmodule
