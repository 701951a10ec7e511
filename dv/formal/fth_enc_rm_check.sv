module fth_enc_rm_check
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_rm_pkg::*;
#(
    parameter int unsigned HDR_DEPTH  = 4,
    parameter int unsigned OUT_DEPTH  = 4,
    localparam int unsigned HDR_PTR_W = $clog2(HDR_DEPTH),
    localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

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
    input logic                           i_prep_work,     // fth_rm_prep computing a shape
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

  localparam int unsigned SEQ_W = RING_IDX_W;
  localparam int unsigned SHADOW = 16;  // more than the jobs the unit holds
  localparam int unsigned SHADOW_W = $clog2(SHADOW);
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

  // SHADOW OF EACH JOB
  // Headers come in ring index order, and fewer than 16 jobs are held, so
  // the low four bits tell every held job apart.
  logic          [SHADOW-1:0][CB_TAG_W-1:0] tag_r;
  fth_job_code_e [SHADOW-1:0]               code_r;
  logic          [SHADOW-1:0]               abort_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SHADOW; j++) begin
      if (i_abort && SEQ_W'(SHADOW_W'(SHADOW_W'(j) - abort_from[SHADOW_W-1:0])) <
          headers_r - abort_from) begin
        abort_r[j] <= 1'b1;
      end
    end
    if (i_frame_valid) begin
      tag_r[headers_r[SHADOW_W-1:0]]   <= i_frame.tag;
      code_r[headers_r[SHADOW_W-1:0]]  <= i_frame.code;
      abort_r[headers_r[SHADOW_W-1:0]] <= i_abort;
    end
  end

  // A failed header keeps its code. A JOB_OK header ends as JOB_OK, or as
  // JOB_ABORTED or JOB_MEM_ERROR when its frame is dropped or cut.
  function automatic logic code_fits(input logic [SEQ_W-1:0] job, input fth_job_code_e code,
                                     input logic ok_allowed);
    logic [SHADOW_W-1:0] s;
    s = job[SHADOW_W-1:0];
    if (code_r[s] != JOB_OK) return code == code_r[s];
    if (code == JOB_OK) return ok_allowed;
    return code == JOB_MEM_ERROR || code == JOB_ABORTED;
  endfunction

  function automatic logic record_fits(input logic [SEQ_W-1:0] job, input fth_enc_frame_t frame);
    return frame.ring_idx == job && frame.tag == tag_r[job[SHADOW_W-1:0]] &&
        frame.code == code_r[job[SHADOW_W-1:0]] &&
        (frame.code != JOB_OK || (frame.e != '0 && 32'(frame.e) <= ENC_E_MAX));
  endfunction

  // STATUS
  logic [SHADOW_W-1:0] stat_job;
  logic                status_in_order;
  logic                status_tagged;
  logic                status_code;
  logic                status_abort;

  assign stat_job = statuses_r[SHADOW_W-1:0];
  assign status_in_order = i_estat.ring_idx == statuses_r;
  assign status_tagged = i_estat.seq_tag == 16'(tag_r[stat_job]);
  assign status_code = code_fits(statuses_r, i_estat.code, 1'b1);
  assign status_abort = !abort_r[stat_job] || i_estat.code != JOB_OK;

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
      if ((HDR_PTR_W + 1)'(i) < i_hdr_count && (!record_fits(job, i_hdr[h]) ||
          (abort_r[job[SHADOW_W-1:0]] && !i_hdr_mark[h]))) begin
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
      if ((OUT_PTR_W + 1)'(i) < i_out_count && (!record_fits(job, i_out[o].frame) ||
          (abort_r[job[SHADOW_W-1:0]] && !i_out_mark[o] && !i_out[o].aborted))) begin
        out_tracked = 1'b0;
      end
    end
  end

  assign prep_tracked = i_prep_held == (i_prep_work || i_prep_done) &&
      !(i_prep_work && i_prep_done) && (!i_prep_held || (record_fits(prep_pos, i_prep_job) &&
      !(abort_r[prep_pos[SHADOW_W-1:0]] && !i_prep_aborted)));

  // A frame that an abort caught has a cut pending, and a decided code fits
  // the job. Words follow beats two to one, so a frame that loads its
  // natural last beat has popped its last word.
  always_comb begin
    logic [SHADOW_W-1:0] s;
    logic [BEAT_CNT_W:0] words_due;
    s = drain_pos[SHADOW_W-1:0];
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
          (abort_r[s] && !(i_drain_started && i_drain_cut)))) begin
        drain_tracked = 1'b0;
      end
      if (i_drain_state == D_LAST && i_drain_code == JOB_OK && i_drain_words != '0) begin
        drain_tracked = 1'b0;
      end
      if ((i_drain_state == D_LAST || i_drain_state == D_STATUS) &&
          (!code_fits(drain_pos, i_drain_code, 1'b1) || (abort_r[s] && i_drain_code == JOB_OK)))
      begin
        drain_tracked = 1'b0;
      end
      if (i_drain_state == D_DROP && !code_fits(drain_pos, i_drain_code, 1'b0)) begin
        drain_tracked = 1'b0;
      end
    end
    if (i_estat_valid &&
        !(status_in_order && status_tagged && status_code && status_abort)) begin
      drain_tracked = 1'b0;
    end
  end

  assign count_tracked = hdr_pos + SEQ_W'(i_hdr_count) == headers_r && held < SEQ_W'(SHADOW);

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
      i_rst_n && take_status && code_r[stat_job] == JOB_OK && i_estat.code == JOB_ABORTED);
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
  else $error("fth_enc_rm_check: status of ring index %0d, expected %0d", i_estat.ring_idx,
                statuses_r);

  a_status_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_tagged)
  else $error("fth_enc_rm_check: status TAG %0h of job %0d", i_estat.seq_tag, statuses_r);

  a_status_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_code)
  else $error("fth_enc_rm_check: code %0d for job %0d with header code %0d", i_estat.code,
                statuses_r, code_r[stat_job]);

  a_status_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_status |-> status_abort)
  else $error("fth_enc_rm_check: job %0d caught by an abort ends JOB_OK", statuses_r);

  a_rm_jobs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held == SEQ_W'(i_hdr_count) + SEQ_W'(i_prep_held) + SEQ_W'(i_out_count) +
      SEQ_W'(drain_busy) + SEQ_W'(i_estat_valid))
  else $error("fth_enc_rm_check: %0d jobs without a status, the unit holds another count", held);
`endif

endmodule
