// PBCH burst store, scrambling masks and combiner, one job at a time.
module fth_pbch
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_pbch_pkg::*;
#(
    parameter string STORE_MACRO = "fakeram_32x46"
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scrub_busy,

    // Search unit
    input  logic                                          i_job_valid,
    input  fth_pbch_job_t                                 i_job,
    output logic                                          o_idle,
    output logic            [STORE_SLOTS-1:0]             o_slot_valid,
    output logic                                          o_scramble_valid,
    output logic            [    OFFSETS-1:0][MASK_W-1:0] o_scramble,
    output logic                                          o_burst_valid,
    output fth_burst_code_e                               o_burst_code,
    output logic                                          o_hyp_valid,
    output logic            [      HYP_W-1:0]             o_hyp_index,
    output logic                                          o_hyp_corr,
    output logic                                          o_fail_valid,
    output logic            [      HYP_W-1:0]             o_fail_index,
    input  logic                                          i_stop_valid,
    output logic                                          o_done_valid,

    // LLR unit
    input  logic            i_store_wr_valid,
    input  fth_store_wr_t   i_store_wr,
    input  logic            i_burst_valid,
    input  fth_burst_code_e i_burst_code,
    output logic            o_bank_wr_valid,
    output fth_bank_wr_t    o_bank_wr,

    // Counters and error log
    output logic          [CNT_INC_W-1:0] o_ecc_corr_inc,
    output logic          [CNT_INC_W-1:0] o_ecc_uncorr_inc,
    output logic                          o_log_valid,
    input  logic                          i_log_ready,
    output fth_log_word_t                 o_log_word
);

  // Job state
  logic                                           active_r;
  logic            [      SLOT_W-1:0]             batch_slot_r;
  logic            [      BANK_W-1:0]             bank_r;
  logic            [ BATCH_SEQ_W-1:0]             seq_r;
  logic                                           new_burst_r;
  logic            [STORE_SLOT_W-1:0]             new_slot_r;
  logic            [   PBCH_HYPS-1:0]             hyp_mask_r;
  logic            [ STORE_SLOTS-1:0]             use_r;
  logic            [ STORE_SLOTS-1:0][DIST_W-1:0] dist_r;
  logic                                           stopped_r;
  logic                                           masks_sent_r;
  logic                                           burst_owed_r;
  logic                                           burst_stored_r;
  logic                                           burst_failed_r;
  logic                                           started_r;
  logic                                           job_start;
  logic                                           stop;
  logic                                           burst_take;
  logic                                           burst_stored;
  logic                                           combine_start;
  logic                                           combine_over;
  logic                                           done;
  logic            [ STORE_SLOTS-1:0]             slot_valid_r;
  logic            [ STORE_SLOTS-1:0]             slot_valid_nxt;
  logic                                           burst_valid_r;
  fth_burst_code_e                                burst_code_r;

  // Masks
  logic                                           scramble_valid;
  logic            [     OFFSETS-1:0][MASK_W-1:0] masks;

  // Store and combiner
  logic            [ STORE_SLOTS-1:0]             rd_valid;
  logic            [STORE_WORD_W-1:0]             rd_word;
  fth_llr_beat_t   [ STORE_SLOTS-1:0]             rd_data;
  logic            [ STORE_SLOTS-1:0]             rd_done;
  logic            [ STORE_SLOTS-1:0]             err_corr;
  logic            [ STORE_SLOTS-1:0]             err_uncorr;
  logic                                           err_valid;
  logic            [ STORE_SLOTS-1:0]             err_slots;
  logic            [       HYP_W-1:0]             err_hyp;
  logic                                           combine_busy;

  // Error log
  logic            [ STORE_SLOTS-1:0]             log_pending_r;
  logic            [       HYP_W-1:0]             log_hyp_r;
  logic            [STORE_SLOT_W-1:0]             log_slot;
  logic                                           log_valid_r;
  fth_log_word_t                                  log_word_r;

  // JOB
  // A stop counts from the cycle of the start to the one before the done,
  // and it stops a job that has not begun combining for good.
  assign job_start = i_job_valid && !active_r;
  assign stop = i_stop_valid && (job_start || (active_r && !done));
  assign burst_take = i_burst_valid && active_r && burst_owed_r;
  assign burst_stored = burst_take && i_burst_code == BURST_STORED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      stopped_r      <= 1'b0;
      masks_sent_r   <= 1'b0;
      burst_owed_r   <= 1'b0;
      burst_stored_r <= 1'b0;
      burst_failed_r <= 1'b0;
      started_r      <= 1'b0;
    end else if (job_start) begin
      active_r       <= 1'b1;
      stopped_r      <= stop;
      masks_sent_r   <= 1'b0;
      burst_owed_r   <= i_job.new_burst;
      burst_stored_r <= 1'b0;
      burst_failed_r <= 1'b0;
      started_r      <= 1'b0;
    end else if (active_r) begin
      if (done) active_r <= 1'b0;
      if (stop) stopped_r <= 1'b1;
      if (scramble_valid) masks_sent_r <= 1'b1;
      if (burst_take) begin
        burst_owed_r   <= 1'b0;
        burst_stored_r <= burst_stored;
        burst_failed_r <= !burst_stored;
      end
      if (combine_start) started_r <= 1'b1;
    end
  end

  // The combined set and its distances are fixed for the job. The new burst
  // is the reference at distance 0.
  always_ff @(posedge i_clk) begin
    if (job_start) begin
      batch_slot_r <= i_job.slot;
      bank_r       <= i_job.bank;
      seq_r        <= i_job.seq;
      new_burst_r  <= i_job.new_burst;
      new_slot_r   <= i_job.new_slot;
      hyp_mask_r   <= i_job.hyp_mask;
      for (int s = 0; s < STORE_SLOTS; s++) begin
        if (i_job.new_burst && i_job.new_slot == STORE_SLOT_W'(s)) begin
          use_r[s]  <= 1'b1;
          dist_r[s] <= '0;
        end else begin
          use_r[s]  <= i_job.old_mask[s];
          dist_r[s] <= i_job.distance[s];
        end
      end
    end
  end

  // Combining starts once the masks are out and the burst, if any, is
  // stored, so the first read comes in the cycle after the burst outcome.
  assign combine_start = active_r && !started_r && !stopped_r && !stop &&
      (masks_sent_r || scramble_valid) && (!new_burst_r || burst_stored_r || burst_stored);

  // Done once nothing of the job is left in flight or owed. A failing read
  // is still in the combiner when it is found, so its log entries are
  // pending before the combiner goes idle.
  assign combine_over = started_r ? !combine_busy : stopped_r || burst_failed_r;
  assign done = active_r && masks_sent_r && !burst_owed_r && !burst_valid_r && combine_over &&
      log_pending_r == '0 && !log_valid_r;

  assign o_idle = !active_r && i_rst_n;
  assign o_done_valid = done;

  // BURST OUTCOME
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) burst_valid_r <= 1'b0;
    else burst_valid_r <= burst_take;
  end

  always_ff @(posedge i_clk) begin
    if (burst_take) burst_code_r <= i_burst_code;
  end

  assign o_burst_valid = burst_valid_r;
  assign o_burst_code  = burst_code_r;

  // VALID BITS
  // The new slot clears at the start and is set by a clean burst. A slot
  // that fails a combiner read clears in the cycle after the read.
  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (job_start && i_job.new_burst) slot_valid_nxt[i_job.new_slot] = 1'b0;
    if (burst_stored) slot_valid_nxt[new_slot_r] = 1'b1;
    slot_valid_nxt = slot_valid_nxt & ~err_slots;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_valid_r <= '0;
    else slot_valid_r <= slot_valid_nxt;
  end

  assign o_slot_valid = slot_valid_r;

  // SCRAMBLING MASKS
  fth_pbch_scramble u_scramble (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (job_start),
      .i_cell_id(i_job.cell_id),
      .i_lmax   (i_job.lmax),
      .o_valid  (scramble_valid),
      .o_masks  (masks)
  );

  assign o_scramble_valid = scramble_valid;
  assign o_scramble       = masks;

  // BURST STORE
  fth_pbch_store #(
      .MACRO(STORE_MACRO)
  ) u_store (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wr_valid  (i_store_wr_valid),
      .i_wr        (i_store_wr),
      .i_rd_valid  (rd_valid),
      .i_rd_word   (rd_word),
      .o_rd_data   (rd_data),
      .o_rd_valid  (rd_done),
      .o_err_corr  (err_corr),
      .o_err_uncorr(err_uncorr)
  );

  // COMBINER
  fth_pbch_combine u_combine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (combine_start),
      .i_stop         (stop),
      .i_bank         (bank_r),
      .i_hyp_mask     (hyp_mask_r),
      .i_slots        (use_r),
      .i_dist         (dist_r),
      .i_masks        (masks),
      .o_rd_valid     (rd_valid),
      .o_rd_word      (rd_word),
      .i_rd_data      (rd_data),
      .i_err_corr     (err_corr),
      .i_err_uncorr   (err_uncorr),
      .o_bank_wr_valid(o_bank_wr_valid),
      .o_bank_wr      (o_bank_wr),
      .o_hyp_valid    (o_hyp_valid),
      .o_hyp_index    (o_hyp_index),
      .o_hyp_corr     (o_hyp_corr),
      .o_fail_valid   (o_fail_valid),
      .o_fail_index   (o_fail_index),
      .o_err_valid    (err_valid),
      .o_err_slots    (err_slots),
      .o_err_hyp      (err_hyp),
      .o_corr_inc     (o_ecc_corr_inc),
      .o_uncorr_inc   (o_ecc_uncorr_inc),
      .o_busy         (combine_busy)
  );

  // ERROR LOG
  // One LOG_STORE entry per failing slot, in slot order.
  always_comb begin
    log_slot = '0;
    for (int s = STORE_SLOTS - 1; s >= 0; s--) begin
      if (log_pending_r[s]) log_slot = STORE_SLOT_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_pending_r <= '0;
      log_valid_r   <= 1'b0;
    end else begin
      if (!log_valid_r || i_log_ready) begin
        log_valid_r <= log_pending_r != '0;
        if (log_pending_r != '0) log_pending_r[log_slot] <= 1'b0;
      end
      if (err_valid) log_pending_r <= err_slots;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_valid) log_hyp_r <= err_hyp;
    if ((!log_valid_r || i_log_ready) && log_pending_r != '0) begin
      log_word_r        <= '0;
      log_word_r.kind   <= LOG_STORE;
      log_word_r.engine <= ENGINE_W'(log_slot);
      log_word_r.hyp    <= log_hyp_r;
      log_word_r.slot   <= batch_slot_r;
      log_word_r.seq    <= seq_r;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_word  = log_word_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Events of the current job, for the checks only
  logic             scramble_seen_r;
  logic             fail_seen_r;
  logic [HYP_W-1:0] hyp_next_r;
  logic [  HYP_W:0] hyp_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_start) begin
      scramble_seen_r <= 1'b0;
      fail_seen_r     <= 1'b0;
      hyp_next_r      <= '0;
    end else begin
      if (o_scramble_valid) scramble_seen_r <= 1'b1;
      if (o_fail_valid) fail_seen_r <= 1'b1;
      if (o_hyp_valid) hyp_next_r <= hyp_next_r + 1'b1;
    end
  end

  assign hyp_count = (HYP_W + 1)'($countones(hyp_mask_r));

  a_job_idle :
  assert property (i_job_valid |-> o_idle && !i_scrub_busy)
  else $error("fth_pbch: job start while busy or scrubbing");

  a_job_old_valid :
  assert property (i_job_valid |-> (i_job.old_mask & ~slot_valid_r) == '0)
  else $error("fth_pbch: job names an older slot that is not valid");

  a_job_legal :
  assert property (i_job_valid |-> i_job.hyp_mask != '0 && (i_job.new_burst || i_job.old_mask != '0)
    && !(i_job.new_burst && i_job.old_mask[i_job.new_slot]))
  else $error("fth_pbch: illegal job started");

  a_store_write_burst :
  assert property (i_store_wr_valid |-> active_r && burst_owed_r && i_store_wr.slot == new_slot_r)
  else $error("fth_pbch: store write outside the burst of the active job");

  a_burst_owed :
  assert property (i_burst_valid |-> active_r && burst_owed_r)
  else $error("fth_pbch: burst outcome that no job is owed");

  a_bank_word_range :
  assert property (o_bank_wr_valid |-> active_r && o_bank_wr.bank == bank_r &&
    (HYP_W + 1)'(o_bank_wr.word[PBCH_BANK_ADDR_W-1:STORE_WORD_W]) < hyp_count)
  else $error("fth_pbch: bank write outside the candidates of the job");

  a_no_bank_write_at_done :
  assert property (o_done_valid |-> !o_bank_wr_valid ##1 !o_bank_wr_valid)
  else $error("fth_pbch: bank write at or after the done");

  a_scramble_once :
  assert property (o_scramble_valid |-> active_r && !scramble_seen_r)
  else $error("fth_pbch: scrambling masks sent twice or outside a job");

  a_scramble_first :
  assert property (o_hyp_valid |-> scramble_seen_r)
  else $error("fth_pbch: hypothesis event before the masks");

  a_hyp_order :
  assert property (o_hyp_valid |-> o_hyp_index == hyp_next_r && (HYP_W + 1)'(o_hyp_index) < hyp_count)
  else $error("fth_pbch: hypothesis event %0d out of order", o_hyp_index);

  a_hyp_quiet :
  assert property (o_hyp_valid |-> !stopped_r && !fail_seen_r && !o_fail_valid)
  else $error("fth_pbch: hypothesis event after a stop or a store failure");

  a_fail_once :
  assert property (o_fail_valid |-> !fail_seen_r && !stopped_r)
  else $error("fth_pbch: second failure event or failure after a stop");

  a_done_once :
  assert property (o_done_valid |-> active_r ##1 o_idle)
  else $error("fth_pbch: done outside a job");

  a_done_complete :
  assert property (o_done_valid |-> scramble_seen_r && !burst_owed_r &&
    (stopped_r || fail_seen_r || burst_failed_r || hyp_next_r == HYP_W'(hyp_count)))
  else $error("fth_pbch: done with work of the job owed");

  a_log_held :
  assert property (o_log_valid && !i_log_ready |=> o_log_valid && $stable(o_log_word))
  else $error("fth_pbch: log entry withdrawn or changed while stalled");

  a_error_in_flight :
  assert property (err_valid |-> combine_busy)
  else $error("fth_pbch: store failure found with the combiner idle");

  a_log_done :
  assert property (err_valid |-> log_pending_r == '0 && !log_valid_r)
  else $error("fth_pbch: second store failure before the log drained");

  a_read_valid_slot :
  assert property (rd_valid != '0 |-> (rd_valid & ~slot_valid_r) == '0)
  else $error("fth_pbch: combiner reads a slot that is not valid");

  // A reset of one edge cancels the read asked for in its own cycle.
  a_read_latency :
  assert property (rd_done == $past(i_rst_n ? rd_valid : '0))
  else $error("fth_pbch: store read latency is not one cycle");
`endif

endmodule
