// Gearbox from frame buffer words to 64-bit stream beats, frame cuts and job status.
module fth_rm_drain
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_rm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic            [         31:0] i_now,
    input  logic                            i_enc_abort,
    input  logic                            i_job_valid,
    input  fth_rm_out_job_t                 i_job,
    input  logic                            i_job_mark,
    input  logic            [         31:0] i_job_mark_cycle,
    output logic                            o_job_pop,
    input  logic                            i_word_valid,
    input  logic            [FB_WORD_W-1:0] i_word_data,
    input  logic                            i_word_poison,
    output logic                            o_word_pop,
    output logic                            o_cb_tvalid,
    input  logic                            i_cb_tready,
    output logic            [CB_DATA_W-1:0] o_cb_tdata,
    output logic                            o_cb_tlast,
    output logic            [CB_USER_W-1:0] o_cb_tuser,
    output logic                            o_estat_valid,
    input  logic                            i_estat_ready,
    output fth_status_t                     o_estat,
    output logic                            o_busy
);

  localparam int unsigned COUNT_W = 7;  // valid bits of a beat, 1 to 64
  localparam int unsigned WORD_CNT_W = FB_CNT_W;

  typedef enum logic [2:0] {
    D_IDLE,
    D_STREAM,
    D_LAST,
    D_DROP,
    D_STATUS
  } drain_state_e;

  drain_state_e                    state_r;
  fth_enc_frame_t                  job_r;
  fth_job_code_e                   code_r;
  logic           [BEAT_CNT_W-1:0] beats_left_r;  // beats not yet offered
  logic           [WORD_CNT_W-1:0] words_left_r;  // words not yet popped
  logic           [   COUNT_W-1:0] last_count_r;
  logic                            half_r;  // next beat from bits 127:64
  logic                            started_r;  // a beat of this frame has been offered
  logic                            cut_pending_r;

  logic                            tvalid_r;
  logic           [ CB_DATA_W-1:0] tdata_r;
  logic                            tlast_r;
  logic           [ CB_USER_W-1:0] tuser_r;
  logic                            estat_valid_r;
  fth_status_t                     estat_r;
  logic           [          31:0] offer_r;  // offer of this job or, in D_IDLE, of the last
  logic                            offer_old_r;  // last offer over 2^30 cycles back
  logic                            no_frame_r;

  logic                            take;
  logic                            job_aborted;
  logic                            out_free;
  logic                            load;
  logic                            natural_last;
  logic                            cut;
  logic                            stream_pop;
  logic                            drop_pop;
  logic                            status_load;
  logic                            no_frame;
  logic                            take_no_frame;
  logic                            stream_end;  // frame ended before its first beat
  logic           [          31:0] take_settle;
  logic                            settle_later;
  logic signed    [          31:0] offer_age;
  logic           [ CB_DATA_W-1:0] beat_data;
  logic           [   COUNT_W-1:0] beat_count;
  logic                            unused_job;

  // JOB INTAKE
  // A header taken in an abort cycle is in this unit's hands, so the pulse
  // counts for it as for the marked entries.
  assign take = (state_r == D_IDLE) && i_job_valid;
  assign no_frame = (i_job.frame.code != JOB_OK) || !i_job.words;
  assign job_aborted = i_job.aborted | i_job_mark | i_enc_abort;
  assign take_no_frame = take && (no_frame || job_aborted);
  assign o_job_pop = take;

  // GEARBOX
  // A beat loaded in cycle t is first offered in cycle t + 1. An abort in
  // cycle t therefore cuts at the beat loaded in t or later, and a frame
  // with nothing loaded before t is dropped whole.
  assign out_free = !tvalid_r || i_cb_tready;
  assign natural_last = (beats_left_r == BEAT_CNT_W'(1));
  assign load = (state_r == D_STREAM) && out_free && i_word_valid &&
      !(!started_r && (i_enc_abort || i_word_poison));
  assign cut = cut_pending_r | i_enc_abort | i_word_poison;
  assign stream_pop = load && (half_r || natural_last || cut);
  assign stream_end = (state_r == D_STREAM) && !started_r &&
      (i_enc_abort || (out_free && i_word_valid && i_word_poison));
  assign drop_pop = (state_r == D_DROP) && i_word_valid && (words_left_r != '0);
  assign o_word_pop = stream_pop | drop_pop;

  // Bits of a word with an uncorrectable error are never sent.
  assign beat_data    = i_word_poison ? '0 :
                        half_r ? i_word_data[FB_WORD_W-1:CB_DATA_W] : i_word_data[CB_DATA_W-1:0];
  assign beat_count = natural_last ? last_count_r : COUNT_W'(CB_DATA_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= D_IDLE;
      code_r        <= JOB_OK;
      started_r     <= 1'b0;
      cut_pending_r <= 1'b0;
      half_r        <= 1'b0;
      beats_left_r  <= '0;
      words_left_r  <= '0;
    end else begin
      unique case (state_r)
        D_IDLE: begin
          if (take) begin
            started_r     <= 1'b0;
            cut_pending_r <= 1'b0;
            half_r        <= 1'b0;
            beats_left_r  <= BEAT_CNT_W'((32'(i_job.frame.e) + 32'd63) >> 6);
            words_left_r  <= i_job.words ? WORD_CNT_W'((32'(i_job.frame.e) + 32'd127) >> 7) : '0;
            if (i_job.frame.code != JOB_OK) begin
              code_r  <= i_job.frame.code;
              state_r <= D_STATUS;
            end else if (!i_job.words) begin
              code_r  <= JOB_ABORTED;
              state_r <= D_STATUS;
            end else if (job_aborted) begin
              code_r  <= JOB_ABORTED;
              state_r <= D_DROP;
            end else begin
              code_r  <= JOB_OK;
              state_r <= D_STREAM;
            end
          end
        end

        D_STREAM: begin
          if (!started_r && i_enc_abort) begin
            code_r  <= JOB_ABORTED;
            state_r <= D_DROP;
          end else if (!started_r && out_free && i_word_valid && i_word_poison) begin
            code_r  <= JOB_MEM_ERROR;
            state_r <= D_DROP;
          end else if (load) begin
            started_r    <= 1'b1;
            half_r       <= ~half_r;
            beats_left_r <= beats_left_r - BEAT_CNT_W'(1);
            if (cut) code_r <= (i_word_poison && !cut_pending_r) ? JOB_MEM_ERROR : JOB_ABORTED;
            if (natural_last || cut) state_r <= D_LAST;
          end else if (started_r && i_enc_abort) begin
            cut_pending_r <= 1'b1;
          end
          if (stream_pop) words_left_r <= words_left_r - WORD_CNT_W'(1);
        end

        D_LAST: begin
          if (i_cb_tready) state_r <= (words_left_r != '0) ? D_DROP : D_STATUS;
        end

        D_DROP: begin
          if (words_left_r == '0) state_r <= D_STATUS;
          else if (drop_pop) words_left_r <= words_left_r - WORD_CNT_W'(1);
        end

        D_STATUS: begin
          if (status_load) state_r <= D_IDLE;
        end

        default: state_r <= D_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      job_r <= i_job.frame;
      last_count_r <= (i_job.frame.e[5:0] == '0) ? COUNT_W'(CB_DATA_W) : COUNT_W'(i_job.frame.e[5:0]);
    end
  end

  // STREAM PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
      tlast_r  <= 1'b0;
    end else if (load) begin
      tvalid_r <= 1'b1;
      tlast_r  <= natural_last | cut;
    end else if (i_cb_tready) begin
      tvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      tdata_r <= beat_data;
      tuser_r <= {cut, beat_count, job_r.tag};
    end
  end

  assign o_cb_tvalid = i_rst_n & tvalid_r;
  assign o_cb_tdata  = tdata_r;
  assign o_cb_tlast  = tlast_r;
  assign o_cb_tuser  = tuser_r;

  // STATUS
  // A job with a frame is offered in the cycle after it enters D_STATUS. A
  // job without a frame is offered two cycles after the later of the last
  // offer and its settle stamp, which no wait for ring space can delay, so
  // that offer can lie well before its status shows.
  assign status_load = (state_r == D_STATUS) && (!estat_valid_r || i_estat_ready);

  // Settle stamp
  assign take_settle = no_frame ? i_job.frame.ready_cycle : i_job_mark ? i_job_mark_cycle : i_now;

  always_ff @(posedge i_clk) begin
    if (take) no_frame_r <= take_no_frame;
    else if (stream_end) no_frame_r <= 1'b1;
  end

  // Offer
  // Stamps are compared by their difference, which holds across a wrap of
  // i_now while they are less than 2^31 cycles apart. A last offer that grows
  // 2^30 cycles old with no job queued here is marked old, and the next settle
  // stamp then wins, because that job settled after it.
  assign settle_later = offer_old_r || ($signed(take_settle - offer_r) > 0);
  assign offer_age = i_now - offer_r;

  always_ff @(posedge i_clk) begin
    if (take_no_frame) begin
      offer_r <= settle_later ? take_settle + 32'd2 : offer_r + 32'd2;
    end else if (!no_frame_r && state_r != D_IDLE && state_r != D_STATUS) begin
      offer_r <= i_now + 32'd2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_old_r <= 1'b1;
    else if (take) offer_old_r <= 1'b0;
    else if ((state_r == D_IDLE || state_r == D_STATUS) && !i_job_valid &&
             offer_age >= 32'sh4000_0000)
      offer_old_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) estat_valid_r <= 1'b0;
    else if (status_load) estat_valid_r <= 1'b1;
    else if (i_estat_ready) estat_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (status_load) begin
      estat_r          <= '0;
      estat_r.ring_idx <= job_r.ring_idx;
      estat_r.code     <= code_r;
      estat_r.seq_tag  <= 16'(job_r.tag);
      estat_r.cycles   <= offer_r - job_r.accept_cycle;
    end
  end

  assign o_estat_valid = i_rst_n & estat_valid_r;
  assign o_estat       = estat_r;
  assign unused_job    = ^{job_r.e, job_r.n_log, job_r.mode, job_r.code, job_r.ready_cycle};
  assign o_busy        = (state_r != D_IDLE) | tvalid_r | estat_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cb_tvalid && !i_cb_tready |=> o_cb_tvalid && $stable(
      {o_cb_tdata, o_cb_tlast, o_cb_tuser}
  ))
  else $error("fth_rm_drain: beat changed under backpressure");

  a_status_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_estat_valid && !i_estat_ready |=> o_estat_valid && $stable(
      o_estat
  ))
  else $error("fth_rm_drain: status changed under backpressure");

  // Exactly one status leaves for every job taken.
  a_one_status_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !status_load);

  a_status_from_status_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_load |=> state_r == D_IDLE);

  a_word_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_pop |-> i_word_valid);

  // Settle stamps and offers
  logic        [31:0] check_offer_r;
  logic               check_offer_valid_r;
  logic signed [31:0] check_settle_run;  // settle stamp less acceptance
  logic signed [31:0] check_settle_age;  // take less settle stamp
  logic signed [31:0] check_offer_gap;  // offer less the last offer
  logic signed [31:0] check_offer_lead;  // first show less offer

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_offer_valid_r <= 1'b0;
    end else if (status_load) begin
      check_offer_r       <= offer_r;
      check_offer_valid_r <= 1'b1;
    end else if (offer_old_r) begin
      check_offer_valid_r <= 1'b0;  // too far back to compare by difference
    end
  end

  assign check_settle_run = take_settle - i_job.frame.accept_cycle;
  assign check_settle_age = i_now - take_settle;
  assign check_offer_gap  = offer_r - check_offer_r;
  assign check_offer_lead = i_now + 32'd1 - offer_r;

  a_settle_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_no_frame |->
      check_settle_run >= 0 && check_settle_age >= 0)
  else $error("fth_rm_drain: settle stamp before acceptance or after the take");

  a_offer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_load && check_offer_valid_r |-> check_offer_gap >= 2)
  else $error("fth_rm_drain: offer less than two cycles after the last offer");

  a_offer_before_show :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_load |-> check_offer_lead >= 0)
  else $error("fth_rm_drain: offer later than its status shows");

  // Count ends at the offer
  // The model extends every stamp to 64 bits by its age, so it needs no
  // compare across a wrap. It follows each job at the ports. Only the entry to
  // D_STATUS of a job with a frame and the status load come from the state.
  logic [31:0] model_epoch_r;
  logic [31:0] model_last_now_r;
  logic [63:0] model_now;
  logic [63:0] model_prev_r;  // last offer
  logic        model_prev_valid_r;
  logic        model_pending_r;  // taken with words, no beat loaded and no early end
  logic        model_no_frame_r;
  logic        model_in_status_r;
  logic [63:0] model_offer_r;
  logic [31:0] model_accept_r;
  logic [31:0] model_loaded_r;
  logic        model_end;  // the job ends without a frame in this cycle
  logic        model_load;  // its first beat is loaded
  logic [63:0] model_settle;
  logic [63:0] model_later;
  logic        model_entry;  // a job with a frame enters D_STATUS
  logic [63:0] model_offer;

  // The age is taken in 32 bits, before it is widened.
  function automatic logic [63:0] model_time(input logic [31:0] stamp);
    logic [31:0] age;
    age = i_now - stamp;
    return model_now - 64'(age);
  endfunction

  // A testbench can step i_now by more than one, so a wrap is any step down.
  assign model_now  = {model_epoch_r + 32'(i_now < model_last_now_r), i_now};
  assign model_load = i_word_valid && (!o_cb_tvalid || i_cb_tready);

  always_comb begin
    model_end    = 1'b0;
    model_settle = model_now;
    if (o_job_pop) begin
      if (i_job.frame.code != JOB_OK || !i_job.words) begin
        model_end    = 1'b1;
        model_settle = model_time(i_job.frame.ready_cycle);
      end else if (i_job_mark) begin
        model_end    = 1'b1;
        model_settle = model_time(i_job_mark_cycle);
      end else begin
        model_end = i_enc_abort;
      end
    end else if (model_pending_r) begin
      model_end = i_enc_abort || (model_load && i_word_poison);
    end
  end

  assign model_later = (!model_prev_valid_r || model_settle > model_prev_r) ? model_settle :
      model_prev_r;
  assign model_entry = (state_r == D_STATUS) && !model_in_status_r && !model_no_frame_r;
  assign model_offer = model_entry ? model_now + 64'd1 : model_offer_r;

  always_ff @(posedge i_clk) model_last_now_r <= i_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_epoch_r      <= '0;
      model_prev_valid_r <= 1'b0;
      model_pending_r    <= 1'b0;
      model_in_status_r  <= 1'b0;
    end else begin
      model_epoch_r     <= model_now[63:32];
      model_in_status_r <= (state_r == D_STATUS);
      if (o_job_pop) begin
        model_accept_r   <= i_job.frame.accept_cycle;
        model_no_frame_r <= model_end;
        model_pending_r  <= !model_end;
      end else if (model_pending_r && (model_end || model_load)) begin
        model_no_frame_r <= model_end;
        model_pending_r  <= 1'b0;
      end
      if (model_end || model_entry) begin
        model_offer_r      <= model_end ? model_later + 64'd2 : model_offer;
        model_prev_r       <= model_end ? model_later + 64'd2 : model_offer;
        model_prev_valid_r <= 1'b1;
      end
      if (status_load) model_loaded_r <= 32'(model_offer) - model_accept_r;
    end
  end

  a_count_at_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_estat_valid |-> o_estat.cycles == model_loaded_r)
  else $error("fth_rm_drain: status count does not end at its offer");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cb_tvalid |-> o_cb_tuser[14:8] != '0 && o_cb_tuser[14:8] <= 7'd64);
`endif

endmodule
