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
  logic           [          31:0] offer_base_r;  // offer less 2, or less 3 without a frame
  logic           [          31:0] last_offer_r;  // cycle before the last offer
  logic           [          31:0] head_cycle_r;  // cycle before the header first showed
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
  logic                            head_early;  // header showed before the last offer
  logic           [ CB_DATA_W-1:0] beat_data;
  logic           [   COUNT_W-1:0] beat_count;
  logic                            unused_job;

  // JOB INTAKE
  // A header taken in an abort cycle is in this unit's hands, so the pulse
  // counts for it as for the marked entries.
  assign take = (state_r == D_IDLE) && i_job_valid;
  assign no_frame = (i_job.frame.code != JOB_OK) || !i_job.words;
  assign job_aborted = i_job.aborted | i_job_mark | i_enc_abort;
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
      no_frame_r <= no_frame;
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
  // A status is offered in the cycle after its job enters D_STATUS. A job
  // without a frame is offered two cycles after the later of the previous
  // offer and the first cycle its header showed. Both ends are kept as cycle
  // stamps because the job itself may wait here behind an earlier status that
  // holds for ring space, and that wait is not counted.
  assign status_load = (state_r == D_STATUS) && (!estat_valid_r || i_estat_ready);
  assign head_early  = $signed(head_cycle_r - last_offer_r) < 0;

  always_ff @(posedge i_clk) begin
    if (!i_job_valid || take) head_cycle_r <= i_now;
  end

  // The compare is on the difference so that it holds across a wrap of i_now.
  // An idle, empty drain keeps the last offer close behind i_now for the same
  // reason.
  always_ff @(posedge i_clk) begin
    if (take && no_frame) offer_base_r <= head_early ? last_offer_r : head_cycle_r;
    else if (state_r != D_STATUS) offer_base_r <= i_now;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == D_STATUS) last_offer_r <= offer_base_r + (no_frame_r ? 32'd2 : 32'd1);
    else if (state_r == D_IDLE && !i_job_valid) last_offer_r <= i_now;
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
      estat_r.cycles   <= offer_base_r + (no_frame_r ? 32'd3 : 32'd2) - job_r.accept_cycle;
    end
  end

  assign o_estat_valid = i_rst_n & estat_valid_r;
  assign o_estat       = estat_r;
  assign unused_job    = ^{job_r.e, job_r.n_log, job_r.mode, job_r.code};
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

  // Count ends at the offer
  logic        model_waiting_r;  // a header showed and was not taken
  logic        model_in_status_r;
  logic        model_no_frame_r;
  logic [31:0] model_head_r;  // i_now when the waiting header showed
  logic [31:0] model_last_r;  // i_now of the last offer
  logic [31:0] model_offer_r;
  logic [31:0] model_count_r;
  logic [31:0] model_loaded_r;
  logic [31:0] model_head;
  logic [31:0] model_later;
  logic [31:0] model_offer;

  assign model_head  = model_waiting_r ? model_head_r : i_now;
  assign model_later = $signed(model_head - model_last_r) > 0 ? model_head : model_last_r;
  assign model_offer = model_no_frame_r ? model_offer_r : i_now + 32'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_waiting_r   <= 1'b0;
      model_in_status_r <= 1'b0;
      model_last_r      <= i_now;
    end else begin
      model_waiting_r   <= i_job_valid && !take;
      model_in_status_r <= (state_r == D_STATUS);
      if (take) begin
        model_no_frame_r <= no_frame;
        if (no_frame) model_offer_r <= model_later + 32'd2;
      end
      if (state_r == D_STATUS && !model_in_status_r) begin
        model_last_r  <= model_offer;
        model_count_r <= model_offer - job_r.accept_cycle;
      end
      if (status_load) begin
        model_loaded_r <= model_in_status_r ? model_count_r : model_offer - job_r.accept_cycle;
      end
    end
    if (!model_waiting_r) model_head_r <= i_now;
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
