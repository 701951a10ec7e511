module fth_srch_job_check
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 2,
    parameter int unsigned TAG_W = 3  // entries for open batches
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_sjob_take,
    input fth_srch_job_t  i_sjob,
    input logic           i_scand_take,
    input fth_cand_beat_t i_scand,

    input logic                   i_accept,      // a legal batch takes a slot
    input logic [BATCH_SEQ_W-1:0] i_accept_seq,
    input logic [     SLOT_W-1:0] i_accept_slot,

    input logic                           i_batch_take,
    input fth_llr_batch_t                 i_batch,
    input logic           [NUM_BANKS-1:0] i_bank_bound,

    input logic         i_req_take,
    input fth_wr_req_t  i_req,
    input logic         i_data_take,
    input logic         i_done_valid,
    input fth_job_ref_t i_done_job,

    input logic          [NUM_ENGINES-1:0]                             i_disp_valid,
    input logic          [NUM_ENGINES-1:0]                             i_disp_ready,
    input fth_dispatch_t                                               i_disp,
    input logic          [NUM_ENGINES-1:0]                             i_requeue_take,
    input logic          [NUM_ENGINES-1:0]                             i_res_take,
    input logic          [NUM_ENGINES-1:0]                             i_res_frame,
    input logic          [NUM_ENGINES-1:0][NUM_FRAMES-1:0]             i_frame_busy,
    input logic          [NUM_ENGINES-1:0][NUM_FRAMES-1:0][ HYP_W-1:0] i_frame_hyp,
    input logic          [NUM_ENGINES-1:0][NUM_FRAMES-1:0][SLOT_W-1:0] i_frame_slot,

    // Hypothesis state of the slots
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_pend,      // neither dispatched nor dropped
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_dropped,   // dropped, record not yet taken
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_drop_hit,  // abort, LLR error or skip this cycle
    input logic [NUM_SLOTS-1:0][MAX_HYPS-1:0] i_take,      // taken by an engine this cycle

    // Result registers of the record sequence
    input logic [NUM_ENGINES-1:0]             i_held,
    input logic [NUM_ENGINES-1:0][SLOT_W-1:0] i_held_slot,
    input logic [NUM_ENGINES-1:0][ HYP_W-1:0] i_held_hyp,

    input logic        i_stat_take,
    input fth_status_t i_stat
);

  localparam int unsigned TAGS = 2 ** TAG_W;
  localparam int unsigned HYPS_W = TABLE_HYP_W;
  localparam int unsigned WRITES_W = 3;
  localparam int unsigned HYP_SEL_W = $clog2(MAX_HYPS);

  // BATCHES BY TAG
  logic [TAGS-1:0] open_r;  // header taken, no status yet
  logic [TAGS-1:0][BATCH_SEQ_W-1:0] seq_r;
  logic [TAGS-1:0] axi_r;  // descriptor or table read failed
  logic [TAGS-1:0] mem_r;  // table beat with a memory error
  logic [TAGS-1:0] accepted_r;  // took a slot
  logic [TAGS-1:0] bound_r;  // outcome bound to a bank
  logic [TAGS-1:0] summary_r;  // summary write requested
  logic [TAGS-1:0] requeued_r;  // some hypothesis came back from an engine
  logic [TAGS-1:0][HYPS_W-1:0] hyps_r;  // hypotheses of the table
  logic [TAGS-1:0][MAX_HYPS-1:0] recorded_r;
  logic [TAGS-1:0][WRITES_W-1:0] writes_r;  // result writes without a done
  logic [TAGS-1:0][CAND_COUNT_W-1:0] cands_r;
  logic [TAG_W-1:0] cur_r;  // batch of the table beats
  logic [RD_BEAT_W-1:0] beat_r;
  logic [NUM_SLOTS-1:0][TAG_W-1:0] slot_tag_r;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0][TAG_W-1:0] frame_tag_r;
  logic [WR_LEN_W:0] beats_left_r;
  logic [NUM_ENGINES-1:0][TAG_W-1:0] out_tag_r;  // last result taken from each engine
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] out_slot_r;
  logic [NUM_ENGINES-1:0][HYP_W-1:0] out_hyp_r;

  // EVENTS
  logic [TAG_W-1:0] job_tag;
  logic [TAG_W-1:0] accept_tag;
  logic [TAG_W-1:0] bind_tag;
  logic [TAG_W-1:0] req_tag;
  logic [TAG_W-1:0] done_tag;
  logic [TAG_W-1:0] disp_tag;
  logic [TAG_W-1:0] stat_tag;
  logic [HYP_W-1:0] req_hyp;
  logic record_take;
  logic summary_take;
  logic disp_take;
  logic [HYPS_W-1:0] beat_hyps;

  // An open batch is found by its sequence number, and a new header takes
  // the lowest free entry.
  function automatic logic [TAG_W-1:0] find(input logic [BATCH_SEQ_W-1:0] seq);
    logic [TAG_W-1:0] tag;
    tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (open_r[t] && seq_r[t] == seq) tag = TAG_W'(t);
    end
    return tag;
  endfunction

  always_comb begin
    job_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!open_r[t]) job_tag = TAG_W'(t);
    end
  end

  assign accept_tag   = find(i_accept_seq);
  assign bind_tag     = find(i_batch.seq);
  assign req_tag      = find(i_req.job.seq);
  assign done_tag     = find(i_done_job.seq);
  assign disp_tag     = slot_tag_r[i_disp.slot];
  assign stat_tag     = find(i_stat.seq_tag);
  assign req_hyp      = i_req.addr[10:5];
  assign record_take  = i_req_take & ~i_req.addr[11];
  assign summary_take = i_req_take & i_req.addr[11];
  assign disp_take    = |(i_disp_valid & i_disp_ready);

  always_comb begin
    beat_hyps = '0;
    for (int k = 0; k < CANDS_PER_BEAT; k++) begin
      if (CAND_COUNT_W'({beat_r[2:0], 3'(k)}) < cands_r[cur_r]) begin
        beat_hyps = beat_hyps + HYPS_W'($countones(i_scand.entry[k][13:10]));
      end
    end
  end

  // Hypothesis h of batch t is in a frame of an engine
  function automatic logic in_engine(input logic [TAG_W-1:0] tag, input logic [HYP_W-1:0] hyp);
    logic found;
    found = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (i_frame_busy[e][f] && frame_tag_r[e][f] == tag && i_frame_hyp[e][f] == hyp)
          found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic batch_in_engine(input logic [TAG_W-1:0] tag);
    logic found;
    found = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (i_frame_busy[e][f] && frame_tag_r[e][f] == tag) found = 1'b1;
      end
    end
    return found;
  endfunction

  // A held result is out of its engine but not yet recorded. It is the last
  // result taken from that engine, because the register refuses another.
  function automatic logic held(input logic [TAG_W-1:0] tag, input logic [HYP_W-1:0] hyp);
    logic found;
    found = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_held[e] && out_tag_r[e] == tag && out_hyp_r[e] == hyp) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic batch_held(input logic [TAG_W-1:0] tag);
    logic found;
    found = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_held[e] && out_tag_r[e] == tag) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic hyp_bit(input logic [MAX_HYPS-1:0] mask, input logic [HYP_W-1:0] hyp);
    return (HYPS_W'(hyp) < HYPS_W'(MAX_HYPS)) && mask[hyp[HYP_SEL_W-1:0]];
  endfunction

  function automatic logic [MAX_HYPS-1:0] all_hyps(input logic [HYPS_W-1:0] count);
    logic [MAX_HYPS-1:0] mask;
    for (int h = 0; h < MAX_HYPS; h++) mask[h] = HYPS_W'(h) < count;
    return mask;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      beats_left_r <= '0;
    end else begin
      if (i_stat_take) open_r[stat_tag] <= 1'b0;
      if (i_sjob_take) open_r[job_tag] <= 1'b1;
      if (i_req_take) beats_left_r <= (WR_LEN_W + 1)'(i_req.len) + (WR_LEN_W + 1)'(1);
      else if (i_data_take) beats_left_r <= beats_left_r - (WR_LEN_W + 1)'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sjob_take) begin
      seq_r[job_tag]      <= i_sjob.seq;
      axi_r[job_tag]      <= i_sjob.axi_err;
      mem_r[job_tag]      <= 1'b0;
      accepted_r[job_tag] <= 1'b0;
      bound_r[job_tag]    <= 1'b0;
      summary_r[job_tag]  <= 1'b0;
      requeued_r[job_tag] <= 1'b0;
      hyps_r[job_tag]     <= '0;
      recorded_r[job_tag] <= '0;
      cands_r[job_tag]    <= i_sjob.desc.cand_count;
      cur_r               <= job_tag;
      beat_r              <= '0;
    end
    if (i_scand_take) begin
      mem_r[cur_r]  <= mem_r[cur_r] | i_scand.mem_err;
      hyps_r[cur_r] <= hyps_r[cur_r] + beat_hyps;
      beat_r        <= beat_r + RD_BEAT_W'(1);
    end
    if (i_accept) begin
      accepted_r[accept_tag]    <= 1'b1;
      slot_tag_r[i_accept_slot] <= accept_tag;
    end
    if (i_batch_take && i_batch.bound) bound_r[bind_tag] <= 1'b1;
    if (record_take) recorded_r[req_tag][req_hyp] <= 1'b1;
    if (summary_take) summary_r[req_tag] <= 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (i_sjob_take && job_tag == TAG_W'(t)) writes_r[t] <= '0;
      else begin
        writes_r[t] <= writes_r[t] + WRITES_W'(i_req_take && req_tag == TAG_W'(t)) -
            WRITES_W'(i_done_valid && done_tag == TAG_W'(t));
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_requeue_take[e]) requeued_r[frame_tag_r[e][i_res_frame[e]]] <= 1'b1;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_disp_valid[e] && i_disp_ready[e]) begin
        if (!i_frame_busy[e][0]) frame_tag_r[e][0] <= disp_tag;
        else frame_tag_r[e][1] <= disp_tag;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_res_take[e]) begin
        out_tag_r[e]  <= frame_tag_r[e][i_res_frame[e]];
        out_slot_r[e] <= i_frame_slot[e][i_res_frame[e]];
        out_hyp_r[e]  <= i_frame_hyp[e][i_res_frame[e]];
      end
    end
  end

  // CHECKS
  logic tag_free;
  logic accept_ok;
  logic bind_ok;
  logic record_once;
  logic record_idle;
  logic record_form;
  logic summary_once;
  logic disp_ok;
  logic result_ok;
  logic stat_open;
  logic stat_failed_ok;
  logic stat_done_ok;
  logic stat_written;
  logic stat_idle;
  logic write_order;
  logic done_owed;
  logic take_kept;
  logic frame_kept;
  logic disp_pending;
  logic stat_slot;  // status of a batch that took a slot
  logic held_match;

  assign tag_free = !i_sjob_take || !open_r[job_tag];
  // Each lookup must name an open batch with that sequence number.
  assign accept_ok = !i_accept ||
      (open_r[accept_tag] && seq_r[accept_tag] == i_accept_seq && !axi_r[accept_tag] && !mem_r[accept_tag] && !accepted_r[accept_tag] &&
       hyps_r[accept_tag] != '0 && hyps_r[accept_tag] <= HYPS_W'(MAX_HYPS));
  assign bind_ok = !(i_batch_take && i_batch.bound) ||
      (open_r[bind_tag] && seq_r[bind_tag] == i_batch.seq && accepted_r[bind_tag] && !bound_r[bind_tag] &&
       slot_tag_r[i_batch.slot] == bind_tag && !i_bank_bound[i_batch.bank] &&
       i_batch.bank == BANK_W'(i_batch.slot));

  assign record_once = !record_take ||
      (open_r[req_tag] && seq_r[req_tag] == i_req.job.seq && accepted_r[req_tag] &&
       !summary_r[req_tag] && HYPS_W'(req_hyp) < hyps_r[req_tag] && !recorded_r[req_tag][req_hyp[HYP_SEL_W-1:0]] &&
       i_req.job.hyp == req_hyp);
  assign record_idle = !record_take || (!in_engine(req_tag, req_hyp) && !held(req_tag, req_hyp));
  assign record_form = !record_take || (i_req.len == WR_LEN_W'(RECORD_BEATS - 1) &&
      i_req.addr[4:0] == '0);
  assign summary_once = !summary_take ||
      (open_r[req_tag] && seq_r[req_tag] == i_req.job.seq && accepted_r[req_tag] &&
       !summary_r[req_tag] && recorded_r[req_tag] == all_hyps(
      hyps_r[req_tag]
  ) && writes_r[req_tag] == '0 && !batch_in_engine(
      req_tag
  ));

  assign disp_ok = !disp_take ||
      (open_r[disp_tag] && bound_r[disp_tag] && !summary_r[disp_tag] &&
       HYPS_W'(i_disp.hyp) < hyps_r[disp_tag] && !recorded_r[disp_tag][i_disp.hyp[HYP_SEL_W-1:0]] &&
       !in_engine(
      disp_tag, i_disp.hyp
  ) && !held(
      disp_tag, i_disp.hyp
  ));

  always_comb begin
    result_ok = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (i_frame_busy[e][f] && !(open_r[frame_tag_r[e][f]] && accepted_r[frame_tag_r[e][f]] &&
            !recorded_r[frame_tag_r[e][f]][i_frame_hyp[e][f][HYP_SEL_W-1:0]]))
          result_ok = 1'b0;
      end
      if (i_held[e] && !(open_r[out_tag_r[e]] && accepted_r[out_tag_r[e]] &&
          !recorded_r[out_tag_r[e]][out_hyp_r[e][HYP_SEL_W-1:0]]))
        result_ok = 1'b0;
    end
  end

  assign stat_open = !i_stat_take ||
      (open_r[stat_tag] && seq_r[stat_tag] == i_stat.seq_tag && i_stat.ring_idx == i_stat.seq_tag[RING_IDX_W-1:0] &&
       i_stat.job_type == JOB_SEARCH);
  // A batch that failed before a slot makes no write, and its code names the
  // failure, a failed read first.
  assign stat_failed_ok = !i_stat_take || accepted_r[stat_tag] ||
      (recorded_r[stat_tag] == '0 && !summary_r[stat_tag] &&
       (axi_r[stat_tag] ? i_stat.code == JOB_AXI_ERROR :
        mem_r[stat_tag] ? i_stat.code == JOB_MEM_ERROR : i_stat.code == JOB_ILLEGAL));
  assign stat_done_ok = !i_stat_take || !accepted_r[stat_tag] || (recorded_r[stat_tag] == all_hyps(
      hyps_r[stat_tag]
  ) && summary_r[stat_tag] && i_stat.code != JOB_ILLEGAL && i_stat.code != JOB_MEM_ERROR);
  assign stat_written = !i_stat_take || writes_r[stat_tag] == '0;
  assign stat_idle = !i_stat_take || (!batch_in_engine(stat_tag) && !batch_held(stat_tag));
  assign stat_slot = i_stat_take && accepted_r[stat_tag];

  // A hypothesis leaves its slot's pending set by exactly one path, so a take
  // and a drop never meet in one cycle, no frame holds a dropped hypothesis
  // and a dispatch is offered only for a pending one.
  always_comb begin
    take_kept = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ((i_take[s] & i_drop_hit[s]) != '0) take_kept = 1'b0;
    end
  end

  always_comb begin
    frame_kept = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (i_frame_busy[e][f] && hyp_bit(i_dropped[i_frame_slot[e][f]], i_frame_hyp[e][f]))
          frame_kept = 1'b0;
      end
      if (i_held[e] && hyp_bit(i_dropped[out_slot_r[e]], out_hyp_r[e])) frame_kept = 1'b0;
    end
  end

  always_comb begin
    held_match = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_held[e] && (i_res_take[e] || i_held_slot[e] != out_slot_r[e] ||
                        i_held_hyp[e] != out_hyp_r[e]))
        held_match = 1'b0;
    end
  end

  assign disp_pending = !(|i_disp_valid) || (hyp_bit(
      i_pend[i_disp.slot], i_disp.hyp
  ) && !hyp_bit(
      i_dropped[i_disp.slot], i_disp.hyp
  ));
  assign write_order = (!i_req_take || beats_left_r == '0) && (!i_data_take || beats_left_r != '0);
  assign done_owed = !i_done_valid ||
      (open_r[done_tag] && seq_r[done_tag] == i_done_job.seq && writes_r[done_tag] != '0);

`ifdef FORMAL
  // ONE-EXPRESSION FORM
`ifdef FTH_SRCH_INTAKE
  a_tag_free :
  assert property (@(posedge i_clk) !i_rst_n || tag_free);
  a_accept_ok :
  assert property (@(posedge i_clk) !i_rst_n || accept_ok);
  a_bind_ok :
  assert property (@(posedge i_clk) !i_rst_n || bind_ok);
  a_write_order :
  assert property (@(posedge i_clk) !i_rst_n || write_order);
  a_done_owed :
  assert property (@(posedge i_clk) !i_rst_n || done_owed);
  a_status_open :
  assert property (@(posedge i_clk) !i_rst_n || stat_open);
  a_status_failed :
  assert property (@(posedge i_clk) !i_rst_n || stat_failed_ok);
`endif
`ifdef FTH_SRCH_RECORD
  a_record_once :
  assert property (@(posedge i_clk) !i_rst_n || record_once);
  a_record_form :
  assert property (@(posedge i_clk) !i_rst_n || record_form);
`endif
`ifdef FTH_SRCH_COMPLETE
  a_summary_once :
  assert property (@(posedge i_clk) !i_rst_n || summary_once);
  a_status_complete :
  assert property (@(posedge i_clk) !i_rst_n || stat_done_ok);
  a_status_written :
  assert property (@(posedge i_clk) !i_rst_n || stat_written);
`endif
`ifdef FTH_SRCH_ENGINE
  a_dispatch_open :
  assert property (@(posedge i_clk) !i_rst_n || disp_ok);
  a_frame_open :
  assert property (@(posedge i_clk) !i_rst_n || result_ok);
  a_record_idle :
  assert property (@(posedge i_clk) !i_rst_n || record_idle);
  a_status_idle :
  assert property (@(posedge i_clk) !i_rst_n || stat_idle);
  a_take_kept :
  assert property (@(posedge i_clk) !i_rst_n || take_kept);
  a_frame_kept :
  assert property (@(posedge i_clk) !i_rst_n || frame_kept);
  a_dispatch_pending :
  assert property (@(posedge i_clk) !i_rst_n || disp_pending);
  a_held_match :
  assert property (@(posedge i_clk) !i_rst_n || held_match);
`endif
`ifndef FTH_SRCH_ENGINE
`ifdef FTH_SRCH_TAKE
  a_take_kept :
  assert property (@(posedge i_clk) !i_rst_n || take_kept);
`endif
`endif
`ifdef FTH_SRCH_COVER
  c_failed_status :
  cover property (@(posedge i_clk) i_rst_n && i_stat_take && !accepted_r[stat_tag]);
  c_accept :
  cover property (@(posedge i_clk) i_rst_n && i_accept);
  c_record :
  cover property (@(posedge i_clk) i_rst_n && record_take);
  c_dispatch :
  cover property (@(posedge i_clk) i_rst_n && disp_take);
  c_two_accepted :
  cover property (@(posedge i_clk) i_rst_n && i_accept && (open_r & accepted_r) != '0);
  c_held :
  cover property (@(posedge i_clk) i_rst_n && i_held != '0);
`endif
`ifdef FTH_SRCH_COVER_BATCH
  c_batch_done :
  cover property (@(posedge i_clk) i_rst_n && stat_slot && i_stat.code inside {JOB_OK, JOB_HYP_ERRORS});
  c_host_abort :
  cover property (@(posedge i_clk) i_rst_n && stat_slot && i_stat.code == JOB_ABORTED);
  c_deadline :
  cover property (@(posedge i_clk) i_rst_n && stat_slot && i_stat.code == JOB_DEADLINE);
  c_requeue_done :
  cover property (@(posedge i_clk) i_rst_n && stat_slot && requeued_r[stat_tag] &&
                  i_stat.code inside {JOB_OK, JOB_HYP_ERRORS});
`endif

`else
  // CONCURRENT FORM
  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sjob_take |-> !open_r[job_tag])
  else $error("fth_srch_job_check: more than %0d batches open", TAGS);

  a_accept_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> accept_ok)
  else $error("fth_srch_job_check: batch %0d took a slot without a legal table", i_accept_seq);

  a_bind_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_batch_take && i_batch.bound |-> bind_ok)
  else
    $error(
        "fth_srch_job_check: batch %0d bound to bank %0d out of turn", i_batch.seq, i_batch.bank
    );

  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_order)
  else $error("fth_srch_job_check: write request and data beats out of step");

  a_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> done_owed);

  a_status_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_take |-> stat_open)
  else $error("fth_srch_job_check: status of batch %0d, which owes none", i_stat.seq_tag);

  a_status_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stat_take && !accepted_r[stat_tag] |-> stat_failed_ok)
  else
    $error(
        "fth_srch_job_check: failed batch %0d with code %0d or writes", i_stat.seq_tag, i_stat.code
    );

  a_status_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_take |-> writes_r[stat_tag] == '0)
  else $error("fth_srch_job_check: status of batch %0d before its write responses", i_stat.seq_tag);

  a_record_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_take |-> record_once)
  else
    $error(
        "fth_srch_job_check: record of hypothesis %0d of batch %0d not owed", req_hyp, i_req.job.seq
    );

  a_record_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_take |-> record_form);

  a_summary_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) summary_take |-> summary_once)
  else $error("fth_srch_job_check: summary of batch %0d before its records", i_req.job.seq);

  a_status_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stat_take && accepted_r[stat_tag] |-> stat_done_ok)
  else
    $error(
        "fth_srch_job_check: status of batch %0d with records %b of %0d",
        i_stat.seq_tag,
        recorded_r[stat_tag],
        hyps_r[stat_tag]
    );

  a_dispatch_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_take |-> disp_ok)
  else
    $error(
        "fth_srch_job_check: dispatch of hypothesis %0d of slot %0d not owed",
        i_disp.hyp,
        i_disp.slot
    );

  a_frame_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_ok)
  else $error("fth_srch_job_check: a frame or a result register holds a resolved hypothesis");

  a_record_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_take |-> record_idle)
  else
    $error(
        "fth_srch_job_check: record of hypothesis %0d while an engine or a result register holds it",
        req_hyp
    );

  a_status_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_take |-> stat_idle)
  else
    $error(
        "fth_srch_job_check: status of batch %0d with a hypothesis in an engine or a result register",
        i_stat.seq_tag
    );

  a_take_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_take |-> take_kept)
  else $error("fth_srch_job_check: hypothesis dropped in the cycle an engine takes it");

  a_frame_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_frame_busy |-> frame_kept)
  else
    $error(
        "fth_srch_job_check: a frame or a result register holds a hypothesis that waits for a drop record"
    );

  a_dispatch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_disp_valid |-> disp_pending)
  else
    $error(
        "fth_srch_job_check: dispatch of hypothesis %0d of slot %0d, which no longer pends",
        i_disp.hyp,
        i_disp.slot
    );

  a_held_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_match)
  else $error("fth_srch_job_check: a result register holds other than the result last taken");
`endif

endmodule
