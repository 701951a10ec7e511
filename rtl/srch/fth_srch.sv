// Search unit: batch validation, hypothesis dispatch, result records, ranking and statuses.
module fth_srch
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter int unsigned CMP_HOLDOFF = 64  // cycles before a refused compile is retried
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  logic [NUM_ENGINES-1:0]           i_engine_en,
    input  logic [NUM_ENGINES-1:0]           i_engine_quar,
    input  logic                             i_srch_abort,
    input  logic [     NUM_AL-1:0][PM_W-1:0] i_threshold,
    output logic                             o_srch_idle,
    output logic [            1:0]           o_open_batches,

    // fth_dma
    input  logic                            i_sjob_valid,
    output logic                            o_sjob_ready,
    input  fth_srch_job_t                   i_sjob,
    input  logic                            i_scand_valid,
    output logic                            o_scand_ready,
    input  fth_cand_beat_t                  i_scand,
    output logic                            o_swr_req_valid,
    input  logic                            i_swr_req_ready,
    output fth_wr_req_t                     o_swr_req,
    output logic                            o_swr_data_valid,
    input  logic                            i_swr_data_ready,
    output logic           [AXI_DATA_W-1:0] o_swr_data,
    input  logic                            i_swr_done_valid,
    input  fth_wr_done_t                    i_swr_done,
    output logic                            o_sstat_valid,
    input  logic                            i_sstat_ready,
    output fth_status_t                     o_sstat,

    // fth_llr
    output logic                        o_llr_batch_valid,
    input  logic                        i_llr_batch_ready,
    output fth_llr_batch_t              o_llr_batch,
    output logic                        o_llr_close_valid,
    output logic           [BANK_W-1:0] o_llr_close_bank,
    output logic                        o_llr_release_valid,
    output logic           [BANK_W-1:0] o_llr_release_bank,
    input  logic                        i_llr_cand_valid,
    input  fth_llr_cand_t               i_llr_cand,
    input  logic                        i_llr_end_valid,
    input  logic           [BANK_W-1:0] i_llr_end_bank,

    // Engine loads seen at fth_llr, for bank release
    input logic [NUM_ENGINES-1:0]             i_load_req_valid,
    input logic [NUM_ENGINES-1:0]             i_load_req_ready,
    input logic [NUM_ENGINES-1:0][BANK_W-1:0] i_load_req_bank,
    input logic [NUM_ENGINES-1:0]             i_load_last,

    // fth_frz
    output logic                               o_cmp_valid,
    input  logic                               i_cmp_ready,
    output fth_compile_req_t                   o_cmp,
    output logic             [  HYP_CNT_W-1:0] o_cmp_uses,
    input  logic                               i_cmp_done_valid,
    input  logic             [PROG_SLOT_W-1:0] i_cmp_slot,
    input  logic                               i_cmp_err,
    output logic                               o_prog_release_valid,
    output logic             [PROG_SLOT_W-1:0] o_prog_release_slot,
    output logic             [  HYP_CNT_W-1:0] o_prog_release_count,

    // Engines
    output logic          [NUM_ENGINES-1:0]                 o_disp_valid,
    input  logic          [NUM_ENGINES-1:0]                 i_disp_ready,
    output fth_dispatch_t                                   o_disp,
    input  logic          [NUM_ENGINES-1:0][NUM_FRAMES-1:0] i_frame_busy,
    input  logic          [NUM_ENGINES-1:0]                 i_res_valid,
    output logic          [NUM_ENGINES-1:0]                 o_res_ready,
    input  fth_result_t   [NUM_ENGINES-1:0]                 i_res,
    output logic                                            o_flush_valid,
    output logic          [     SLOT_W-1:0]                 o_flush_slot,

    // Error log port of fth_csr
    output logic          o_log_valid,
    input  logic          i_log_ready,
    output fth_log_word_t o_log_word
);

  localparam int unsigned LOOKS = 2;  // dispatch and records
  localparam int unsigned HOLDOFF_W = $clog2(CMP_HOLDOFF + 1);

  // Every valid and ready at the ports is gated by the reset input, so nothing
  // moves before the flops take their reset values.

  // ACCEPT
  logic                              stage_valid;
  logic                              stage_take;
  fth_batch_t                        stage;
  fth_cand_al_t                      stage_al;
  fth_cand_sizes_t                   stage_sizes;
  logic                              out_valid;
  logic            [BATCH_SEQ_W-1:0] out_seq;
  logic                              out_bound;
  logic                              out_pop;
  logic                              fail_valid;
  fth_status_t                       fail_stat;
  logic                              fail_pop;
  logic                              acc_log_valid;
  fth_log_word_t                     acc_log_word;
  logic                              acc_log_take;
  logic                              acc_busy;

  fth_srch_accept u_accept (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sjob_valid (i_sjob_valid),
      .o_sjob_ready (o_sjob_ready),
      .i_sjob       (i_sjob),
      .i_scand_valid(i_scand_valid),
      .o_scand_ready(o_scand_ready),
      .i_scand      (i_scand),
      .o_stage_valid(stage_valid),
      .i_stage_take (stage_take),
      .o_stage      (stage),
      .o_stage_al   (stage_al),
      .o_stage_sizes(stage_sizes),
      .o_out_valid  (out_valid),
      .o_out_seq    (out_seq),
      .o_out_bound  (out_bound),
      .i_out_pop    (out_pop),
      .o_fail_valid (fail_valid),
      .o_fail       (fail_stat),
      .i_fail_pop   (fail_pop),
      .o_log_valid  (acc_log_valid),
      .o_log_word   (acc_log_word),
      .i_log_take   (acc_log_take),
      .o_busy       (acc_busy)
  );

  // SLOT SIGNALS
  logic             [ NUM_SLOTS-1:0]                                        alloc;
  logic             [ NUM_SLOTS-1:0]                                        slot_free;
  logic             [ NUM_SLOTS-1:0]                                        unbound;
  logic             [ NUM_SLOTS-1:0]                                        await_bind;
  logic             [ NUM_SLOTS-1:0]                                        bound;
  fth_batch_t       [ NUM_SLOTS-1:0]                                        batch;
  fth_cand_al_t     [ NUM_SLOTS-1:0]                                        slot_al;
  logic             [ NUM_SLOTS-1:0]                                        cand_valid;
  logic             [ NUM_SLOTS-1:0]                                        end_valid;
  logic             [ NUM_SLOTS-1:0]                                        bank_busy;
  logic             [ NUM_SLOTS-1:0][        MAX_HYPS-1:0]                  ready;
  logic             [ NUM_SLOTS-1:0][        MAX_HYPS-1:0]                  pend;
  logic             [ NUM_SLOTS-1:0]                                        stop;
  logic             [ NUM_SLOTS-1:0]                                        take;
  logic             [ NUM_SLOTS-1:0][           LOOKS-1:0][      HYP_W-1:0] look_hyp;
  fth_hyp_info_t    [ NUM_SLOTS-1:0][           LOOKS-1:0]                  look;
  fth_hyp_info_t    [ NUM_SLOTS-1:0]                                        disp_look;
  fth_hyp_info_t    [ NUM_SLOTS-1:0]                                        rec_look;
  logic             [ NUM_SLOTS-1:0][       NUM_PROGS-1:0][PROG_SLOT_W-1:0] frz_slot;
  logic             [ NUM_SLOTS-1:0]                                        drop_valid;
  logic             [ NUM_SLOTS-1:0][           HYP_W-1:0]                  drop_hyp;
  fth_hyp_code_e    [ NUM_SLOTS-1:0]                                        drop_code;
  logic             [ NUM_SLOTS-1:0]                                        drop_take;
  logic             [ NUM_SLOTS-1:0]                                        resolve;
  logic             [ NUM_SLOTS-1:0]                                        skip;
  logic             [ NUM_SLOTS-1:0]                                        requeue;
  logic             [ NUM_SLOTS-1:0]                                        wr_issue;
  logic             [ NUM_SLOTS-1:0]                                        wr_done;
  logic             [ NUM_SLOTS-1:0]                                        sum_req;
  logic             [ NUM_SLOTS-1:0]                                        sum_take;
  logic             [ NUM_SLOTS-1:0]                                        stat_valid;
  fth_status_t      [ NUM_SLOTS-1:0]                                        stat;
  logic             [ NUM_SLOTS-1:0]                                        stat_take;
  logic             [ NUM_SLOTS-1:0]                                        flush_req;
  logic             [ NUM_SLOTS-1:0]                                        flush_take;
  logic             [ NUM_SLOTS-1:0]                                        close_req;
  logic             [ NUM_SLOTS-1:0]                                        close_take;
  logic             [ NUM_SLOTS-1:0]                                        release_req;
  logic             [ NUM_SLOTS-1:0]                                        release_take;
  logic             [ NUM_SLOTS-1:0]                                        cmp_want;
  fth_compile_req_t [ NUM_SLOTS-1:0]                                        cmp_req;
  logic             [ NUM_SLOTS-1:0][       HYP_CNT_W-1:0]                  cmp_uses;
  logic             [ NUM_SLOTS-1:0]                                        cmp_grant;
  logic             [ NUM_SLOTS-1:0]                                        cmp_done;
  logic             [ NUM_SLOTS-1:0]                                        rel_valid;
  logic             [ NUM_SLOTS-1:0][     PROG_SLOT_W-1:0]                  rel_slot;
  logic             [ NUM_SLOTS-1:0][       HYP_CNT_W-1:0]                  rel_count;
  logic             [ NUM_SLOTS-1:0]                                        rel_take;
  logic             [ NUM_SLOTS-1:0]                                        list_busy;
  logic             [ NUM_SLOTS-1:0][       HYP_CNT_W-1:0]                  list_count;
  logic             [ NUM_SLOTS-1:0][SUMMARY_PER_BEAT-1:0][    ENTRY_W-1:0] list_group;
  logic             [ NUM_SLOTS-1:0]                                        ins;

  logic             [    SLOT_W-1:0]                                        older_r;

  // Dispatch and records
  logic             [     HYP_W-1:0]                                        disp_look_hyp;
  logic                                                                     disp_take;
  logic             [    SLOT_W-1:0]                                        disp_take_slot;
  logic             [     HYP_W-1:0]                                        disp_take_hyp;
  logic             [  ENGINE_W-1:0]                                        disp_take_engine;
  logic             [     HYP_W-1:0]                                        rec_look_hyp;
  logic                                                                     rec_req_valid;
  logic                                                                     rec_req_ready;
  fth_wr_req_t                                                              rec_req;
  logic                                                                     rec_data_valid;
  logic                                                                     rec_data_ready;
  logic             [AXI_DATA_W-1:0]                                        rec_data;
  logic                                                                     rec_data_last;
  logic                                                                     resolve_valid;
  logic             [    SLOT_W-1:0]                                        resolve_slot;
  logic             [     HYP_W-1:0]                                        resolve_hyp;
  fth_hyp_code_e                                                            resolve_code;
  logic                                                                     requeue_valid;
  logic             [    SLOT_W-1:0]                                        requeue_slot;
  logic             [     HYP_W-1:0]                                        requeue_hyp;
  logic                                                                     skip_valid;
  logic             [    SLOT_W-1:0]                                        skip_slot;
  logic             [    CAND_W-1:0]                                        skip_cand;
  logic                                                                     ins_valid;
  logic             [    SLOT_W-1:0]                                        ins_slot;
  fth_rank_entry_t                                                          ins_entry;
  logic                                                                     rec_log_valid;
  fth_log_word_t                                                            rec_log_word;
  logic                                                                     rec_log_take;
  logic             [   GROUP_W-1:0]                                        sum_group;
  logic                                                                     sum_req_valid;
  logic                                                                     sum_req_ready;
  fth_wr_req_t                                                              sum_wr_req;
  logic                                                                     sum_data_valid;
  logic                                                                     sum_data_ready;
  logic             [AXI_DATA_W-1:0]                                        sum_data;
  logic                                                                     sum_data_last;

  // SLOT ALLOCATION
  // A legal batch takes the lowest free slot, and slot s always binds bank s.
  logic             [    SLOT_W-1:0]                                        alloc_slot;

  assign alloc_slot = slot_free[0] ? SLOT_W'(0) : SLOT_W'(1);
  assign stage_take = stage_valid & (|slot_free);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_alloc
    assign alloc[s] = stage_take & (alloc_slot == SLOT_W'(s));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) older_r <= '0;
    else if (stage_take) older_r <= slot_free[~alloc_slot] ? alloc_slot : ~alloc_slot;
  end

  // BATCH OUTCOMES TO FTH_LLR
  // Outcomes leave in sequence order. A legal batch belongs to the older
  // slot not yet bound, and leaves once that slot has expanded its
  // hypotheses, so no candidate event comes before them.
  logic [SLOT_W-1:0] bind_slot;

  assign bind_slot = unbound[older_r] ? older_r : ~older_r;
  assign o_llr_batch_valid = i_rst_n & out_valid & (~out_bound | await_bind[bind_slot]);
  assign out_pop = o_llr_batch_valid & i_llr_batch_ready;

  always_comb begin
    o_llr_batch       = '0;
    o_llr_batch.seq   = out_seq;
    o_llr_batch.bound = out_bound;
    if (out_bound) begin
      o_llr_batch.bank       = BANK_W'(bind_slot);
      o_llr_batch.slot       = bind_slot;
      o_llr_batch.cand_count = batch[bind_slot].cand_count;
      o_llr_batch.al         = slot_al[bind_slot];
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_bind
    assign bound[s] = out_pop & out_bound & (bind_slot == SLOT_W'(s));
  end

  // LLR EVENTS AND LOADS
  logic [NUM_ENGINES-1:0]             load_busy_r;
  logic [NUM_ENGINES-1:0][BANK_W-1:0] load_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_load_req_valid[e] && i_load_req_ready[e]) load_busy_r[e] <= 1'b1;
        else if (i_load_last[e]) load_busy_r[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_load_req_valid[e] && i_load_req_ready[e]) load_bank_r[e] <= i_load_req_bank[e];
    end
  end

  always_comb begin
    bank_busy = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_load_req_valid[e]) bank_busy[i_load_req_bank[e]] = 1'b1;
      if (load_busy_r[e]) bank_busy[load_bank_r[e]] = 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_events
    assign cand_valid[s] = i_llr_cand_valid & (i_llr_cand.slot == SLOT_W'(s));
    assign end_valid[s] = i_llr_end_valid & (i_llr_end_bank == BANK_W'(s));
    assign take[s] = disp_take & (disp_take_slot == SLOT_W'(s));
    assign resolve[s] = resolve_valid & (resolve_slot == SLOT_W'(s));
    assign skip[s] = skip_valid & (skip_slot == SLOT_W'(s));
    assign requeue[s] = requeue_valid & (requeue_slot == SLOT_W'(s));
    assign ins[s] = ins_valid & (ins_slot == SLOT_W'(s));
    assign wr_issue[s]   = (rec_req_valid & rec_req_ready & (rec_req.job.slot == SLOT_W'(s))) |
        sum_take[s];
    assign wr_done[s] = i_swr_done_valid & (i_swr_done.job.slot == SLOT_W'(s));
    assign look_hyp[s] = {rec_look_hyp, disp_look_hyp};
    assign disp_look[s] = look[s][0];
    assign rec_look[s] = look[s][1];
  end

  // SLOTS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    fth_srch_slot #(
        .SLOT (s),
        .LOOKS(LOOKS)
    ) u_slot (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_alloc         (alloc[s]),
        .i_alloc_batch   (stage),
        .i_alloc_al      (stage_al),
        .i_alloc_sizes   (stage_sizes),
        .o_free          (slot_free[s]),
        .o_unbound       (unbound[s]),
        .o_await_bind    (await_bind[s]),
        .i_bound         (bound[s]),
        .o_batch         (batch[s]),
        .o_al            (slot_al[s]),
        .i_abort         (i_srch_abort),
        .i_cand_valid    (cand_valid[s]),
        .i_cand          (i_llr_cand.cand),
        .i_cand_status   (i_llr_cand.status),
        .i_end           (end_valid[s]),
        .i_bank_busy     (bank_busy[s]),
        .o_ready         (ready[s]),
        .o_pend          (pend[s]),
        .o_stop          (stop[s]),
        .i_take_valid    (take[s]),
        .i_take_hyp      (disp_take_hyp),
        .i_look_hyp      (look_hyp[s]),
        .o_look          (look[s]),
        .o_frz_slot      (frz_slot[s]),
        .o_drop_valid    (drop_valid[s]),
        .o_drop_hyp      (drop_hyp[s]),
        .o_drop_code     (drop_code[s]),
        .i_drop_take     (drop_take[s]),
        .i_resolve_valid (resolve[s]),
        .i_resolve_hyp   (resolve_hyp),
        .i_resolve_code  (resolve_code),
        .i_skip_valid    (skip[s]),
        .i_skip_cand     (skip_cand),
        .i_requeue_valid (requeue[s]),
        .i_requeue_hyp   (requeue_hyp),
        .i_wr_issue      (wr_issue[s]),
        .i_wr_done_valid (wr_done[s]),
        .i_wr_done_err   (i_swr_done.resp != AXI_OKAY),
        .o_sum_req       (sum_req[s]),
        .i_sum_take      (sum_take[s]),
        .o_stat_valid    (stat_valid[s]),
        .o_stat          (stat[s]),
        .i_stat_ready    (stat_take[s]),
        .o_flush_req     (flush_req[s]),
        .i_flush_take    (flush_take[s]),
        .o_close_req     (close_req[s]),
        .i_close_take    (close_take[s]),
        .o_release_req   (release_req[s]),
        .i_release_take  (release_take[s]),
        .o_cmp_want      (cmp_want[s]),
        .o_cmp_req       (cmp_req[s]),
        .o_cmp_uses      (cmp_uses[s]),
        .i_cmp_grant     (cmp_grant[s]),
        .i_cmp_done_valid(cmp_done[s]),
        .i_cmp_err       (i_cmp_err),
        .i_cmp_slot      (i_cmp_slot),
        .o_rel_valid     (rel_valid[s]),
        .o_rel_slot      (rel_slot[s]),
        .o_rel_count     (rel_count[s]),
        .i_rel_take      (rel_take[s])
    );

    fth_srch_rank u_rank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (alloc[s]),
        .i_ins_valid(ins[s]),
        .i_ins      (ins_entry),
        .o_busy     (list_busy[s]),
        .o_count    (list_count[s]),
        .i_group    (sum_group),
        .o_group    (list_group[s])
    );
  end

  // DISPATCH
  fth_srch_disp #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_disp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ready      (ready),
      .i_pend       (pend),
      .i_stop       (stop),
      .i_older      (older_r),
      .o_look_hyp   (disp_look_hyp),
      .i_look       (disp_look),
      .i_batch      (batch),
      .i_frz_slot   (frz_slot),
      .i_threshold  (i_threshold),
      .i_engine_en  (i_engine_en),
      .i_engine_quar(i_engine_quar),
      .i_frame_busy (i_frame_busy),
      .i_disp_ready (i_disp_ready),
      .o_disp_valid (o_disp_valid),
      .o_disp       (o_disp),
      .o_take_valid (disp_take),
      .o_take_slot  (disp_take_slot),
      .o_take_hyp   (disp_take_hyp),
      .o_take_engine(disp_take_engine)
  );

  // RECORDS
  fth_srch_rec #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_rec (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_res_valid    (i_res_valid),
      .o_res_ready    (o_res_ready),
      .i_res          (i_res),
      .i_drop_valid   (drop_valid),
      .i_drop_hyp     (drop_hyp),
      .i_drop_code    (drop_code),
      .o_drop_take    (drop_take),
      .i_older        (older_r),
      .o_look_hyp     (rec_look_hyp),
      .i_look         (rec_look),
      .i_batch        (batch),
      .o_req_valid    (rec_req_valid),
      .i_req_ready    (rec_req_ready),
      .o_req          (rec_req),
      .o_data_valid   (rec_data_valid),
      .i_data_ready   (rec_data_ready),
      .o_data         (rec_data),
      .o_data_last    (rec_data_last),
      .o_resolve_valid(resolve_valid),
      .o_resolve_slot (resolve_slot),
      .o_resolve_hyp  (resolve_hyp),
      .o_resolve_code (resolve_code),
      .o_requeue_valid(requeue_valid),
      .o_requeue_slot (requeue_slot),
      .o_requeue_hyp  (requeue_hyp),
      .o_skip_valid   (skip_valid),
      .o_skip_slot    (skip_slot),
      .o_skip_cand    (skip_cand),
      .o_ins_valid    (ins_valid),
      .o_ins_slot     (ins_slot),
      .o_ins          (ins_entry),
      .o_log_valid    (rec_log_valid),
      .o_log_word     (rec_log_word),
      .i_log_take     (rec_log_take)
  );

  // SUMMARIES
  fth_srch_sum u_sum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sum_req   (sum_req),
      .o_sum_take  (sum_take),
      .i_older     (older_r),
      .i_batch     (batch),
      .i_count     (list_count),
      .i_list_busy (list_busy),
      .o_group     (sum_group),
      .i_group     (list_group),
      .o_req_valid (sum_req_valid),
      .i_req_ready (sum_req_ready),
      .o_req       (sum_wr_req),
      .o_data_valid(sum_data_valid),
      .i_data_ready(sum_data_ready),
      .o_data      (sum_data),
      .o_data_last (sum_data_last)
  );

  // WRITE PORT
  // The writer shown first keeps the port until its last data beat, so data
  // beats follow request order.
  typedef enum logic [1:0] {
    WR_NONE,
    WR_REC,
    WR_SUM
  } wr_owner_e;

  wr_owner_e wr_owner_r;
  wr_owner_e wr_owner;

  always_comb begin
    wr_owner = wr_owner_r;
    if (wr_owner_r == WR_NONE) begin
      if (rec_req_valid) wr_owner = WR_REC;
      else if (sum_req_valid) wr_owner = WR_SUM;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_owner_r <= WR_NONE;
    else if (o_swr_data_valid && i_swr_data_ready &&
             ((wr_owner == WR_REC && rec_data_last) || (wr_owner == WR_SUM && sum_data_last))) begin
      wr_owner_r <= WR_NONE;
    end else begin
      wr_owner_r <= wr_owner;
    end
  end

  assign o_swr_req_valid = i_rst_n &
      ((wr_owner == WR_REC) ? rec_req_valid : (wr_owner == WR_SUM) & sum_req_valid);
  assign o_swr_req = (wr_owner == WR_SUM) ? sum_wr_req : rec_req;
  assign o_swr_data_valid = i_rst_n &
      ((wr_owner == WR_REC) ? rec_data_valid : (wr_owner == WR_SUM) & sum_data_valid);
  assign o_swr_data = (wr_owner == WR_SUM) ? sum_data : rec_data;
  assign rec_req_ready = (wr_owner == WR_REC) & i_swr_req_ready;
  assign sum_req_ready = (wr_owner == WR_SUM) & i_swr_req_ready;
  assign rec_data_ready = (wr_owner == WR_REC) & i_swr_data_ready;
  assign sum_data_ready = (wr_owner == WR_SUM) & i_swr_data_ready;

  // STATUSES
  // Sources: slot 0, slot 1 and the failed-batch queue. A status once shown
  // stays until it is taken.
  localparam int unsigned STAT_SRCS = NUM_SLOTS + 1;

  logic [STAT_SRCS-1:0] stat_src;
  logic [STAT_SRCS-1:0] stat_pick;
  logic [STAT_SRCS-1:0] stat_lock_r;

  assign stat_src = {fail_valid, stat_valid};

  always_comb begin
    stat_pick = '0;
    if (stat_lock_r != '0) stat_pick = stat_lock_r;
    else if (stat_valid[older_r]) stat_pick[{1'b0, older_r}] = 1'b1;
    else if (stat_valid[~older_r]) stat_pick[{1'b0, ~older_r}] = 1'b1;
    else if (fail_valid) stat_pick[NUM_SLOTS] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stat_lock_r <= '0;
    else stat_lock_r <= (o_sstat_valid && !i_sstat_ready) ? stat_pick : '0;
  end

  assign o_sstat_valid = i_rst_n & (|(stat_pick & stat_src));
  assign o_sstat = stat_pick[NUM_SLOTS] ? fail_stat : (stat_pick[1] ? stat[1] : stat[0]);
  assign stat_take = stat_pick[NUM_SLOTS-1:0] & {NUM_SLOTS{i_sstat_ready}};
  assign fail_pop = stat_pick[NUM_SLOTS] & i_sstat_ready;

  // ERROR LOG
  logic log_lock_r;
  logic log_acc;

  assign log_acc      = log_lock_r | (~rec_log_valid & acc_log_valid);
  assign o_log_valid  = i_rst_n & (log_acc ? acc_log_valid : rec_log_valid);
  assign o_log_word   = log_acc ? acc_log_word : rec_log_word;
  assign acc_log_take = log_acc & acc_log_valid & i_log_ready;
  assign rec_log_take = ~log_acc & rec_log_valid & i_log_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_lock_r <= 1'b0;
    else log_lock_r <= log_acc & acc_log_valid & ~i_log_ready;
  end

  // BANK CLOSE, BANK RELEASE AND FLUSH
  // One of each a cycle, slot 0 first. Each slot holds its request until taken.
  assign o_llr_close_valid   = i_rst_n & (|close_req);
  assign o_llr_close_bank    = close_req[0] ? BANK_W'(0) : BANK_W'(1);
  assign close_take          = close_req[0] ? 2'b01 : {close_req[1], 1'b0};
  assign o_llr_release_valid = i_rst_n & (|release_req);
  assign o_llr_release_bank  = release_req[0] ? BANK_W'(0) : BANK_W'(1);
  assign release_take        = release_req[0] ? 2'b01 : {release_req[1], 1'b0};
  assign o_flush_valid       = i_rst_n & (|flush_req);
  assign o_flush_slot        = flush_req[0] ? SLOT_W'(0) : SLOT_W'(1);
  assign flush_take          = flush_req[0] ? 2'b01 : {flush_req[1], 1'b0};

  // COMPILES
  // One compile is in flight at a time. A refused or failed compile goes back
  // to its slot's queue, and requests pause for CMP_HOLDOFF cycles so the
  // program store can free a slot.
  logic                             cmp_valid_r;
  fth_compile_req_t                 cmp_r;
  logic             [HYP_CNT_W-1:0] cmp_uses_r;
  logic                             cmp_busy_r;
  logic             [   SLOT_W-1:0] cmp_owner_r;
  logic             [HOLDOFF_W-1:0] holdoff_r;
  logic             [   SLOT_W-1:0] cmp_pick;
  logic                             cmp_start;

  assign cmp_pick  = cmp_want[older_r] ? older_r : ~older_r;
  assign cmp_start = ~cmp_busy_r & (holdoff_r == '0) & cmp_want[cmp_pick];

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_cmp
    assign cmp_grant[s] = cmp_start & (cmp_pick == SLOT_W'(s));
    assign cmp_done[s]  = i_cmp_done_valid & cmp_busy_r & (cmp_owner_r == SLOT_W'(s));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      cmp_busy_r  <= 1'b0;
      cmp_owner_r <= '0;
      holdoff_r   <= '0;
    end else begin
      if (cmp_start) begin
        cmp_valid_r <= 1'b1;
        cmp_busy_r  <= 1'b1;
        cmp_owner_r <= cmp_pick;
      end else begin
        if (cmp_valid_r && i_cmp_ready) cmp_valid_r <= 1'b0;
        if (i_cmp_done_valid) cmp_busy_r <= 1'b0;
      end
      if (i_cmp_done_valid && i_cmp_err) holdoff_r <= HOLDOFF_W'(CMP_HOLDOFF);
      else if (holdoff_r != '0) holdoff_r <= holdoff_r - HOLDOFF_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_start) begin
      cmp_r      <= cmp_req[cmp_pick];
      cmp_uses_r <= cmp_uses[cmp_pick];
    end
  end

  assign o_cmp_valid          = i_rst_n & cmp_valid_r;
  assign o_cmp                = cmp_r;
  assign o_cmp_uses           = cmp_uses_r;

  // USE RELEASES
  assign o_prog_release_valid = i_rst_n & (|rel_valid);
  assign o_prog_release_slot  = rel_valid[0] ? rel_slot[0] : rel_slot[1];
  assign o_prog_release_count = rel_valid[0] ? rel_count[0] : rel_count[1];
  assign rel_take             = rel_valid[0] ? 2'b01 : {rel_valid[1], 1'b0};

  // STATE
  always_comb begin
    o_open_batches = '0;
    for (int s = 0; s < NUM_SLOTS; s++) o_open_batches = o_open_batches + 2'(~slot_free[s]);
  end

  assign o_srch_idle = (&slot_free) & ~acc_busy & ~cmp_busy_r & ~rec_log_valid &
      ~o_prog_release_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [15:0] jobs_r;  // headers taken less statuses given
  logic [NUM_ENGINES-1:0][1:0] frames_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_r   <= '0;
      frames_r <= '0;
    end else begin
      jobs_r <= jobs_r + 16'(i_sjob_valid & o_sjob_ready) - 16'(o_sstat_valid & i_sstat_ready);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        frames_r[e] <= frames_r[e] + 2'(o_disp_valid[e] & i_disp_ready[e]) -
            2'(i_res_valid[e] & o_res_ready[e]);
      end
    end
  end

  a_status_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sstat_valid && i_sstat_ready |-> jobs_r != '0)
  else $error("fth_srch: status without an accepted batch");

  a_idle_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_srch_idle |-> jobs_r == '0)
  else $error("fth_srch: idle with %0d batches owing a status", jobs_r);

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_frames
    a_frames :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        frames_r[e] <= 2'(NUM_FRAMES) && (frames_r[e] == 2'(NUM_FRAMES) -> !o_disp_valid[e]))
    else $error("fth_srch: engine %0d given more than %0d frames", e, NUM_FRAMES);

    a_result_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_valid[e] && o_res_ready[e] |-> frames_r[e] != '0)
    else $error("fth_srch: engine %0d returned a result it did not owe", e);
  end

  a_sstat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sstat_valid && !i_sstat_ready |=> o_sstat_valid && $stable(
      o_sstat
  ));

  a_swr_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swr_req_valid && !i_swr_req_ready |=> o_swr_req_valid && $stable(
      o_swr_req
  ));

  a_swr_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swr_data_valid && !i_swr_data_ready |=> o_swr_data_valid && $stable(
      o_swr_data
  ));

  a_batch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_llr_batch_valid && !i_llr_batch_ready |=> o_llr_batch_valid && $stable(
      o_llr_batch
  ));

  a_cmp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmp_valid && !i_cmp_ready |=> o_cmp_valid && $stable(
      o_cmp
  ) && $stable(
      o_cmp_uses
  ));

  a_log_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_log_valid && !i_log_ready |=> o_log_valid && $stable(
      o_log_word
  ));

  a_cand_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_cand_valid |-> i_llr_cand.bank == BANK_W'(i_llr_cand.slot) && !slot_free[i_llr_cand.slot]);

  a_cmp_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmp_done_valid |-> cmp_busy_r);

  // An engine ignores a flush for a frame it takes in the same cycle, so a
  // slot never dispatches while its flush is offered.
  a_no_dispatch_at_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_valid && (|o_disp_valid) |-> o_disp.slot != o_flush_slot)
  else $error("fth_srch: dispatch of slot %0d in the cycle of its flush", o_flush_slot);

  logic [MAX_ENGINES-1:0] disp_valid_all;

  assign disp_valid_all = MAX_ENGINES'(o_disp_valid);

  a_take_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      disp_take |-> disp_valid_all[disp_take_engine]);
`endif

endmodule
