// Instruction sequencer of one engine frame, from dispatch to result.
module fth_pe_seq
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter int unsigned FRAME = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch and flush
    input  logic          i_start,
    input  fth_dispatch_t i_disp,
    input  logic          i_flush,
    output logic          o_busy,
    output fth_dispatch_t o_disp,

    // Channel load
    output logic o_load_req,
    input  logic i_load_grant,
    input  logic i_load_active,  // beats of this frame still to come
    input  logic i_load_done,    // last beat arrived
    input  logic i_load_err,

    // Program
    output logic                         o_prog_req,
    input  logic                         i_prog_grant,
    output logic                         o_prog_start,
    output logic                         o_prog_stop,
    input  logic                         i_header_valid,
    input  logic       [DCI_CRC_LEN-1:0] i_header_syndrome,
    input  logic       [            1:0] i_instr_valid,
    input  fth_instr_t [            1:0] i_instr,
    output logic       [            1:0] o_instr_pop,
    input  logic                         i_prog_error,

    // Unit starts
    output logic                   o_crc_init_req,
    output logic                   o_crc_started,
    input  logic                   i_crc_init_grant,
    output logic [DCI_CRC_LEN-1:0] o_crc_syndrome,
    output logic                   o_path_init,

    // Pointers
    input  path_map_t [NUM_STAGES-1:0] i_ptr,
    input  logic      [ LIST_SIZE-1:0] i_live,
    input  path_map_t                  i_alloc_slot,
    output logic                       o_alloc,
    output logic      [   STAGE_W-1:0] o_alloc_stage,
    input  logic      [   LOG_N_W-1:0] i_root_stage,

    // Beats
    output logic  o_beat_valid,
    output beat_t o_beat,
    input  logic  i_beat_grant,
    output logic  o_parked,      // no beat request in the next cycle
    input  logic  i_drained,
    input  logic  i_settled,

    // Partial sums
    output logic               o_zero,
    output logic [STAGE_W-1:0] o_zero_stage,
    output logic               o_zero_right,
    output logic               o_comb,
    output logic [STAGE_W-1:0] o_comb_stage,

    // Leaves
    input  logic       i_stats_valid,
    input  logic       i_r0_pending,
    input  logic       i_r0_full,
    input  logic       i_path_idle,
    output logic       o_running,
    output logic       o_node_req,
    output logic       o_node_ask,     // o_node_req or a rate-0 penalty, before the fail check
    output fth_instr_t o_leaf,
    input  logic       i_node_grant,
    input  logic       i_done,
    output logic       o_leaf_end,
    input  logic       i_crc_idle,
    input  logic       i_all_failed,

    // Final choice and traceback
    output logic                           o_final_req,
    input  logic                           i_final_grant,
    input  logic                           i_final_valid,
    input  fth_hyp_code_e                  i_final_code,
    input  logic          [    PATH_W-1:0] i_final_path,
    input  logic          [RNTI_IDX_W-1:0] i_final_rnti_idx,
    input  logic          [      PM_W-1:0] i_final_metric,
    output logic                           o_tb_start,
    output logic          [    PATH_W-1:0] o_tb_path,
    input  logic                           i_tb_done,
    input  logic          [ DCI_K_MAX-1:0] i_tb_bits,
    input  logic                           i_tb_uncorr,
    input  logic                           i_tb_corr,

    // Errors
    input logic i_mem_err,
    input logic i_err_corr,

    // Result
    output logic        o_res_valid,
    output fth_result_t o_res,
    input  logic        i_res_grant
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_LOAD,
    S_RUN,
    S_LEAF_WAIT,
    S_SPLIT,
    S_FINAL_WAIT,
    S_FINAL,
    S_TRACE,
    S_ABORT,
    S_RESULT
  } state_e;

  state_e state_r;
  fth_dispatch_t disp_r;
  fth_hyp_code_e code_r;
  logic [RNTI_IDX_W-1:0] rnti_idx_r;
  logic [PM_W-1:0] metric_r;
  logic [DCI_K_MAX-1:0] bits_r;
  logic corr_r;

  // START FLAGS
  logic load_req_r;
  logic prog_req_r;
  logic header_r;
  logic crc_init_r;  // fth_crc started
  logic [DCI_CRC_LEN-1:0] syndrome_r;
  logic final_sent_r;
  logic tb_running_r;

  // OP STATE
  logic [BEAT_W-1:0] beat_r;
  path_map_t wslot_r;
  logic wait_drain_r;

  fth_instr_t head;
  fth_instr_t next;
  logic head_valid;
  logic next_valid;
  logic is_op;
  logic is_leaf;
  logic [STAGE_W-1:0] stage;
  logic [STAGE_W-1:0] child;
  logic [BEAT_W-1:0] beats;
  logic [BEAT_W-1:0] chunk;
  logic last_beat;
  feed_e feed;
  logic op_ready;
  logic fail;
  logic early_stop;
  fth_hyp_code_e fail_code;

  assign head = i_instr[0];
  assign next = i_instr[1];
  assign head_valid = i_instr_valid[0];
  assign next_valid = i_instr_valid[1];
  assign is_op = head.op inside {OP_F, OP_G, OP_GC};
  assign is_leaf = head.op inside {OP_REP, OP_R1, OP_SPC};
  assign stage = head.stage;
  assign child = stage - 1'b1;
  assign beats = (stage >= STAGE_W'(4)) ? BEAT_W'(1 << (32'(stage) - 4)) : BEAT_W'(1);

  // Beats of a word-paired destination alternate between its two halves.
  assign chunk = (beats == BEAT_W'(1)) ? '0 :
      (beat_r[0] ? (beat_r >> 1) + (beats >> 1) : (beat_r >> 1));
  assign last_beat = (beat_r == beats - 1'b1);

  always_comb begin
    unique case (next.op)
      OP_R0: feed = FEED_R0;
      OP_REP, OP_R1, OP_SPC: feed = FEED_LEAF;
      default: feed = FEED_NONE;
    endcase
  end

  // An op starts once the op it depends on has written and, when it feeds a
  // rate-0 leaf, once that leaf's penalty has room.
  assign op_ready = (state_r == S_RUN) & head_valid & is_op & next_valid &
      ((beat_r != '0) | ((~wait_drain_r | i_drained) & ((feed != FEED_R0) | ~i_r0_full)));

  // BEAT
  always_comb begin
    o_beat = '0;
    o_beat.frame = FRAME_W'(FRAME);
    o_beat.op = head.op;
    o_beat.stage = stage;
    o_beat.chunk = chunk;
    o_beat.first = (beat_r == '0);
    o_beat.last = last_beat;
    o_beat.pair_hi = beat_r[0];
    o_beat.src     = (stage == STAGE_W'(i_root_stage)) ? MEM_CHANNEL :
        ((stage >= STAGE_W'(WIDE_STAGE_LO)) ? MEM_WIDE : MEM_FLOP);
    o_beat.dst = (child >= STAGE_W'(WIDE_STAGE_LO)) ? MEM_WIDE : MEM_FLOP;
    o_beat.live = i_live;
    o_beat.rslot = (stage < STAGE_W'(NUM_STAGES)) ? i_ptr[stage] : '0;
    o_beat.wslot = (beat_r == '0) ? i_alloc_slot : wslot_r;
    o_beat.feed = feed;
  end

  assign o_beat_valid  = op_ready;
  assign o_alloc       = op_ready & i_beat_grant & (beat_r == '0);
  assign o_alloc_stage = child;

  logic op_done;
  assign op_done = op_ready & i_beat_grant & last_beat;

  // Rate-0 sums are cleared as the last beat goes out.
  assign o_zero = op_done & (feed == FEED_R0);
  assign o_zero_stage = child;
  assign o_zero_right = next.is_right;

  // COMB
  assign o_comb = (state_r == S_RUN) & head_valid & (head.op == OP_C) & i_drained;
  assign o_comb_stage = stage;

  // INSTRUCTION POP
  assign o_instr_pop[0] = op_done | o_comb | o_leaf_end |
      ((state_r == S_RUN) & head_valid & (head.op == OP_END));
  assign o_instr_pop[1] = op_done & (feed == FEED_R0);

  // LEAF
  logic node_ready;

  assign node_ready = (state_r == S_LEAF_WAIT) & i_stats_valid & ~i_r0_pending & i_crc_idle;
  assign o_leaf = head;
  assign o_node_req = node_ready & ~fail;
  assign o_leaf_end = (state_r == S_SPLIT) & i_done;

  // The op after a leaf issues in the cycle after the leaf end at the earliest.
  assign o_parked = ~(state_r inside {S_LOAD, S_RUN}) & ~o_leaf_end;

  // ABORT CAUSES

  always_comb begin
    fail      = 1'b1;
    fail_code = HYP_ABORTED;
    if (i_flush) fail_code = HYP_ABORTED;
    else if (i_mem_err || i_load_err) fail_code = HYP_MEM_ERROR;
    else if (i_prog_error) fail_code = HYP_PROG_ERROR;
    else if (state_r == S_RUN && head_valid && (is_leaf || head.op inside {OP_R0, OP_HEADER})) begin
      fail_code = HYP_PROG_ERROR;
    end else if (early_stop) fail_code = HYP_EARLY_STOP;
    else fail = 1'b0;
  end

  // EARLY STOP
  // A frame whose paths are all flagged stops, unless that leaf was its last.
  // The flags arrive a few cycles after the leaf, so the stop waits until the
  // frame moves on to anything other than OP_END. That move depends on the
  // beat grant, so the stop is registered and the frame fails one cycle after
  // it, which keeps the grant out of the fth_path reset.
  logic moved_r;
  logic failed_pending_r;
  logic moving;
  logic stop_r;

  assign moving = (op_ready & i_beat_grant) | o_comb;
  assign early_stop = (i_all_failed & moved_r) | stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      moved_r          <= 1'b1;
      failed_pending_r <= 1'b0;
      stop_r           <= 1'b0;
    end else begin
      if (o_leaf_end) moved_r <= 1'b0;
      else if (moving) moved_r <= 1'b1;
      if (i_all_failed && !moved_r) failed_pending_r <= 1'b1;
      else if (o_leaf_end) failed_pending_r <= 1'b0;
      stop_r <= failed_pending_r & moving;
    end
  end

  // STATE
  logic running;
  assign running = !(state_r inside {S_IDLE, S_ABORT, S_RESULT});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      load_req_r   <= 1'b0;
      prog_req_r   <= 1'b0;
      header_r     <= 1'b0;
      crc_init_r   <= 1'b0;
      final_sent_r <= 1'b0;
      tb_running_r <= 1'b0;
      beat_r       <= '0;
      wait_drain_r <= 1'b0;
      code_r       <= HYP_ABORTED;
    end else begin
      if (o_alloc) wslot_r <= i_alloc_slot;
      if (op_ready && i_beat_grant) beat_r <= last_beat ? '0 : beat_r + 1'b1;
      if (op_done) wait_drain_r <= (feed != FEED_R0);
      if (o_leaf_end || o_comb) wait_drain_r <= 1'b0;
      if (i_load_grant) load_req_r <= 1'b0;
      if (i_prog_grant) prog_req_r <= 1'b0;
      if (i_header_valid) header_r <= 1'b1;
      if (i_crc_init_grant) crc_init_r <= 1'b1;
      if (i_final_grant) final_sent_r <= 1'b1;
      if (i_final_valid) final_sent_r <= 1'b0;
      if (o_tb_start) tb_running_r <= 1'b1;
      if (i_tb_done) tb_running_r <= 1'b0;

      if (running && fail) begin
        state_r <= S_ABORT;
        code_r  <= fail_code;
      end else begin
        unique case (state_r)
          S_IDLE: begin
            if (i_start) begin
              state_r      <= S_LOAD;
              load_req_r   <= 1'b1;
              prog_req_r   <= 1'b1;
              header_r     <= 1'b0;
              crc_init_r   <= 1'b0;
              beat_r       <= '0;
              wait_drain_r <= 1'b0;
            end
          end
          S_LOAD: begin
            if (i_load_done && crc_init_r && !load_req_r && !prog_req_r) state_r <= S_RUN;
          end
          S_RUN: begin
            if (op_done && feed == FEED_LEAF) state_r <= S_LEAF_WAIT;
            if (head_valid && head.op == OP_END) state_r <= S_FINAL_WAIT;
          end
          S_LEAF_WAIT: begin
            if (i_node_grant) state_r <= S_SPLIT;
          end
          S_SPLIT: begin
            if (i_done) state_r <= S_RUN;
          end
          S_FINAL_WAIT: begin
            if (i_final_grant) state_r <= S_FINAL;
          end
          S_FINAL: begin
            if (i_final_valid) begin
              code_r     <= i_final_code;
              rnti_idx_r <= i_final_rnti_idx;
              metric_r   <= i_final_metric;
              if (i_final_code inside {HYP_DETECTED, HYP_THRESHOLD}) state_r <= S_TRACE;
              else state_r <= S_RESULT;
            end
          end
          S_TRACE: begin
            if (i_tb_done) begin
              state_r <= S_RESULT;
              if (i_tb_uncorr) code_r <= HYP_MEM_ERROR;
            end
          end
          // Requests stay up until taken, also for a frame that has ended, so
          // the program use always reaches fth_frz and can be cancelled.
          S_ABORT: begin
            if (i_settled && !load_req_r && !i_load_active && !prog_req_r && !final_sent_r &&
                !tb_running_r && i_crc_idle && i_path_idle) begin
              state_r <= S_RESULT;
            end
          end
          S_RESULT: begin
            if (i_res_grant) state_r <= S_IDLE;
          end
          default: state_r <= S_IDLE;
        endcase
      end
    end
  end

  // DISPATCH DATA AND RESULT DATA
  always_ff @(posedge i_clk) begin
    if (i_start && state_r == S_IDLE) disp_r <= i_disp;
    if (i_header_valid) syndrome_r <= i_header_syndrome;
    if (state_r == S_IDLE && i_start) begin
      bits_r <= '0;
      corr_r <= 1'b0;
    end else begin
      if (i_err_corr) corr_r <= 1'b1;
      if (state_r == S_TRACE && i_tb_done) begin
        bits_r <= i_tb_uncorr ? '0 : i_tb_bits;
        if (i_tb_corr) corr_r <= 1'b1;
      end
    end
  end

  // Only the op and side of the next instruction matter here.
  logic unused_next;
  assign unused_next = ^{next.stage, next.info_base, next.leaf, next.u_base};

  // OUTPUTS
  assign o_busy = (state_r != S_IDLE);
  assign o_running = running & ~fail;
  assign o_node_ask = running & (i_r0_pending | node_ready);
  assign o_disp = disp_r;
  assign o_load_req = load_req_r;
  assign o_prog_req = prog_req_r;
  assign o_prog_start = i_prog_grant;
  assign o_prog_stop = (state_r == S_ABORT) | (state_r == S_RESULT);
  assign o_crc_init_req = (state_r == S_LOAD) & header_r & ~crc_init_r;
  assign o_crc_syndrome = syndrome_r;
  assign o_crc_started = crc_init_r & running;
  assign o_path_init = (state_r == S_IDLE) & i_start | (running & fail);
  assign o_final_req    = (state_r == S_FINAL_WAIT) & i_settled & ~i_r0_pending & i_path_idle &
      i_crc_idle & ~fail;
  assign o_tb_start     = (state_r == S_FINAL) & i_final_valid &
      (i_final_code inside {HYP_DETECTED, HYP_THRESHOLD});
  assign o_tb_path = i_final_path;

  always_comb begin
    logic shown;
    shown          = code_r inside {HYP_DETECTED, HYP_THRESHOLD};
    o_res          = '0;
    o_res.slot     = disp_r.slot;
    o_res.hyp      = disp_r.hyp;
    o_res.code     = code_r;
    o_res.k        = disp_r.k;
    o_res.err_corr = corr_r;
    if (shown) begin
      o_res.rnti_idx = rnti_idx_r;
      o_res.metric   = metric_r;
      o_res.bits     = bits_r;
    end
  end

  assign o_res_valid = (state_r == S_RESULT);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_grant |-> o_beat_valid);

  a_node_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_grant |-> o_node_req);

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> state_r inside {S_SPLIT, S_ABORT, S_RESULT, S_IDLE});

  a_final_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_final_valid |-> final_sent_r);

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_grant |=> o_res_valid && $stable(
      o_res
  ));

  a_load_req_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_req && !i_load_grant |=> o_load_req && $stable(
      disp_r
  ));

  a_prog_req_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_req && !i_prog_grant |=> o_prog_req && $stable(
      disp_r
  ));

  a_requests_at_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_load_req && o_prog_req);

  a_stop_after_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r |-> $past(moving));

  a_result_after_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> !o_load_req && !o_prog_req);
`endif

endmodule
