// Result records: engine results and dropped hypotheses, one record at a time.
module fth_srch_rec
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Engine results
    input  logic        [NUM_ENGINES-1:0] i_res_valid,
    output logic        [NUM_ENGINES-1:0] o_res_ready,
    input  fth_result_t [NUM_ENGINES-1:0] i_res,

    // Dropped hypotheses of the slots
    input  logic          [NUM_SLOTS-1:0]            i_drop_valid,
    input  logic          [NUM_SLOTS-1:0][HYP_W-1:0] i_drop_hyp,
    input  fth_hyp_code_e [NUM_SLOTS-1:0]            i_drop_code,
    output logic          [NUM_SLOTS-1:0]            o_drop_take,
    input  logic          [   SLOT_W-1:0]            i_older,

    // Lookups
    output logic          [    HYP_W-1:0] o_look_hyp,
    input  fth_hyp_info_t [NUM_SLOTS-1:0] i_look,
    input  fth_batch_t    [NUM_SLOTS-1:0] i_batch,

    // Write port
    output logic                         o_req_valid,
    input  logic                         i_req_ready,
    output fth_wr_req_t                  o_req,
    output logic                         o_data_valid,
    input  logic                         i_data_ready,
    output logic        [AXI_DATA_W-1:0] o_data,
    output logic                         o_data_last,

    // Slot updates, made when the record's write request is taken
    output logic                         o_resolve_valid,
    output logic            [SLOT_W-1:0] o_resolve_slot,
    output logic            [ HYP_W-1:0] o_resolve_hyp,
    output fth_hyp_code_e                o_resolve_code,
    output logic                         o_requeue_valid,
    output logic            [SLOT_W-1:0] o_requeue_slot,
    output logic            [ HYP_W-1:0] o_requeue_hyp,
    output logic                         o_skip_valid,
    output logic            [SLOT_W-1:0] o_skip_slot,
    output logic            [CAND_W-1:0] o_skip_cand,
    output logic                         o_ins_valid,
    output logic            [SLOT_W-1:0] o_ins_slot,
    output fth_rank_entry_t              o_ins,

    output logic          o_log_valid,
    output fth_log_word_t o_log_word,
    input  logic          i_log_take
);

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_LOOK,
    REC_DIL,
    REC_WRITE
  } state_e;

  localparam int unsigned PICK_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;

  state_e                          state_r;
  logic          [   ENGINE_W-1:0] rr_r;
  logic          [     SLOT_W-1:0] slot_r;
  logic          [      HYP_W-1:0] hyp_r;
  fth_hyp_code_e                   code_r;
  logic          [ RNTI_IDX_W-1:0] rnti_r;
  logic          [       PM_W-1:0] metric_r;
  logic          [  DCI_K_MAX-1:0] bits_r;
  logic                            corr_r;
  logic          [   ENGINE_W-1:0] engine_r;
  logic          [     CAND_W-1:0] cand_r;
  logic          [     SIZE_W-1:0] size_r;
  logic          [       AL_W-1:0] al_r;
  logic          [        A_W-1:0] a_r;
  logic          [ AXI_ADDR_W-1:0] addr_r;
  logic          [BATCH_SEQ_W-1:0] seq_r;
  logic                            req_done_r;
  logic                            beat_r;
  logic                            log_valid_r;
  fth_log_word_t                   log_word_r;

  logic          [NUM_ENGINES-1:0] held_valid_r;  // result taken, record not started
  fth_result_t   [NUM_ENGINES-1:0] held_r;
  logic          [NUM_ENGINES-1:0] src_valid;
  fth_result_t   [NUM_ENGINES-1:0] src;
  logic          [NUM_ENGINES-1:0] res_take;
  logic          [NUM_ENGINES-1:0] src_take;
  logic                            res_any;
  logic          [   ENGINE_W-1:0] res_pick;
  logic                            res_requeue;
  logic                            requeue_r;
  logic          [     SLOT_W-1:0] requeue_slot_r;
  logic          [      HYP_W-1:0] requeue_hyp_r;
  logic                            drop_any;
  logic          [     SLOT_W-1:0] drop_pick;
  fth_hyp_info_t                   info;
  fth_batch_t                      batch;
  logic                            payload_ok;
  logic                            log_need;
  logic                            dil_start;
  logic                            dil_done;
  logic          [  DCI_A_MAX-1:0] dil_payload;
  logic          [DCI_CRC_LEN-1:0] dil_crc;
  logic          [  DCI_A_MAX-1:0] payload;
  logic          [ AXI_DATA_W-1:0] beat0;
  logic          [ AXI_DATA_W-1:0] beat1;
  logic                            req_take;
  logic                            unused_batch;

  // RESULT REGISTERS
  // Each engine's result is taken as soon as its register is free, so the
  // frame is freed while another record is written. A result that the
  // sequence takes in the same cycle is not stored.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_held
    assign o_res_ready[e] = i_rst_n & ~held_valid_r[e];
    assign res_take[e]    = i_res_valid[e] & o_res_ready[e];
    assign src_valid[e]   = held_valid_r[e] | i_res_valid[e];
    assign src[e]         = held_valid_r[e] ? held_r[e] : i_res[e];
    assign src_take[e]    = (state_r == REC_IDLE) & res_any & (res_pick == ENGINE_W'(e));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_valid_r <= '0;
    else held_valid_r <= (held_valid_r | res_take) & ~src_take;
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (res_take[e]) held_r[e] <= i_res[e];
    end
  end

  // SOURCE CHOICE
  // Engine results go first, round robin. Dropped hypotheses fill the other
  // record slots, the older batch first.
  always_comb begin
    res_any  = |src_valid;
    res_pick = rr_r;
    for (int step = NUM_ENGINES; step >= 1; step--) begin
      logic [ENGINE_W-1:0] e;
      e = ENGINE_W'(index_after(32'(rr_r), step, NUM_ENGINES));
      if (src_valid[e[PICK_W-1:0]]) res_pick = e;
    end
    drop_any  = |i_drop_valid;
    drop_pick = i_drop_valid[i_older] ? i_older : ~i_older;
  end

  // A requeued result makes no record. It is taken in one cycle and its
  // hypothesis goes back to its slot a cycle later.
  assign res_requeue = src[res_pick].requeue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) requeue_r <= 1'b0;
    else requeue_r <= (state_r == REC_IDLE) & res_any & res_requeue;
  end

  always_ff @(posedge i_clk) begin
    requeue_slot_r <= src[res_pick].slot;
    requeue_hyp_r  <= src[res_pick].hyp;
  end

  assign o_requeue_valid = requeue_r;
  assign o_requeue_slot  = requeue_slot_r;
  assign o_requeue_hyp   = requeue_hyp_r;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_drop_take
    assign o_drop_take[s] = (state_r == REC_IDLE) & ~res_any & drop_any & (drop_pick == SLOT_W'(s));
  end

  // LOOKUP
  assign unused_batch = ^{batch.ring_idx, batch.deadline, batch.cand_count, batch.hyp_count,
                         batch.rnti_mask, batch.rnti, info.prog};
  assign o_look_hyp = hyp_r;
  assign info = i_look[slot_r];
  assign batch = i_batch[slot_r];
  assign payload_ok = has_payload(code_r);
  assign log_need = is_logged_code(code_r);
  assign dil_start = (state_r == REC_LOOK) & payload_ok;

  fth_srch_dil u_dil (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (dil_start),
      .i_bits   (bits_r),
      .i_a      (batch.a[info.size]),
      .o_done   (dil_done),
      .o_payload(dil_payload),
      .o_crc    (dil_crc)
  );

  // SEQUENCE
  assign req_take = o_req_valid & i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= REC_IDLE;
      rr_r       <= '0;
      req_done_r <= 1'b0;
      beat_r     <= 1'b0;
    end else begin
      unique case (state_r)
        REC_IDLE: begin
          if (res_any) begin
            state_r <= res_requeue ? REC_IDLE : REC_LOOK;
            rr_r    <= res_pick;
          end else if (drop_any) begin
            state_r <= REC_LOOK;
          end
        end
        REC_LOOK: begin
          state_r    <= payload_ok ? REC_DIL : REC_WRITE;
          req_done_r <= 1'b0;
          beat_r     <= 1'b0;
        end
        REC_DIL: begin
          if (dil_done) state_r <= REC_WRITE;
        end
        REC_WRITE: begin
          if (req_take) req_done_r <= 1'b1;
          if (o_data_valid && i_data_ready) begin
            beat_r <= 1'b1;
            if (beat_r) state_r <= REC_IDLE;
          end
        end
        default: state_r <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == REC_IDLE) begin
      if (res_any) begin
        slot_r   <= src[res_pick].slot;
        hyp_r    <= src[res_pick].hyp;
        code_r   <= src[res_pick].code;
        rnti_r   <= src[res_pick].rnti_idx;
        metric_r <= src[res_pick].metric;
        bits_r   <= src[res_pick].bits;
        corr_r   <= src[res_pick].err_corr;
        engine_r <= res_pick;
      end else begin
        slot_r   <= drop_pick;
        hyp_r    <= i_drop_hyp[drop_pick];
        code_r   <= i_drop_code[drop_pick];
        rnti_r   <= '0;
        metric_r <= '0;
        bits_r   <= '0;
        corr_r   <= 1'b0;
        engine_r <= '0;
      end
    end
    if (state_r == REC_LOOK) begin
      cand_r <= info.cand;
      size_r <= info.size;
      al_r   <= info.al;
      a_r    <= batch.a[info.size];
      addr_r <= batch.result_addr + (AXI_ADDR_W'(hyp_r) << RECORD_LOG);
      seq_r  <= batch.seq;
    end
  end

  // RECORD
  assign payload = payload_ok ? dil_payload : '0;

  always_comb begin
    beat0         = '0;
    beat0[3:0]    = code_r;
    beat0[4]      = corr_r;
    beat0[13:8]   = hyp_r;
    beat0[19:14]  = cand_r;
    beat0[21:20]  = size_r;
    beat0[24:22]  = al_r;
    beat0[27:25]  = payload_ok ? rnti_r : '0;
    beat0[39:32]  = a_r;
    beat0[51:40]  = payload_ok ? metric_r : '0;
    beat0[127:64] = payload[63:0];
    beat1         = '0;
    beat1[75:0]   = payload[DCI_A_MAX-1:64];
  end

  // The log entry is loaded with the request, so a record waits while an
  // earlier entry is still offered.
  assign o_req_valid     = (state_r == REC_WRITE) & ~req_done_r & ~(log_need & log_valid_r);
  assign o_req.addr      = addr_r;
  assign o_req.len       = WR_LEN_W'(RECORD_BEATS - 1);
  assign o_req.job       = '{seq: seq_r, slot: slot_r, hyp: hyp_r};
  assign o_data_valid    = (state_r == REC_WRITE) & req_done_r;
  assign o_data          = beat_r ? beat1 : beat0;
  assign o_data_last     = beat_r;

  // SLOT UPDATES
  assign o_resolve_valid = req_take;
  assign o_resolve_slot  = slot_r;
  assign o_resolve_hyp   = hyp_r;
  assign o_resolve_code  = code_r;

  assign o_skip_valid    = (state_r == REC_LOOK) & (code_r == HYP_DETECTED) & batch.cand_et;
  assign o_skip_slot     = slot_r;
  assign o_skip_cand     = info.cand;

  assign o_ins_valid     = req_take & (code_r == HYP_DETECTED);
  assign o_ins_slot      = slot_r;
  assign o_ins           = '{metric: metric_r, hyp: hyp_r, rnti_idx: rnti_r, a: a_r, crc: dil_crc};

  // ERROR LOG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_valid_r <= 1'b0;
    else if (req_take && log_need) log_valid_r <= 1'b1;
    else if (i_log_take) log_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (req_take && log_need) begin
      log_word_r        <= '0;
      log_word_r.kind   <= (code_r == HYP_ENGINE_ERROR) ? LOG_WDOG : LOG_ECC;
      log_word_r.engine <= engine_r;
      log_word_r.hyp    <= hyp_r;
      log_word_r.slot   <= slot_r;
      log_word_r.seq    <= seq_r;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log_word  = log_word_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid && !i_data_ready |=> o_data_valid && $stable(
      o_data
  ));

  a_log_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_take |-> log_valid_r);

  a_result_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |src_take |-> src[res_pick].code <= HYP_PROG_ERROR);

  // A held result is taken before NUM_ENGINES other results, because the
  // pick is round robin and every engine holds at most one result.
  logic [NUM_ENGINES-1:0][ENGINE_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (!held_valid_r[e]) passed_r[e] <= '0;
        else if (|src_take && !src_take[e]) passed_r[e] <= passed_r[e] + (ENGINE_W + 1)'(1);
      end
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_held_checks
    a_held_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid_r[e] |-> !o_res_ready[e]);

    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_valid_r[e] && !src_take[e] |=> held_valid_r[e] && $stable(
        held_r[e]
    ));

    a_held_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_r[e] < (ENGINE_W + 1)'(NUM_ENGINES))
    else $error("fth_srch_rec: result of engine %0d passed by %0d others", e, passed_r[e]);
  end

  a_detection_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == REC_DIL |-> has_payload(
      code_r
  ));
`endif

endmodule
