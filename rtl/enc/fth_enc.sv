// UCI polar encoder core: job intake, CRC, bit insertion and transform.
module fth_enc
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_enc_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_now,
    input logic        i_enc_abort,

    input  logic          i_ejob_valid,
    output logic          o_ejob_ready,
    input  fth_enc_job_t  i_ejob,
    input  logic          i_epay_valid,
    output logic          o_epay_ready,
    input  fth_pay_beat_t i_epay,

    output logic            o_emask_req_valid,
    input  logic            i_emask_req_ready,
    output fth_emask_req_t  o_emask_req,
    input  logic            i_emask_valid,
    output logic            o_emask_ready,
    input  fth_emask_beat_t i_emask,

    output logic           o_frame_valid,
    input  logic           i_frame_ready,
    output fth_enc_frame_t o_frame,
    output logic           o_cw_valid,
    input  logic           i_cw_ready,
    output fth_cw_beat_t   o_cw,

    output logic o_idle,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  localparam int unsigned PTR_W = ENC_JOB_W + 1;
  localparam int unsigned UCI_A_MIN = 12;
  localparam int unsigned UCI_A_MAX = 1012;
  localparam int unsigned UCI_A_CRC11 = 20;
  localparam int unsigned UCI_SEG_A = 360;
  localparam int unsigned UCI_SEG_E = 1088;
  localparam int unsigned PC_K_MIN = 18;
  localparam int unsigned PC_K_MAX = 25;
  localparam int unsigned SUM_W = ENC_E_W + 1;

  typedef struct packed {
    logic [RING_IDX_W-1:0]  ring_idx;
    logic [CB_TAG_W-1:0]    tag;
    logic [ENC_E_W-1:0]     e;
    logic [ENC_K_W-1:0]     k;
    logic [31:0]            accept_cycle;
    logic [31:0]            ready_cycle;   // cycle its outcome was settled
    logic [PAY_SHIFT_W-1:0] shift;
    logic                   slot;
    logic                   bank;
    logic [LOG_N_W-1:0]     n_log;
    fth_rm_mode_e           mode;
    logic                   axi_err;
    logic                   illegal;
    logic                   mem_err;
    logic                   aborted;
    logic                   needs_mask;    // legal, payload expected
    logic                   pay_done;
    logic                   encode;        // a bank was reserved for the job
    logic                   enc_done;
  } entry_t;

  entry_t [ENC_JOBS-1:0] entry_r;
  logic   [   PTR_W-1:0] head_r;
  logic   [   PTR_W-1:0] tail_r;
  logic   [   PTR_W-1:0] req_ptr_r;
  logic   [   PTR_W-1:0] ins_ptr_r;
  logic   [   PTR_W-1:0] count;

  assign count = tail_r - head_r;

  // LEGALITY
  logic [ENC_A_W-1:0] job_a;
  logic [ENC_E_W-1:0] job_e;
  logic               job_crc11;
  logic [  SUM_W-1:0] job_k;
  logic [  SUM_W-1:0] job_need;
  logic               job_legal;

  assign job_a = i_ejob.desc.a;
  assign job_e = i_ejob.desc.e;
  assign job_crc11 = (job_a >= ENC_A_W'(UCI_A_CRC11));
  assign job_k = SUM_W'(job_a) + (job_crc11 ? SUM_W'(11) : SUM_W'(6));
  assign job_need  = job_k + ((job_k >= SUM_W'(PC_K_MIN) && job_k <= SUM_W'(PC_K_MAX)) ? SUM_W'(3) : '0);
  assign job_legal = (job_a >= ENC_A_W'(UCI_A_MIN)) && (job_a <= ENC_A_W'(UCI_A_MAX)) &&
                     (job_e <= ENC_E_W'(ENC_E_MAX)) &&
                     !(job_a >= ENC_A_W'(UCI_SEG_A) && job_e >= ENC_E_W'(UCI_SEG_E)) &&
                     (job_need <= SUM_W'(job_e));

  // INTAKE
  logic [  RD_BEAT_W-1:0] beats_left_r;
  logic [ PAY_WORD_W-1:0] beat_index_r;
  logic [  ENC_JOB_W-1:0] intake_job_r;
  logic                   intake_store_r;
  logic                   intake_slot_r;
  logic [PAY_SHIFT_W-1:0] intake_shift_r;
  logic                   intake_crc11_r;
  logic [  PAY_SLOTS-1:0] slot_busy_r;
  logic                   slot_next_r;
  logic                   take_job;
  logic                   take_beat;
  logic                   job_store;
  logic [  RD_BEAT_W-1:0] job_beats;
  logic [  ENC_JOB_W-1:0] tail_idx;
  logic                   crc_busy;
  logic                   crc_done;
  logic                   pay_we;
  logic [ PAY_ADDR_W-1:0] pay_waddr;
  logic [     HALF_W-1:0] pay_wdata_even;
  logic [     HALF_W-1:0] pay_wdata_odd;

  assign tail_idx = tail_r[ENC_JOB_W-1:0];
  assign job_store = job_legal & ~i_ejob.axi_err;
  assign job_beats = i_ejob.axi_err ? '0 : i_ejob.pay_beats;

  assign o_ejob_ready = i_rst_n & (beats_left_r == '0) & ~crc_busy &
                        (count < PTR_W'(ENC_JOBS)) & ~slot_busy_r[slot_next_r];
  assign take_job = i_ejob_valid & o_ejob_ready;

  // SCRUB WAIT
  // The payload RAMs write zeros to every word for PAY_WORDS cycles after
  // reset. A header can be taken meanwhile, but its payload waits.
  logic [PAY_ADDR_W-1:0] scrub_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scrub_wait_r <= PAY_ADDR_W'(PAY_WORDS);
    else if (scrub_wait_r != '0) scrub_wait_r <= scrub_wait_r - 1'b1;
  end

  assign o_epay_ready = i_rst_n & (beats_left_r != '0) & (scrub_wait_r == '0);
  assign take_beat    = i_epay_valid & o_epay_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
    end else if (take_job) begin
      beats_left_r <= job_beats;
    end else if (take_beat) begin
      beats_left_r <= beats_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      beat_index_r   <= '0;
      intake_job_r   <= tail_idx;
      intake_store_r <= job_store;
      intake_slot_r  <= slot_next_r;
      intake_shift_r <= PAY_SHIFT_W'(-job_a);
      intake_crc11_r <= job_crc11;
    end else if (take_beat) begin
      beat_index_r <= beat_index_r + 1'b1;
    end
  end

  fth_enc_crc u_crc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(take_beat & intake_store_r),
      .i_beat_data (i_epay.data),
      .i_beat_last (beats_left_r == RD_BEAT_W'(1)),
      .i_beat_index(beat_index_r),
      .i_slot      (intake_slot_r),
      .i_shift     (intake_shift_r),
      .i_crc11     (intake_crc11_r),
      .o_we        (pay_we),
      .o_waddr     (pay_waddr),
      .o_wdata_even(pay_wdata_even),
      .o_wdata_odd (pay_wdata_odd),
      .o_done      (crc_done),
      .o_busy      (crc_busy)
  );

  // PAYLOAD BUFFER
  logic                  pay_re;
  logic [PAY_ADDR_W-1:0] pay_raddr_even;
  logic [PAY_ADDR_W-1:0] pay_raddr_odd;
  logic [    HALF_W-1:0] pay_rdata_even;
  logic [    HALF_W-1:0] pay_rdata_odd;
  logic                  even_corr;
  logic                  even_uncorr;
  logic                  odd_corr;
  logic                  odd_uncorr;
  logic                  even_rvalid;
  logic                  odd_rvalid;
  logic                  unused_rvalid;

  fth_ram_1r1w #(
      .WORDS (PAY_WORDS),
      .DATA_W(HALF_W)
  ) u_pay_even (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (pay_re),
      .i_raddr     (pay_raddr_even),
      .i_we        (pay_we),
      .i_waddr     (pay_waddr),
      .i_wdata     (pay_wdata_even),
      .o_rdata     (pay_rdata_even),
      .o_rvalid    (even_rvalid),
      .o_err_corr  (even_corr),
      .o_err_uncorr(even_uncorr)
  );

  fth_ram_1r1w #(
      .WORDS (PAY_WORDS),
      .DATA_W(HALF_W)
  ) u_pay_odd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (pay_re),
      .i_raddr     (pay_raddr_odd),
      .i_we        (pay_we),
      .i_waddr     (pay_waddr),
      .i_wdata     (pay_wdata_odd),
      .o_rdata     (pay_rdata_odd),
      .o_rvalid    (odd_rvalid),
      .o_err_corr  (odd_corr),
      .o_err_uncorr(odd_uncorr)
  );

  assign unused_rvalid = even_rvalid ^ odd_rvalid;

  // MASK REQUESTS
  // A job asks for its mask once its payload is in. A job that will be
  // encoded first reserves a row bank, so its mask beats are always taken at
  // full rate and fth_frz is never held up by the coded-bit stream.
  logic           [ENC_JOB_W-1:0] req_idx;
  logic                           req_has;
  logic                           req_free;
  logic                           req_skip;
  logic                           req_issue;
  logic                           req_encode;
  logic           [    BANKS-1:0] bank_busy_r;
  logic                           req_bank_r;
  logic                           emask_req_valid_r;
  fth_emask_req_t                 emask_req_r;

  assign req_idx = req_ptr_r[ENC_JOB_W-1:0];
  assign req_has = (req_ptr_r != tail_r);
  assign req_free = ~emask_req_valid_r | i_emask_req_ready;
  assign req_encode = ~entry_r[req_idx].mem_err & ~entry_r[req_idx].aborted;
  assign req_skip = req_has & ~entry_r[req_idx].needs_mask;
  assign req_issue  = req_has & entry_r[req_idx].needs_mask & entry_r[req_idx].pay_done & req_free &
                      (~req_encode | ~bank_busy_r[req_bank_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emask_req_valid_r <= 1'b0;
    end else if (req_issue) begin
      emask_req_valid_r <= 1'b1;
    end else if (i_emask_req_ready) begin
      emask_req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_issue) begin
      emask_req_r.k <= entry_r[req_idx].k;
      emask_req_r.e <= entry_r[req_idx].e;
    end
  end

  assign o_emask_req_valid = emask_req_valid_r & i_rst_n;
  assign o_emask_req       = emask_req_r;

  // INSERTION CONTROL
  typedef enum logic [1:0] {
    INS_IDLE,
    INS_RUN,
    INS_DROP
  } ins_state_e;

  ins_state_e                     ins_state_r;
  logic         [  ENC_JOB_W-1:0] ins_idx;
  logic                           ins_has;
  logic         [  ENC_JOB_W-1:0] ins_job_r;
  logic                           ins_slot_r;
  logic                           ins_bank_r;
  logic         [PAY_SHIFT_W-1:0] ins_shift_r;
  logic         [      ROW_W-1:0] ins_row_r;
  logic                           take_mask;
  logic                           ins_start;
  logic                           ins_skip;
  logic                           drop_done;
  fth_enc_tag_t                   mask_tag;

  assign ins_idx       = ins_ptr_r[ENC_JOB_W-1:0];
  assign ins_has       = (ins_ptr_r != req_ptr_r);
  assign ins_skip      = (ins_state_r == INS_IDLE) & ins_has & ~entry_r[ins_idx].needs_mask;
  assign ins_start     = (ins_state_r == INS_IDLE) & ins_has & entry_r[ins_idx].needs_mask;

  assign o_emask_ready = i_rst_n & (ins_state_r != INS_IDLE);
  assign take_mask     = i_emask_valid & o_emask_ready;
  assign drop_done     = take_mask & i_emask.last & (ins_state_r == INS_DROP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_state_r <= INS_IDLE;
    end else if (ins_start) begin
      ins_state_r <= entry_r[ins_idx].encode ? INS_RUN : INS_DROP;
    end else if (take_mask && i_emask.last) begin
      ins_state_r <= INS_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ins_start) begin
      ins_job_r   <= ins_idx;
      ins_slot_r  <= entry_r[ins_idx].slot;
      ins_bank_r  <= entry_r[ins_idx].bank;
      ins_shift_r <= entry_r[ins_idx].shift;
      ins_row_r   <= '0;
    end else if (take_mask) begin
      ins_row_r <= ins_row_r + 1'b1;
    end
  end

  assign mask_tag = '{
          job: ins_job_r,
          bank: ins_bank_r,
          row: ins_row_r,
          last: i_emask.last,
          n_log: i_emask.n_log
      };

  logic                         u_valid;
  logic         [CW_BEAT_W-1:0] u_beat;
  fth_enc_tag_t                 u_tag;
  logic                         read_err_valid;
  logic         [ENC_JOB_W-1:0] read_err_job;
  logic                         ins_busy;

  fth_enc_ins u_ins (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(take_mask & (ins_state_r == INS_RUN)),
      .i_info      (i_emask.info),
      .i_pc        (i_emask.pc),
      .i_tag       (mask_tag),
      .i_slot      (ins_slot_r),
      .i_shift     (ins_shift_r),
      .o_re        (pay_re),
      .o_raddr_even(pay_raddr_even),
      .o_raddr_odd (pay_raddr_odd),
      .i_rdata_even(pay_rdata_even),
      .i_rdata_odd (pay_rdata_odd),
      .i_corr      (even_corr | odd_corr),
      .i_uncorr    (even_uncorr | odd_uncorr),
      .o_u_valid   (u_valid),
      .o_u         (u_beat),
      .o_u_tag     (u_tag),
      .o_err_valid (read_err_valid),
      .o_err_job   (read_err_job),
      .o_ecc_corr  (o_ecc_corr),
      .o_ecc_uncorr(o_ecc_uncorr),
      .o_busy      (ins_busy)
  );

  // TRANSFORM AND DRAIN
  logic                 xform_done;
  logic [ENC_JOB_W-1:0] xform_done_job;
  logic                 xform_done_err;
  logic                 drain_valid;
  logic                 drain_room;
  logic                 free_valid;
  logic                 free_bank;
  logic                 xform_busy;
  logic [ENC_JOB_W-1:0] head_idx;

  assign head_idx = head_r[ENC_JOB_W-1:0];

  fth_enc_xform u_xform (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_u_valid    (u_valid),
      .i_u          (u_beat),
      .i_u_tag      (u_tag),
      .o_done_valid (xform_done),
      .o_done_job   (xform_done_job),
      .o_done_err   (xform_done_err),
      .i_drain_valid(drain_valid),
      .i_drain_bank (entry_r[head_idx].bank),
      .i_drain_n_log(entry_r[head_idx].n_log),
      .o_drain_room (drain_room),
      .o_free_valid (free_valid),
      .o_free_bank  (free_bank),
      .o_cw_valid   (o_cw_valid),
      .i_cw_ready   (i_cw_ready),
      .o_cw         (o_cw),
      .o_busy       (xform_busy)
  );

  // FRAME HEADERS
  logic          head_has;
  logic          head_complete;
  fth_job_code_e head_code;
  logic          take_frame;
  logic          discard_bank;

  // The insertion pointer must have passed the head, so that no pointer is
  // left on a freed entry.
  assign head_has = (head_r != tail_r);
  assign head_complete = head_has & (head_r != ins_ptr_r) & entry_r[head_idx].pay_done &
                         (~entry_r[head_idx].needs_mask | entry_r[head_idx].enc_done);

  always_comb begin
    if (entry_r[head_idx].axi_err) head_code = JOB_AXI_ERROR;
    else if (entry_r[head_idx].illegal) head_code = JOB_ILLEGAL;
    else if (entry_r[head_idx].mem_err) head_code = JOB_MEM_ERROR;
    else if (entry_r[head_idx].aborted) head_code = JOB_ABORTED;
    else head_code = JOB_OK;
  end

  // A header is offered only in a cycle in which fth_rm takes it. Under
  // ENC_ABORT every job is then either in fth_rm's hands or wholly ours, and
  // no offered header has to change. i_frame_ready must not depend on
  // o_frame_valid.
  assign o_frame_valid = i_rst_n & head_complete & ((head_code != JOB_OK) | drain_room) &
      i_frame_ready;
  assign o_frame = '{
          ring_idx: entry_r[head_idx].ring_idx,
          tag: entry_r[head_idx].tag,
          e: entry_r[head_idx].e,
          n_log: entry_r[head_idx].n_log,
          mode: entry_r[head_idx].mode,
          code: head_code,
          accept_cycle: entry_r[head_idx].accept_cycle,
          ready_cycle: entry_r[head_idx].ready_cycle
      };

  assign take_frame = o_frame_valid;
  assign drain_valid = take_frame & (head_code == JOB_OK);
  assign discard_bank = take_frame & entry_r[head_idx].encode & (head_code != JOB_OK);

  // ROW BANKS AND PAYLOAD SLOTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_busy_r <= '0;
      req_bank_r  <= 1'b0;
      slot_busy_r <= '0;
      slot_next_r <= 1'b0;
    end else begin
      if (req_issue && req_encode) begin
        bank_busy_r[req_bank_r] <= 1'b1;
        req_bank_r              <= ~req_bank_r;
      end
      if (free_valid) bank_busy_r[free_bank] <= 1'b0;
      if (discard_bank) bank_busy_r[entry_r[head_idx].bank] <= 1'b0;

      if (take_job && job_store) begin
        slot_busy_r[slot_next_r] <= 1'b1;
        slot_next_r              <= ~slot_next_r;
      end
      if (drop_done) slot_busy_r[entry_r[ins_job_r].slot] <= 1'b0;
      if (xform_done) slot_busy_r[entry_r[xform_done_job].slot] <= 1'b0;
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      tail_r    <= '0;
      req_ptr_r <= '0;
      ins_ptr_r <= '0;
    end else begin
      if (take_job) tail_r <= tail_r + 1'b1;
      if (take_frame) head_r <= head_r + 1'b1;
      if (req_skip || req_issue) req_ptr_r <= req_ptr_r + 1'b1;
      if (ins_skip || ins_start) ins_ptr_r <= ins_ptr_r + 1'b1;
    end
  end

  // JOB TABLE
  function automatic logic in_table(input logic [ENC_JOB_W-1:0] index,
                                    input logic [ENC_JOB_W-1:0] head, input logic [PTR_W-1:0] used);
    logic [ENC_JOB_W-1:0] offset;
    offset = index - head;
    return PTR_W'(offset) < used;
  endfunction

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      entry_r[tail_idx] <= '{
          ring_idx: i_ejob.ring_idx,
          tag: i_ejob.desc.tag,
          e: job_e,
          k: ENC_K_W'(job_k),
          accept_cycle: i_now,
          ready_cycle: i_now,
          shift: PAY_SHIFT_W'(-job_a),
          slot: slot_next_r,
          bank: 1'b0,
          n_log: '0,
          mode: RM_REPEAT,
          axi_err: i_ejob.axi_err,
          illegal: ~job_legal,
          mem_err: 1'b0,
          aborted: i_enc_abort,
          needs_mask: job_store,
          pay_done: (job_beats == '0),
          encode: 1'b0,
          enc_done: 1'b0
      };
    end

    // Payload
    if (take_beat && i_epay.mem_err) entry_r[intake_job_r].mem_err <= 1'b1;
    if (take_beat && !intake_store_r && beats_left_r == RD_BEAT_W'(1)) begin
      entry_r[intake_job_r].pay_done    <= 1'b1;
      entry_r[intake_job_r].ready_cycle <= i_now;
    end
    if (crc_done) entry_r[intake_job_r].pay_done <= 1'b1;

    // Mask request
    if (req_issue) begin
      entry_r[req_idx].encode <= req_encode;
      entry_r[req_idx].bank   <= req_bank_r;
    end

    // Mask beats
    if (take_mask) begin
      entry_r[ins_job_r].n_log <= i_emask.n_log;
      entry_r[ins_job_r].mode  <= i_emask.mode;
      if (i_emask.err) entry_r[ins_job_r].mem_err <= 1'b1;
    end
    if (drop_done) begin
      entry_r[ins_job_r].enc_done    <= 1'b1;
      entry_r[ins_job_r].ready_cycle <= i_now;
    end

    // Encode
    if (read_err_valid) entry_r[read_err_job].mem_err <= 1'b1;
    if (xform_done) begin
      entry_r[xform_done_job].enc_done    <= 1'b1;
      entry_r[xform_done_job].ready_cycle <= i_now;
      if (xform_done_err) entry_r[xform_done_job].mem_err <= 1'b1;
    end

    // Abort
    // A header taken in the pulse cycle leaves the table at the same edge, so
    // that job stays with fth_rm. A job that the abort ends takes the pulse
    // cycle as its ready stamp, which the encoder replaces if it finishes with
    // the job later. A job that already has an earlier code keeps its stamp.
    if (i_enc_abort) begin
      for (int j = 0; j < ENC_JOBS; j++) begin
        if (in_table(ENC_JOB_W'(j), head_idx, count)) begin
          entry_r[j].aborted <= 1'b1;
          if (!entry_r[j].axi_err && !entry_r[j].illegal && !entry_r[j].mem_err) begin
            entry_r[j].ready_cycle <= i_now;
          end
        end
      end
    end
  end

  assign o_idle = i_rst_n & (count == '0) & ~xform_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] accepted_r;
  logic [31:0] headers_r;
  logic signed [31:0] ready_run;  // ready stamp less acceptance
  logic signed [31:0] ready_age;  // now less ready stamp

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      headers_r  <= '0;
    end else begin
      accepted_r <= accepted_r + 32'(take_job);
      headers_r  <= headers_r + 32'(take_frame);
    end
  end

  assign ready_run = o_frame.ready_cycle - o_frame.accept_cycle;
  assign ready_age = i_now - o_frame.ready_cycle;

  a_one_header_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      headers_r <= accepted_r && accepted_r - headers_r == 32'(count))
  else $error("fth_enc: frame headers do not match accepted jobs");

  a_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat |-> i_epay.last == (beats_left_r == RD_BEAT_W'(1)))
  else $error("fth_enc: payload beat marked last out of place");

  a_empty_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == '0 |-> !ins_busy && !crc_busy)
  else $error("fth_enc: pipeline busy with an empty job table");

  a_table_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= PTR_W'(ENC_JOBS))
  else $error("fth_enc: job table overflow");

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(ins_ptr_r - head_r) <= PTR_W'(req_ptr_r - head_r) &&
      PTR_W'(req_ptr_r - head_r) <= count)
  else $error("fth_enc: request or insertion pointer outside the table");

  a_frame_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_valid |-> i_frame_ready)
  else $error("fth_enc: frame header offered without fth_rm ready");

  a_ready_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_valid |-> ready_run >= 0 && ready_age > 0)
  else $error("fth_enc: ready stamp before acceptance or not in the past");

  a_mask_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_emask_req_valid && !i_emask_req_ready |=> o_emask_req_valid && $stable(
      o_emask_req
  ))
  else $error("fth_enc: mask request dropped or changed while stalled");

  a_pay_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_job && job_store |-> i_ejob.pay_beats == enc_pay_beats(
      job_a
  ))
  else $error("fth_enc: payload beat count does not match A");

  a_mask_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_mask |-> i_emask.last == ((ROW_W + 1)'(ins_row_r) == rows_of(
      i_emask.n_log
  ) - 1'b1))
  else $error("fth_enc: mask answer length does not match N");

  a_bank_free_when_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_issue && req_encode |-> !bank_busy_r[req_bank_r])
  else $error("fth_enc: row bank reserved twice");

  a_no_reset_outputs :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ejob_ready && !o_epay_ready &&
      !o_emask_req_valid && !o_emask_ready && !o_frame_valid && !o_cw_valid)
  else $error("fth_enc: handshake output active in reset");
`endif

endmodule
