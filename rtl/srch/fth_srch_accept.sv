// Batch intake: descriptor and candidate table checks, staging of legal batches.
module fth_srch_accept
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_srch_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_sjob_valid,
    output logic           o_sjob_ready,
    input  fth_srch_job_t  i_sjob,
    input  logic           i_scand_valid,
    output logic           o_scand_ready,
    input  fth_cand_beat_t i_scand,

    // Legal batch waiting for a slot
    output logic            o_stage_valid,
    input  logic            i_stage_take,
    output fth_batch_t      o_stage,
    output fth_cand_al_t    o_stage_al,
    output fth_cand_sizes_t o_stage_sizes,

    // Batch outcomes for fth_llr in sequence order
    output logic                   o_out_valid,
    output logic [BATCH_SEQ_W-1:0] o_out_seq,
    output logic                   o_out_bound,
    input  logic                   i_out_pop,

    // Statuses of batches that failed before a slot
    output logic        o_fail_valid,
    output fth_status_t o_fail,
    input  logic        i_fail_pop,

    output logic          o_log_valid,
    output fth_log_word_t o_log_word,
    input  logic          i_log_take,

    output logic o_busy
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned OUT_W = BATCH_SEQ_W + 1;
  localparam int unsigned BEAT_IDX_W = 3;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_TABLE,
    ACC_DECIDE
  } state_e;

  typedef struct packed {
    logic [RING_IDX_W-1:0]  ring_idx;
    logic [BATCH_SEQ_W-1:0] seq;
    fth_job_code_e          code;
    logic [CYCLE_W-1:0]     cycles;
  } fail_t;

  localparam int unsigned FAIL_W = $bits(fail_t);

  state_e                                      state_r;
  fth_srch_desc_t                              desc_r;
  logic            [ RING_IDX_W-1:0]           ring_r;
  logic            [BATCH_SEQ_W-1:0]           seq_r;
  logic                                        axi_err_r;
  logic                                        mem_err_r;
  logic                                        bad_r;
  logic            [  RD_BEAT_W-1:0]           beats_left_r;
  logic            [ BEAT_IDX_W-1:0]           beat_idx_r;
  logic            [TABLE_HYP_W-1:0]           hyp_count_r;
  logic            [  MAX_SIZES-1:0][AL_W-1:0] min_al_r;
  logic            [    CYCLE_W-1:0]           cycles_r;
  fth_cand_al_t                                table_al_r;
  fth_cand_sizes_t                             table_sizes_r;

  logic                                        stage_valid_r;
  fth_batch_t                                  stage_r;
  fth_cand_al_t                                stage_al_r;
  fth_cand_sizes_t                             stage_sizes_r;
  logic                                        log_valid_r;
  logic            [BATCH_SEQ_W-1:0]           log_seq_r;

  logic                                        take_job;
  logic                                        take_beat;
  logic                                        header_bad;
  logic                                        beat_bad;
  logic            [TABLE_HYP_W-1:0]           beat_hyps;
  logic                                        failed;
  fth_job_code_e                               fail_code;
  logic                                        decide_fail;
  logic                                        decide_legal;
  logic                                        out_full;
  logic                                        out_empty;
  logic                                        fail_full;
  logic                                        fail_empty;
  logic            [      OUT_W-1:0]           out_data;
  fail_t                                       fail_entry;
  logic            [     FAIL_W-1:0]           fail_data;
  logic            [    COUNT_W-1:0]           unused_out_count;
  logic            [    COUNT_W-1:0]           unused_fail_count;
  logic                                        unused_desc;

  assign o_sjob_ready  = i_rst_n & (state_r == ACC_IDLE);
  assign o_scand_ready = i_rst_n & (state_r == ACC_TABLE);
  assign take_job      = i_sjob_valid & o_sjob_ready;
  assign take_beat     = i_scand_valid & o_scand_ready;
  assign unused_desc   = ^{desc_r.rnti_valid, desc_r.cand_addr};

  // DESCRIPTOR RULES
  always_comb begin
    header_bad = (i_sjob.desc.cand_count == '0) || (i_sjob.desc.cand_count > CAND_COUNT_W'(MAX_CANDS));
    for (int s = 0; s < MAX_SIZES; s++) begin
      if (i_sjob.desc.size_valid[s]) begin
        if (i_sjob.desc.a[s] < A_W'(DCI_A_MIN) || i_sjob.desc.a[s] > A_W'(DCI_A_MAX))
          header_bad = 1'b1;
        if (i_sjob.desc.rnti_mask[s] == '0) header_bad = 1'b1;
        if ((i_sjob.desc.rnti_mask[s] & ~i_sjob.desc.rnti_valid) != '0) header_bad = 1'b1;
      end
    end
    for (int r = 0; r < MAX_RNTIS; r++) begin
      for (int t = r + 1; t < MAX_RNTIS; t++) begin
        if (i_sjob.desc.rnti_valid[r] && i_sjob.desc.rnti_valid[t] && i_sjob.desc.rnti[r] == i_sjob.desc.rnti[t]) begin
          header_bad = 1'b1;
        end
      end
    end
    if (i_sjob.desc.cand_addr[3:0] != '0 || i_sjob.desc.result_addr[3:0] != '0) header_bad = 1'b1;
  end

  // CANDIDATE RULES
  // Entries of the last beat past CAND_COUNT hold whatever memory holds.
  always_comb begin
    beat_bad  = 1'b0;
    beat_hyps = '0;
    for (int k = 0; k < CANDS_PER_BEAT; k++) begin
      logic [AL_W-1:0] al;
      logic [MAX_SIZES-1:0] sizes;
      logic [CAND_COUNT_W-1:0] index;
      al    = i_scand.entry[k][2:0];
      sizes = i_scand.entry[k][13:10];
      index = CAND_COUNT_W'({beat_idx_r, BEAT_IDX_W'(k)});
      if (index < desc_r.cand_count) begin
        beat_hyps = beat_hyps + TABLE_HYP_W'($countones(sizes));
        if (al > AL_16) beat_bad = 1'b1;
        if ((sizes & ~desc_r.size_valid) != '0) beat_bad = 1'b1;
        for (int s = 0; s < MAX_SIZES; s++) begin
          if (sizes[s] && al < min_al_r[s]) beat_bad = 1'b1;
        end
      end
    end
  end

  // INTAKE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ACC_IDLE;
      beats_left_r <= '0;
      beat_idx_r   <= '0;
    end else begin
      unique case (state_r)
        ACC_IDLE: begin
          if (take_job) begin
            beats_left_r <= i_sjob.cand_beats;
            beat_idx_r   <= '0;
            state_r      <= (i_sjob.axi_err || i_sjob.cand_beats == '0) ? ACC_DECIDE : ACC_TABLE;
          end
        end
        ACC_TABLE: begin
          if (take_beat) begin
            beats_left_r <= beats_left_r - RD_BEAT_W'(1);
            beat_idx_r   <= beat_idx_r + BEAT_IDX_W'(1);
            if (beats_left_r == RD_BEAT_W'(1)) state_r <= ACC_DECIDE;
          end
        end
        ACC_DECIDE: begin
          if (decide_fail || decide_legal) state_r <= ACC_IDLE;
        end
        default: state_r <= ACC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_job) begin
      desc_r      <= i_sjob.desc;
      ring_r      <= i_sjob.ring_idx;
      seq_r       <= i_sjob.seq;
      axi_err_r   <= i_sjob.axi_err;
      mem_err_r   <= 1'b0;
      bad_r       <= header_bad;
      hyp_count_r <= '0;
      cycles_r    <= '0;
      for (int s = 0; s < MAX_SIZES; s++) min_al_r[s] <= min_al(i_sjob.desc.a[s]);
    end else begin
      cycles_r <= cycles_r + CYCLE_W'(1);
      if (take_beat) begin
        mem_err_r   <= mem_err_r | i_scand.mem_err;
        bad_r       <= bad_r | beat_bad;
        hyp_count_r <= hyp_count_r + beat_hyps;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      for (int k = 0; k < CANDS_PER_BEAT; k++) begin
        table_al_r[{beat_idx_r, BEAT_IDX_W'(k)}]    <= i_scand.entry[k][2:0];
        table_sizes_r[{beat_idx_r, BEAT_IDX_W'(k)}] <= i_scand.entry[k][13:10];
      end
    end
  end

  // VERDICT
  // A failed read wins over every other outcome, because the fields it
  // delivered cannot be trusted.
  always_comb begin
    failed    = 1'b1;
    fail_code = JOB_ILLEGAL;
    if (axi_err_r) fail_code = JOB_AXI_ERROR;
    else if (mem_err_r) fail_code = JOB_MEM_ERROR;
    else if (!bad_r && hyp_count_r != '0 && hyp_count_r <= TABLE_HYP_W'(MAX_HYPS)) failed = 1'b0;
  end

  assign decide_fail = (state_r == ACC_DECIDE) & failed & ~fail_full & ~out_full &
      ~(mem_err_r & ~axi_err_r & log_valid_r);
  assign decide_legal = (state_r == ACC_DECIDE) & ~failed & ~stage_valid_r & ~out_full;

  // STAGING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_valid_r <= 1'b0;
    else if (decide_legal) stage_valid_r <= 1'b1;
    else if (i_stage_take) stage_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (decide_legal) begin
      stage_r.ring_idx    <= ring_r;
      stage_r.seq         <= seq_r;
      stage_r.cand_et     <= desc_r.cand_et;
      stage_r.deadline    <= desc_r.deadline;
      stage_r.cand_count  <= desc_r.cand_count;
      stage_r.hyp_count   <= HYP_CNT_W'(hyp_count_r);
      stage_r.a           <= desc_r.a;
      stage_r.rnti_mask   <= desc_r.rnti_mask;
      stage_r.rnti        <= desc_r.rnti;
      stage_r.result_addr <= desc_r.result_addr;
      stage_al_r          <= table_al_r;
      stage_sizes_r       <= table_sizes_r;
    end
  end

  assign o_stage_valid = stage_valid_r;
  assign o_stage       = stage_r;
  assign o_stage_al    = stage_al_r;
  assign o_stage_sizes = stage_sizes_r;

  // OUTCOME AND STATUS QUEUES
  fth_dma_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (decide_fail | decide_legal),
      .i_data ({seq_r, decide_legal}),
      .o_full (out_full),
      .i_pop  (i_out_pop),
      .o_data (out_data),
      .o_empty(out_empty),
      .o_count(unused_out_count)
  );

  assign o_out_valid = ~out_empty;
  assign o_out_seq   = out_data[OUT_W-1:1];
  assign o_out_bound = out_data[0];

  assign fail_entry  = '{ring_idx: ring_r, seq: seq_r, code: fail_code, cycles: cycles_r};

  fth_dma_fifo #(
      .WIDTH(FAIL_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_fail_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (decide_fail),
      .i_data (fail_entry),
      .o_full (fail_full),
      .i_pop  (i_fail_pop),
      .o_data (fail_data),
      .o_empty(fail_empty),
      .o_count(unused_fail_count)
  );

  always_comb begin
    fail_t head;
    head            = fail_t'(fail_data);
    o_fail          = '0;
    o_fail.ring_idx = head.ring_idx;
    o_fail.job_type = JOB_SEARCH;
    o_fail.code     = head.code;
    o_fail.seq_tag  = head.seq;
    o_fail.cycles   = head.cycles;
  end

  assign o_fail_valid = ~fail_empty;

  // TABLE READ ERROR LOG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) log_valid_r <= 1'b0;
    else if (decide_fail && mem_err_r && !axi_err_r) log_valid_r <= 1'b1;
    else if (i_log_take) log_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (decide_fail && mem_err_r && !axi_err_r) log_seq_r <= seq_r;
  end

  assign o_log_valid = log_valid_r;
  assign o_log_word = '{seq: log_seq_r, kind: LOG_ECC, default: '0};

  assign o_busy = (state_r != ACC_IDLE) | stage_valid_r | ~out_empty | ~fail_empty | log_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_beat |-> (i_scand.last == (beats_left_r == RD_BEAT_W'(1))))
  else $error("fth_srch_accept: candidate beat count does not match its last mark");

  a_no_beats_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_job && i_sjob.axi_err |-> i_sjob.cand_beats == '0);

  a_stage_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage_take |-> stage_valid_r);

  a_log_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_take |-> log_valid_r);

  a_table_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_job && !i_sjob.axi_err |-> i_sjob.cand_beats <= RD_BEAT_W'(MAX_CANDS / CANDS_PER_BEAT));
`endif

endmodule
