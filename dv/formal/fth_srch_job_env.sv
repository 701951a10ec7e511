module fth_srch_job_env
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned CMP_HOLDOFF = 2,
    parameter int unsigned NUM_ENGINES = 2,
    parameter int unsigned WR_QUEUE    = 2,  // write dones owed by the write engine
    parameter int unsigned TAG_W       = 3   // checker entries for open batches
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic [NUM_ENGINES-1:0] i_engine_en,
    input logic [NUM_ENGINES-1:0] i_engine_quar,
    input logic                   i_srch_abort,

    // fth_dma headers, from a reduced choice of fields
    input logic                      i_sjob_valid,
    input logic                      i_job_axi_err,
    input logic [          3:0]      i_job_cand_count,
    input logic                      i_job_cand_et,
    input logic [MAX_SIZES-1:0]      i_job_size_valid,
    input logic [MAX_SIZES-1:0][1:0] i_job_a_pick,
    input logic [          1:0]      i_job_rnti_valid,
    input logic [MAX_SIZES-1:0][1:0] i_job_rnti_mask,
    input logic                      i_job_rnti_equal,
    input logic [          5:0]      i_job_deadline,
    input logic                      i_job_unaligned,

    // fth_dma table beats
    input logic                                     i_scand_valid,
    input logic [CANDS_PER_BEAT-1:0][     AL_W-1:0] i_cand_al,
    input logic [CANDS_PER_BEAT-1:0][MAX_SIZES-1:0] i_cand_sizes,
    input logic                                     i_cand_mem_err,
    input logic                                     i_swr_req_ready,
    input logic                                     i_swr_data_ready,
    input logic                                     i_swr_done_valid,
    input logic [               1:0]                i_swr_done_resp,
    input logic                                     i_sstat_ready,

    // fth_llr
    input logic                          i_llr_batch_ready,
    input logic                          i_llr_cand_valid,
    input logic             [SLOT_W-1:0] i_llr_cand_slot,
    input logic             [CAND_W-1:0] i_llr_cand_index,
    input fth_cand_status_e              i_llr_cand_status,
    input logic                          i_llr_end_valid,
    input logic             [BANK_W-1:0] i_llr_end_bank,

    // fth_frz
    input logic                   i_cmp_ready,
    input logic                   i_cmp_done_valid,
    input logic [PROG_SLOT_W-1:0] i_cmp_slot,
    input logic                   i_cmp_err,

    // Engines
    input logic          [NUM_ENGINES-1:0]      i_disp_ready,
    input logic          [NUM_ENGINES-1:0]      i_res_valid,
    input logic          [NUM_ENGINES-1:0]      i_res_frame,    // frame that answers
    input fth_hyp_code_e [NUM_ENGINES-1:0]      i_res_code,
    input logic          [NUM_ENGINES-1:0]      i_res_requeue,
    input logic          [NUM_ENGINES-1:0][1:0] i_res_metric,

    input logic i_log_ready
);

  // SEARCH UNIT
  logic [NUM_ENGINES-1:0] engine_en;
  logic [NUM_ENGINES-1:0] disp_ready;
  logic [NUM_ENGINES-1:0] res_valid;

  assign engine_en  = i_engine_en;
  assign disp_ready = i_disp_ready;
  assign res_valid  = i_res_valid;

  fth_srch_job_t sjob;
  fth_cand_beat_t scand;
  logic [NUM_AL-1:0][PM_W-1:0] threshold;
  fth_result_t [NUM_ENGINES-1:0] res_in;
  logic [BATCH_SEQ_W-1:0] headers_r;  // headers taken, the next sequence number
  logic [RD_BEAT_W-1:0] beats_owed_r;
  logic srch_idle;
  logic [1:0] open_batches;
  logic sjob_ready;
  logic scand_ready;
  logic swr_req_valid;
  fth_wr_req_t swr_req;
  logic swr_data_valid;
  logic [AXI_DATA_W-1:0] swr_data;
  fth_wr_done_t swr_done;
  logic sstat_valid;
  fth_status_t sstat;
  logic llr_batch_valid;
  fth_llr_batch_t llr_batch;
  logic llr_close_valid;
  logic [BANK_W-1:0] llr_close_bank;
  logic llr_release_valid;
  logic [BANK_W-1:0] llr_release_bank;
  fth_llr_cand_t llr_cand;
  logic cmp_valid;
  fth_compile_req_t cmp;
  logic [HYP_CNT_W-1:0] cmp_uses;
  logic prog_release_valid;
  logic [PROG_SLOT_W-1:0] prog_release_slot;
  logic [HYP_CNT_W-1:0] prog_release_count;
  logic [NUM_ENGINES-1:0] disp_valid;
  fth_dispatch_t disp;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0] frame_busy;
  fth_result_t [NUM_ENGINES-1:0] res;
  logic [NUM_ENGINES-1:0] res_ready;
  logic flush_valid;
  logic [SLOT_W-1:0] flush_slot;
  logic log_valid;
  fth_log_word_t log_word;

  assign llr_cand = '{
          bank: BANK_W'(i_llr_cand_slot),
          slot: i_llr_cand_slot,
          cand: i_llr_cand_index,
          status: i_llr_cand_status
      };

  fth_srch #(
      .NUM_ENGINES(NUM_ENGINES),
      .CMP_HOLDOFF(CMP_HOLDOFF)
  ) u_srch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_engine_en         (engine_en),
      .i_engine_quar       (i_engine_quar),
      .i_srch_abort        (i_srch_abort),
      .i_threshold         (threshold),
      .o_srch_idle         (srch_idle),
      .o_open_batches      (open_batches),
      .i_sjob_valid        (i_sjob_valid),
      .o_sjob_ready        (sjob_ready),
      .i_sjob              (sjob),
      .i_scand_valid       (i_scand_valid),
      .o_scand_ready       (scand_ready),
      .i_scand             (scand),
      .o_swr_req_valid     (swr_req_valid),
      .i_swr_req_ready     (i_swr_req_ready),
      .o_swr_req           (swr_req),
      .o_swr_data_valid    (swr_data_valid),
      .i_swr_data_ready    (i_swr_data_ready),
      .o_swr_data          (swr_data),
      .i_swr_done_valid    (i_swr_done_valid),
      .i_swr_done          (swr_done),
      .o_sstat_valid       (sstat_valid),
      .i_sstat_ready       (i_sstat_ready),
      .o_sstat             (sstat),
      .o_llr_batch_valid   (llr_batch_valid),
      .i_llr_batch_ready   (i_llr_batch_ready),
      .o_llr_batch         (llr_batch),
      .o_llr_close_valid   (llr_close_valid),
      .o_llr_close_bank    (llr_close_bank),
      .o_llr_release_valid (llr_release_valid),
      .o_llr_release_bank  (llr_release_bank),
      .i_llr_cand_valid    (i_llr_cand_valid),
      .i_llr_cand          (llr_cand),
      .i_llr_end_valid     (i_llr_end_valid),
      .i_llr_end_bank      (i_llr_end_bank),
      .i_load_req_valid    ('0),
      .i_load_req_ready    ('0),
      .i_load_req_bank     ('0),
      .i_load_last         ('0),
      .o_cmp_valid         (cmp_valid),
      .i_cmp_ready         (i_cmp_ready),
      .o_cmp               (cmp),
      .o_cmp_uses          (cmp_uses),
      .i_cmp_done_valid    (i_cmp_done_valid),
      .i_cmp_slot          (i_cmp_slot),
      .i_cmp_err           (i_cmp_err),
      .o_prog_release_valid(prog_release_valid),
      .o_prog_release_slot (prog_release_slot),
      .o_prog_release_count(prog_release_count),
      .o_disp_valid        (disp_valid),
      .i_disp_ready        (disp_ready),
      .o_disp              (disp),
      .i_frame_busy        (frame_busy),
      .i_res_valid         (res_valid),
      .o_res_ready         (res_ready),
      .i_res               (res),
      .o_flush_valid       (flush_valid),
      .o_flush_slot        (flush_slot),
      .o_log_valid         (log_valid),
      .i_log_ready         (i_log_ready),
      .o_log_word          (log_word)
  );

  // HEADERS AND TABLE BEATS
  // Fields that steer no control take fixed values. A and the RNTIs come from
  // a few choices that cover both sides of every legality rule.
  localparam logic [3:0][A_W-1:0] A_CHOICE = {8'd141, 8'd140, 8'd40, 8'd12};


  always_comb begin
    sjob                 = '0;
    sjob.seq             = headers_r;
    sjob.ring_idx        = headers_r[RING_IDX_W-1:0];
    sjob.axi_err         = i_job_axi_err;
    sjob.desc.cand_count = CAND_COUNT_W'(i_job_cand_count);
    sjob.desc.cand_et    = i_job_cand_et;
    sjob.desc.size_valid = i_job_size_valid;
    sjob.desc.rnti_valid = MAX_RNTIS'(i_job_rnti_valid);
    sjob.desc.deadline   = 32'(i_job_deadline);
    for (int s = 0; s < MAX_SIZES; s++) begin
      sjob.desc.a[s]         = A_CHOICE[i_job_a_pick[s]];
      sjob.desc.rnti_mask[s] = MAX_RNTIS'(i_job_rnti_mask[s]);
    end
    for (int r = 0; r < MAX_RNTIS; r++) sjob.desc.rnti[r] = RNTI_W'(r + 1);
    if (i_job_rnti_equal) sjob.desc.rnti[1] = sjob.desc.rnti[0];
    sjob.desc.cand_addr = i_job_unaligned ? AXI_ADDR_W'(8) : '0;
    sjob.desc.result_addr = '0;
    sjob.cand_beats = i_job_axi_err ? RD_BEAT_W'(0) :
        srch_cand_beats(sjob.desc.cand_count, sjob.desc.cand_addr[3:0]);
  end

  always_comb begin
    scand         = '0;
    scand.last    = beats_owed_r == RD_BEAT_W'(1);
    scand.mem_err = i_cand_mem_err;
    for (int k = 0; k < CANDS_PER_BEAT; k++) begin
      scand.entry[k][2:0]   = i_cand_al[k];
      scand.entry[k][13:10] = i_cand_sizes[k];
    end
  end

  assign threshold = '0;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_res_in
    always_comb begin
      res_in[e]          = '0;
      res_in[e].code     = i_res_code[e];
      res_in[e].requeue  = i_res_requeue[e];
      res_in[e].metric   = PM_W'(i_res_metric[e]);
      res_in[e].rnti_idx = RNTI_IDX_W'(i_res_metric[e][0]);
    end
  end

  logic           sjob_take;
  logic           scand_take;
  logic           sjob_wait_r;
  logic           scand_wait_r;
  fth_srch_job_t  sjob_r;
  fth_cand_beat_t scand_r;

  assign sjob_take  = i_sjob_valid & sjob_ready;
  assign scand_take = i_scand_valid & scand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      headers_r    <= '0;
      beats_owed_r <= '0;
      sjob_wait_r  <= 1'b0;
      scand_wait_r <= 1'b0;
    end else begin
      headers_r    <= headers_r + BATCH_SEQ_W'(sjob_take);
      sjob_wait_r  <= i_sjob_valid & ~sjob_ready;
      scand_wait_r <= i_scand_valid & ~scand_ready;
      if (sjob_take) beats_owed_r <= sjob.cand_beats;
      else if (scand_take) beats_owed_r <= beats_owed_r - RD_BEAT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    sjob_r  <= sjob;
    scand_r <= scand;
  end

  // WRITE ENGINE
  // Requests own the port until their last beat, and dones come back in
  // request order with the job reference of the write.
  localparam int unsigned WRQ_W = $clog2(WR_QUEUE + 1);

  logic                        req_take;
  logic                        data_take;
  logic         [  WR_LEN_W:0] beats_left_r;
  fth_job_ref_t                cur_job_r;
  fth_job_ref_t [WR_QUEUE-1:0] done_job_r;
  logic         [   WRQ_W-1:0] done_count_r;
  logic                        write_last;

  assign req_take   = swr_req_valid & i_swr_req_ready;
  assign data_take  = swr_data_valid & i_swr_data_ready;
  assign write_last = data_take && beats_left_r == (WR_LEN_W + 1)'(1);
  assign swr_done   = '{job: done_job_r[0], resp: i_swr_done_resp};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
      done_count_r <= '0;
    end else begin
      if (req_take) beats_left_r <= (WR_LEN_W + 1)'(swr_req.len) + (WR_LEN_W + 1)'(1);
      else if (data_take) beats_left_r <= beats_left_r - (WR_LEN_W + 1)'(1);
      done_count_r <= done_count_r + WRQ_W'(write_last) - WRQ_W'(i_swr_done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) cur_job_r <= swr_req.job;
    if (i_swr_done_valid) begin
      for (int k = 0; k + 1 < WR_QUEUE; k++) done_job_r[k] <= done_job_r[k+1];
    end
    for (int k = 0; k < WR_QUEUE; k++) begin
      if (write_last && WRQ_W'(k) == done_count_r - WRQ_W'(i_swr_done_valid)) begin
        done_job_r[k] <= cur_job_r;
      end
    end
  end

  // FTH_LLR
  localparam int unsigned CAND_SEL_W = $clog2(MAX_CANDS);

  // A bound bank gets at most one event per candidate below its count, then
  // one end event once every candidate has one or the bank was closed.
  logic [NUM_BANKS-1:0]                 bank_bound_r;
  logic [NUM_BANKS-1:0]                 bank_closed_r;
  logic [NUM_BANKS-1:0]                 bank_ended_r;
  logic [NUM_BANKS-1:0][ MAX_CANDS-1:0] bank_seen_r;
  logic [NUM_BANKS-1:0][CAND_CNT_W-1:0] bank_count_r;
  logic [NUM_BANKS-1:0][ MAX_CANDS-1:0] bank_owed;
  logic                                 batch_take;

  assign batch_take = llr_batch_valid & i_llr_batch_ready;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_owed
    for (genvar c = 0; c < MAX_CANDS; c++) begin : g_cand
      assign bank_owed[b][c] = CAND_CNT_W'(c) < bank_count_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_bound_r  <= '0;
      bank_closed_r <= '0;
      bank_ended_r  <= '0;
      bank_seen_r   <= '0;
      bank_count_r  <= '0;
    end else begin
      if (batch_take && llr_batch.bound) begin
        bank_bound_r[llr_batch.bank]  <= 1'b1;
        bank_closed_r[llr_batch.bank] <= 1'b0;
        bank_ended_r[llr_batch.bank]  <= 1'b0;
        bank_seen_r[llr_batch.bank]   <= '0;
        bank_count_r[llr_batch.bank]  <= llr_batch.cand_count;
      end
      if (llr_close_valid) bank_closed_r[llr_close_bank] <= 1'b1;
      if (i_llr_cand_valid) bank_seen_r[i_llr_cand_slot][i_llr_cand_index[CAND_SEL_W-1:0]] <= 1'b1;
      if (i_llr_end_valid) bank_ended_r[i_llr_end_bank] <= 1'b1;
      if (llr_release_valid) bank_bound_r[llr_release_bank] <= 1'b0;
    end
  end

  // FTH_FRZ
  logic cmp_pend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cmp_pend_r <= 1'b0;
    else if (cmp_valid && i_cmp_ready) cmp_pend_r <= 1'b1;
    else if (i_cmp_done_valid) cmp_pend_r <= 1'b0;
  end

  // ENGINES
  // Two frames per engine. A dispatch takes the lowest free frame, and a
  // result names a busy frame and frees it, a requeue included.
  logic        [NUM_ENGINES-1:0][NUM_FRAMES-1:0]             frame_busy_r;
  logic        [NUM_ENGINES-1:0][NUM_FRAMES-1:0][SLOT_W-1:0] frame_slot_r;
  logic        [NUM_ENGINES-1:0][NUM_FRAMES-1:0][ HYP_W-1:0] frame_hyp_r;
  logic        [NUM_ENGINES-1:0]                             res_wait_r;
  fth_result_t [NUM_ENGINES-1:0]                             res_r;
  logic        [NUM_ENGINES-1:0]                             res_frame_r;

  assign frame_busy = frame_busy_r;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_res
    always_comb begin
      res[e]      = res_in[e];
      res[e].slot = frame_slot_r[e][i_res_frame[e]];
      res[e].hyp  = frame_hyp_r[e][i_res_frame[e]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_busy_r <= '0;
      res_wait_r   <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        res_wait_r[e] <= res_valid[e] & ~res_ready[e];
        if (res_valid[e] && res_ready[e]) frame_busy_r[e][i_res_frame[e]] <= 1'b0;
        if (disp_valid[e] && disp_ready[e]) begin
          if (!frame_busy_r[e][0]) frame_busy_r[e][0] <= 1'b1;
          else frame_busy_r[e][1] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      res_r[e]       <= res_in[e];
      res_frame_r[e] <= i_res_frame[e];
      if (disp_valid[e] && disp_ready[e]) begin
        if (!frame_busy_r[e][0]) begin
          frame_slot_r[e][0] <= disp.slot;
          frame_hyp_r[e][0]  <= disp.hyp;
        end else begin
          frame_slot_r[e][1] <= disp.slot;
          frame_hyp_r[e][1]  <= disp.hyp;
        end
      end
    end
  end

  // CHECKER
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] slot_pend;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] slot_dropped;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] slot_drop_hit;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] slot_take;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] held_slot;
  logic [NUM_ENGINES-1:0][HYP_W-1:0] held_hyp;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_held
    assign held_slot[e] = u_srch.u_rec.held_r[e].slot;
    assign held_hyp[e]  = u_srch.u_rec.held_r[e].hyp;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_state
    assign slot_pend[s] = u_srch.g_slot[s].u_slot.pend_r;
    assign slot_dropped[s] = u_srch.g_slot[s].u_slot.drop_r;
    assign slot_drop_hit[s] = u_srch.g_slot[s].u_slot.drop_abort |
        u_srch.g_slot[s].u_slot.drop_event | u_srch.g_slot[s].u_slot.drop_skip;
    assign slot_take[s] = u_srch.g_slot[s].u_slot.take_mask;
  end

  fth_srch_job_check #(
      .NUM_ENGINES(NUM_ENGINES),
      .TAG_W      (TAG_W)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sjob_take   (sjob_take),
      .i_sjob        (sjob),
      .i_scand_take  (scand_take),
      .i_scand       (scand),
      .i_accept      (u_srch.stage_take),
      .i_accept_seq  (u_srch.stage.seq),
      .i_accept_slot (u_srch.alloc_slot),
      .i_batch_take  (batch_take),
      .i_batch       (llr_batch),
      .i_bank_bound  (bank_bound_r),
      .i_req_take    (req_take),
      .i_req         (swr_req),
      .i_data_take   (data_take),
      .i_done_valid  (i_swr_done_valid),
      .i_done_job    (swr_done.job),
      .i_disp_valid  (disp_valid),
      .i_disp_ready  (disp_ready),
      .i_disp        (disp),
      .i_requeue_take(res_valid & res_ready & i_res_requeue),
      .i_res_take    (res_valid & res_ready),
      .i_res_frame   (i_res_frame),
      .i_frame_busy  (frame_busy_r),
      .i_frame_hyp   (frame_hyp_r),
      .i_frame_slot  (frame_slot_r),
      .i_pend        (slot_pend),
      .i_dropped     (slot_dropped),
      .i_drop_hit    (slot_drop_hit),
      .i_take        (slot_take),
      .i_held        (u_srch.u_rec.held_valid_r),
      .i_held_slot   (held_slot),
      .i_held_hyp    (held_hyp),
      .i_stat_take   (sstat_valid & i_sstat_ready),
      .i_stat        (sstat)
  );

  // TAKE INVARIANTS
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             slot_llr_ok;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0]             slot_sibling;
  logic [NUM_SLOTS-1:0][MAX_HYPS-1:0][CAND_W-1:0] slot_cand;
  logic [NUM_SLOTS-1:0]                           slot_ended;
  logic [NUM_SLOTS-1:0]                           slot_ev_valid;
  logic [NUM_SLOTS-1:0][  CAND_W-1:0]             slot_ev_cand;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_take_state
    assign slot_llr_ok[s]   = u_srch.g_slot[s].u_slot.llr_ok_r;
    assign slot_sibling[s]  = u_srch.g_slot[s].u_slot.sibling_found_r;
    assign slot_cand[s]     = u_srch.g_slot[s].u_slot.cand_r;
    assign slot_ended[s]    = u_srch.g_slot[s].u_slot.ended_r;
    assign slot_ev_valid[s] = u_srch.g_slot[s].u_slot.ev_valid_r;
    assign slot_ev_cand[s]  = u_srch.g_slot[s].u_slot.ev_cand_r;
  end

  fth_srch_take_check u_take (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (u_srch.alloc),
      .i_free         (u_srch.slot_free),
      .i_unbound      (u_srch.unbound),
      .i_stop         (u_srch.stop),
      .i_ended        (slot_ended),
      .i_pend         (slot_pend),
      .i_llr_ok       (slot_llr_ok),
      .i_sibling      (slot_sibling),
      .i_take         (slot_take),
      .i_cand         (slot_cand),
      .i_ev_valid     (slot_ev_valid),
      .i_ev_cand      (slot_ev_cand),
      .i_requeue_valid(u_srch.requeue_valid),
      .i_requeue_slot (u_srch.requeue_slot),
      .i_requeue_hyp  (u_srch.requeue_hyp),
      .i_resolve_valid(u_srch.resolve_valid),
      .i_resolve_slot (u_srch.resolve_slot),
      .i_resolve_hyp  (u_srch.resolve_hyp),
      .i_pick_valid   (u_srch.u_disp.pick_valid_r),
      .i_pick_slot    (u_srch.u_disp.pick_slot_r),
      .i_pick_hyp     (u_srch.u_disp.pick_hyp_r),
      .i_disp_valid   (u_srch.u_disp.disp_valid_r),
      .i_disp_slot    (u_srch.u_disp.disp_r.slot),
      .i_disp_hyp     (u_srch.u_disp.disp_r.hyp),
      .i_bank_bound   (bank_bound_r),
      .i_bank_ended   (bank_ended_r),
      .i_bank_seen    (bank_seen_r)
  );

  // INPUT RULES
  logic sjob_legal;
  logic scand_legal;
  logic held_legal;
  logic done_legal;
  logic llr_legal;
  logic cmp_legal;
  logic engine_legal;

  // Table beats follow their header, as many as it announces.
  assign sjob_legal = !i_sjob_valid || beats_owed_r == '0;
  assign scand_legal = !i_scand_valid || (beats_owed_r != '0 && !sjob_take);
  assign held_legal = (!sjob_wait_r || (i_sjob_valid && sjob == sjob_r)) &&
      (!scand_wait_r || (i_scand_valid && scand == scand_r));

  assign done_legal = !i_swr_done_valid || done_count_r != '0;

  always_comb begin
    llr_legal = 1'b1;
    if (i_llr_cand_valid) begin
      if (!bank_bound_r[i_llr_cand_slot] || bank_ended_r[i_llr_cand_slot]) llr_legal = 1'b0;
      if (CAND_CNT_W'(i_llr_cand_index) >= CAND_CNT_W'(MAX_CANDS)) llr_legal = 1'b0;
      else if (!bank_owed[i_llr_cand_slot][i_llr_cand_index[CAND_SEL_W-1:0]] ||
               bank_seen_r[i_llr_cand_slot][i_llr_cand_index[CAND_SEL_W-1:0]])
        llr_legal = 1'b0;
      if (i_llr_cand_status > CAND_MEM_ERROR) llr_legal = 1'b0;
    end
    if (i_llr_end_valid) begin
      if (!bank_bound_r[i_llr_end_bank] || bank_ended_r[i_llr_end_bank]) llr_legal = 1'b0;
      if (!bank_closed_r[i_llr_end_bank] &&
          (bank_seen_r[i_llr_end_bank] & bank_owed[i_llr_end_bank]) != bank_owed[i_llr_end_bank])
        llr_legal = 1'b0;
    end
  end

  assign cmp_legal = !i_cmp_done_valid || cmp_pend_r;

  always_comb begin
    engine_legal = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (disp_ready[e] && (&frame_busy_r[e])) engine_legal = 1'b0;
      if (res_valid[e] && !frame_busy_r[e][i_res_frame[e]]) engine_legal = 1'b0;
      if (res_valid[e] && i_res_code[e] > HYP_PROG_ERROR) engine_legal = 1'b0;
      if (res_wait_r[e] && !(res_valid[e] && res_in[e] == res_r[e] &&
                             i_res_frame[e] == res_frame_r[e]))
        engine_legal = 1'b0;
    end
  end

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb if (first_r) assume (!i_rst_n);

  m_sjob_legal :
  assume property (@(posedge i_clk) !i_rst_n || sjob_legal);
  m_scand_legal :
  assume property (@(posedge i_clk) !i_rst_n || scand_legal);
  m_held_legal :
  assume property (@(posedge i_clk) !i_rst_n || held_legal);
  m_done_legal :
  assume property (@(posedge i_clk) !i_rst_n || done_legal);
  m_wr_queue :
  assume property (@(posedge i_clk) !i_rst_n || !req_take || done_count_r < WRQ_W'(WR_QUEUE));
  m_llr_legal :
  assume property (@(posedge i_clk) !i_rst_n || llr_legal);
  m_cmp_legal :
  assume property (@(posedge i_clk) !i_rst_n || cmp_legal);
  m_engine_legal :
  assume property (@(posedge i_clk) !i_rst_n || engine_legal);
`ifdef FTH_SRCH_DEEP
  // The batch tasks take one batch at a time, each a legal table of one
  // hypothesis, and neighbours that answer at once.
  m_one_batch :
  assume property (@(posedge i_clk) !i_rst_n || !i_sjob_valid || u_check.open_r == '0);
  m_one_hyp :
  assume property (@(posedge i_clk) !i_rst_n || !i_sjob_valid || (!i_job_axi_err &&
      i_job_cand_count == 4'd1 && i_job_size_valid == 4'b0001 && i_job_a_pick[0] == 2'd1 &&
      i_job_rnti_valid == 2'b11 && i_job_rnti_mask[0] == 2'b01 && !i_job_rnti_equal &&
      !i_job_unaligned));
  m_one_cand :
  assume property (@(posedge i_clk) !i_rst_n || !i_scand_valid ||
      (!i_cand_mem_err && i_cand_sizes[0] == 4'b0001 && i_cand_al[0] == 3'd1));
  m_eager :
  assume property (@(posedge i_clk) !i_rst_n || (i_swr_req_ready && i_swr_data_ready &&
      i_sstat_ready && i_llr_batch_ready && i_cmp_ready && i_log_ready &&
      i_swr_done_valid == (done_count_r != '0) && i_swr_done_resp == AXI_OKAY));
`endif
`ifdef FTH_SRCH_STEER
  // The batch cover also fixes the choices that no status needs, so that
  // each step of the search stays small.
  logic                 steer_legal;
  logic [NUM_SLOTS-1:0] steer_slot;

  always_comb begin
    steer_legal = i_engine_en == '1 && i_engine_quar == '0 && !i_cmp_err &&
        i_cmp_done_valid == cmp_pend_r && (!i_llr_cand_valid || i_llr_cand_status == CAND_OK) &&
        i_sjob_valid == (u_check.open_r == '0 && beats_owed_r == '0) &&
        i_scand_valid == (beats_owed_r != '0 && !sjob_take) &&
        i_llr_cand_valid == (bank_bound_r[0] && !bank_seen_r[0][0] && !bank_ended_r[0]) &&
        i_llr_cand_slot == '0 && i_llr_cand_index == '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (disp_ready[e] != !(&frame_busy_r[e])) steer_legal = 1'b0;
      if (res_valid[e] != (|frame_busy_r[e])) steer_legal = 1'b0;
      if (i_res_code[e] != HYP_CRC_FAIL || i_res_metric[e] != '0) steer_legal = 1'b0;
    end
    if (steer_slot != '1) steer_legal = 1'b0;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_steer
    assign steer_slot[s] = !u_srch.g_slot[s].u_rank.o_busy &&
        u_srch.g_slot[s].u_rank.o_count == '0 && u_srch.g_slot[s].u_slot.u_prog.o_compiled == '1;
  end

  m_steer :
  assume property (@(posedge i_clk) !i_rst_n || steer_legal);
`endif
`else
  m_sjob_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) sjob_legal);
  m_scand_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) scand_legal);
  m_held_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) held_legal);
  m_done_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) done_legal);
  m_wr_queue :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      req_take |-> done_count_r < WRQ_W'(WR_QUEUE));
  m_llr_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) llr_legal);
  m_cmp_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) cmp_legal);
  m_engine_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) engine_legal);
`endif

endmodule
