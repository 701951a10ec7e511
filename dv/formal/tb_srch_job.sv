module tb_srch_job;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_srch_pkg::*;

  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned DRAIN_CYCLES = 20_000;

  logic                                                 clk;
  logic                                                 rst_n;
  logic             [   NUM_ENGINES-1:0]                engine_en;
  logic             [   NUM_ENGINES-1:0]                engine_quar;
  logic                                                 srch_abort;
  logic                                                 sjob_valid;
  logic                                                 job_axi_err;
  logic             [               3:0]                job_cand_count;
  logic                                                 job_cand_et;
  logic             [     MAX_SIZES-1:0]                job_size_valid;
  logic             [     MAX_SIZES-1:0][          1:0] job_a_pick;
  logic             [               1:0]                job_rnti_valid;
  logic             [     MAX_SIZES-1:0][          1:0] job_rnti_mask;
  logic                                                 job_rnti_equal;
  logic             [               5:0]                job_deadline;
  logic                                                 job_unaligned;
  logic                                                 scand_valid;
  logic             [CANDS_PER_BEAT-1:0][     AL_W-1:0] cand_al;
  logic             [CANDS_PER_BEAT-1:0][MAX_SIZES-1:0] cand_sizes;
  logic                                                 cand_mem_err;
  logic                                                 swr_req_ready;
  logic                                                 swr_data_ready;
  logic                                                 swr_done_valid;
  logic             [               1:0]                swr_done_resp;
  logic                                                 sstat_ready;
  logic                                                 llr_batch_ready;
  logic                                                 llr_cand_valid;
  logic             [        SLOT_W-1:0]                llr_cand_slot;
  logic             [        CAND_W-1:0]                llr_cand_index;
  fth_cand_status_e                                     llr_cand_status;
  logic                                                 llr_end_valid;
  logic             [        BANK_W-1:0]                llr_end_bank;
  logic                                                 cmp_ready;
  logic                                                 cmp_done_valid;
  logic             [   PROG_SLOT_W-1:0]                cmp_slot;
  logic                                                 cmp_err;
  logic             [   NUM_ENGINES-1:0]                disp_ready;
  logic             [   NUM_ENGINES-1:0]                res_valid;
  logic             [   NUM_ENGINES-1:0]                res_frame;
  fth_hyp_code_e    [   NUM_ENGINES-1:0]                res_code;
  logic             [   NUM_ENGINES-1:0]                res_requeue;
  logic             [   NUM_ENGINES-1:0][          1:0] res_metric;
  logic                                                 log_ready;

  always #1 clk = ~clk;

  fth_srch_job_env #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_env (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_engine_en      (engine_en),
      .i_engine_quar    (engine_quar),
      .i_srch_abort     (srch_abort),
      .i_sjob_valid     (sjob_valid),
      .i_job_axi_err    (job_axi_err),
      .i_job_cand_count (job_cand_count),
      .i_job_cand_et    (job_cand_et),
      .i_job_size_valid (job_size_valid),
      .i_job_a_pick     (job_a_pick),
      .i_job_rnti_valid (job_rnti_valid),
      .i_job_rnti_mask  (job_rnti_mask),
      .i_job_rnti_equal (job_rnti_equal),
      .i_job_deadline   (job_deadline),
      .i_job_unaligned  (job_unaligned),
      .i_scand_valid    (scand_valid),
      .i_cand_al        (cand_al),
      .i_cand_sizes     (cand_sizes),
      .i_cand_mem_err   (cand_mem_err),
      .i_swr_req_ready  (swr_req_ready),
      .i_swr_data_ready (swr_data_ready),
      .i_swr_done_valid (swr_done_valid),
      .i_swr_done_resp  (swr_done_resp),
      .i_sstat_ready    (sstat_ready),
      .i_llr_batch_ready(llr_batch_ready),
      .i_llr_cand_valid (llr_cand_valid),
      .i_llr_cand_slot  (llr_cand_slot),
      .i_llr_cand_index (llr_cand_index),
      .i_llr_cand_status(llr_cand_status),
      .i_llr_end_valid  (llr_end_valid),
      .i_llr_end_bank   (llr_end_bank),
      .i_cmp_ready      (cmp_ready),
      .i_cmp_done_valid (cmp_done_valid),
      .i_cmp_slot       (cmp_slot),
      .i_cmp_err        (cmp_err),
      .i_disp_ready     (disp_ready),
      .i_res_valid      (res_valid),
      .i_res_frame      (res_frame),
      .i_res_code       (res_code),
      .i_res_requeue    (res_requeue),
      .i_res_metric     (res_metric),
      .i_log_ready      (log_ready)
  );

  // COUNTS
  int statuses;
  int slot_statuses;
  int aborted;
  int deadlines;
  int records;
  int requeues;
  int held;  // results stored in a result register
  int flushes;
  int flushed_frames;
  int llr_errors;
  int dispatches;
  int resets;
  logic [NUM_SLOTS-1:0] flushed_r;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_env.sstat_valid && sstat_ready) begin
        statuses <= statuses + 1;
        if (u_env.u_check.accepted_r[u_env.u_check.stat_tag]) slot_statuses <= slot_statuses + 1;
        if (u_env.sstat.code == JOB_ABORTED) aborted <= aborted + 1;
        if (u_env.sstat.code == JOB_DEADLINE) deadlines <= deadlines + 1;
      end
      if (u_env.u_check.record_take) records <= records + 1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (res_valid[e] && u_env.res_ready[e] && res_requeue[e]) requeues <= requeues + 1;
        if (res_valid[e] && u_env.res_ready[e] && !u_env.u_srch.u_rec.src_take[e]) held <= held + 1;
        if (u_env.disp_valid[e] && disp_ready[e]) dispatches <= dispatches + 1;
      end
      if (u_env.flush_valid) flushes <= flushes + 1;
      if (llr_cand_valid && llr_cand_status != CAND_OK) llr_errors <= llr_errors + 1;
    end
  end

  // STIMULUS
  int   abort_rate;
  int   result_rate;
  int   requeue_pct;
  logic quiet;  // no new headers and no aborts, so every open batch can end
  logic log_stall;  // the error log port may stall a table-error entry

  task automatic draw_regime();
    abort_rate  = ($urandom % 2 == 0) ? 4_000 : 400;
    result_rate = ($urandom % 2 == 0) ? 6 : 25;
    requeue_pct = ($urandom % 2 == 0) ? 5 : 25;
  endtask

  task automatic draw_header();
    job_axi_err    = ($urandom % 16 == 0);
    job_cand_count = ($urandom % 12 == 0) ? 4'($urandom % 16) : 4'(1 + $urandom % 3);
    job_cand_et    = ($urandom % 3 == 0);
    job_size_valid = 4'(1 + $urandom % 15);
    for (int s = 0; s < MAX_SIZES; s++) begin
      job_a_pick[s]    = ($urandom % 20 == 0) ? 2'd3 : 2'($urandom % 3);
      job_rnti_mask[s] = ($urandom % 20 == 0) ? 2'($urandom % 4) : 2'(1 + $urandom % 3);
    end
    job_rnti_valid = ($urandom % 20 == 0) ? 2'($urandom % 4) : 2'b11;
    job_rnti_equal = ($urandom % 30 == 0);
    job_deadline   = ($urandom % 4 == 0) ? 6'(20 + $urandom % 44) : 6'd0;
    job_unaligned  = ($urandom % 40 == 0);
  endtask

  task automatic draw_table();
    for (int k = 0; k < CANDS_PER_BEAT; k++) begin
      logic [MAX_SIZES-1:0] sizes;
      cand_al[k] = ($urandom % 30 == 0) ? 3'd5 : 3'(1 + $urandom % 4);
      sizes = 4'($urandom) & job_size_valid;
      if ($urandom % 2 == 0) begin
        // one size only, so most tables stay within four hypotheses
        for (int s = 0; s < MAX_SIZES; s++) if (sizes[s]) sizes = 4'(1 << s);
      end
      if ($urandom % 30 == 0) sizes = 4'($urandom);
      cand_sizes[k] = sizes;
    end
    cand_mem_err = ($urandom % 40 == 0);
  endtask

  task automatic draw_cycle();
    // Headers and table beats, each held until taken
    if (!u_env.sjob_wait_r) begin
      sjob_valid = !quiet && u_env.beats_owed_r == '0 && ($urandom % 8 == 0);
      draw_header();
    end
    if (!u_env.scand_wait_r) begin
      scand_valid = u_env.beats_owed_r != '0 && !(sjob_valid && u_env.sjob_ready) &&
          ($urandom % 2 == 0);
      draw_table();
    end

    // Write engine
    swr_req_ready   = ($urandom % 2 == 0) && u_env.done_count_r < 2'(u_env.WR_QUEUE);
    swr_data_ready  = ($urandom % 3 != 0);
    swr_done_valid  = u_env.done_count_r != '0 && ($urandom % 3 == 0);
    swr_done_resp   = ($urandom % 40 == 0) ? AXI_SLVERR : AXI_OKAY;
    sstat_ready     = ($urandom % 4 != 0);
    // waiting table-error entry taken at once unless +log_stall
    log_ready       = ($urandom % 5 != 0) || (!log_stall && u_env.u_srch.acc_log_valid);

    // fth_llr: events of bound banks, then the end event
    llr_batch_ready = ($urandom % 5 != 0);
    llr_cand_valid  = 1'b0;
    llr_end_valid   = 1'b0;
    llr_cand_slot   = SLOT_W'($urandom % 2);
    llr_cand_index  = '0;
    llr_cand_status = CAND_OK;
    llr_end_bank    = BANK_W'(llr_cand_slot);
    if (u_env.bank_bound_r[llr_cand_slot] && !u_env.bank_ended_r[llr_cand_slot]) begin
      logic [MAX_CANDS-1:0] owed;
      owed = u_env.bank_owed[llr_cand_slot] & ~u_env.bank_seen_r[llr_cand_slot];
      if (owed != '0 && $urandom % 3 == 0) begin
        int pick;
        do pick = $urandom % MAX_CANDS; while (!owed[pick]);
        llr_cand_valid = 1'b1;
        llr_cand_index = CAND_W'(pick);
        llr_cand_status = ($urandom % 12 == 0) ? (($urandom % 3 == 0) ? CAND_MEM_ERROR : CAND_LLR_ERROR) :
            CAND_OK;
      end else if ((owed == '0 || u_env.bank_closed_r[llr_cand_slot]) && $urandom % 4 == 0) begin
        llr_end_valid = 1'b1;
      end
    end

    // fth_frz
    cmp_ready      = ($urandom % 2 == 0);
    cmp_done_valid = u_env.cmp_pend_r && ($urandom % 4 == 0);
    cmp_err        = ($urandom % 15 == 0);
    cmp_slot       = PROG_SLOT_W'($urandom);

    // Engines; a flushed frame ends quickly with HYP_ABORTED
    if ($urandom % 2_000 == 0) engine_en = NUM_ENGINES'($urandom) | NUM_ENGINES'(1);
    if ($urandom % 3_000 == 0)
      engine_quar = ($urandom % 2 == 0) ? NUM_ENGINES'(1 << ($urandom % NUM_ENGINES)) : '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      disp_ready[e] = !(&u_env.frame_busy_r[e]) && ($urandom % 10 != 0);
      if (!u_env.res_wait_r[e]) begin
        logic flushed;
        res_frame[e] = 1'($urandom % 2);
        if (!u_env.frame_busy_r[e][res_frame[e]]) res_frame[e] = ~res_frame[e];
        flushed = flushed_r[u_env.frame_slot_r[e][res_frame[e]]];
        res_valid[e] = u_env.frame_busy_r[e][res_frame[e]] &&
            ($urandom % result_rate == 0 || (flushed && $urandom % 4 == 0));
        res_requeue[e] = !flushed && ($urandom % 100 < requeue_pct);
        res_code[e] = flushed ? HYP_ABORTED : fth_hyp_code_e'($urandom % 10);
        res_metric[e] = 2'($urandom);
      end
    end

    srch_abort = !quiet && ($urandom % abort_rate == 0);
  endtask

  // A flush marks its slot until the slot frees, so the stand-in engines end
  // its frames as fth_pe does.
  always_ff @(posedge clk) begin
    if (!rst_n) flushed_r <= '0;
    else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_env.u_srch.slot_free[s]) flushed_r[s] <= 1'b0;
      end
      if (u_env.flush_valid) flushed_r[u_env.flush_slot] <= 1'b1;
    end
  end

  // DIRECTED RACES
  // Each case holds the engines until a dispatch waits and then lets the
  // take land in every cycle around an abort, an LLR error event or a
  // sibling's detection. Every other port is answered at once.
  localparam int unsigned RACE_WATCHDOG = 2_000;

  typedef enum int {
    RACE_ABORT,
    RACE_LLR,
    RACE_SKIP,
    RACE_PICK
  } race_e;

  logic d_hold;  // engines take no dispatch
  int   race_cycles;
  int   race_take_abort;  // take in the cycle SRCH_ABORT is raised
  int   race_take_event;  // take while an LLR error drops a hypothesis of its slot
  int   race_take_detect;  // take in the cycle a detection result is taken
  int   race_withdrawn;  // offered dispatch withdrawn
  int   race_skipped;  // record of a skipped sibling
  int   race_skip_stage;  // dispatch waiting in the cycle a skip drops its slot's hypotheses

  task automatic drive_auto();
    sjob_valid      = 1'b0;
    scand_valid     = 1'b0;
    swr_req_ready   = u_env.done_count_r < 2'(u_env.WR_QUEUE);
    swr_data_ready  = 1'b1;
    swr_done_valid  = u_env.done_count_r != '0;
    swr_done_resp   = AXI_OKAY;
    sstat_ready     = 1'b1;
    log_ready       = 1'b1;
    llr_batch_ready = 1'b1;
    llr_cand_valid  = 1'b0;
    llr_cand_status = CAND_OK;
    llr_end_valid   = 1'b0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (u_env.bank_bound_r[b] && !u_env.bank_ended_r[b] && (u_env.bank_closed_r[b] ||
          (u_env.bank_owed[b] & ~u_env.bank_seen_r[b]) == '0)) begin
        llr_end_valid = 1'b1;
        llr_end_bank  = BANK_W'(b);
      end
    end
    cmp_ready      = 1'b1;
    cmp_done_valid = u_env.cmp_pend_r;
    cmp_err        = 1'b0;
    cmp_slot       = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (!u_env.res_wait_r[e]) res_valid[e] = 1'b0;
    end
    srch_abort = 1'b0;
    drive_engines();
  endtask

  task automatic drive_engines();
    for (int e = 0; e < NUM_ENGINES; e++) disp_ready[e] = !d_hold && !(&u_env.frame_busy_r[e]);
  endtask

  task automatic race_step();
    @(posedge clk);
    #0.5;
    drive_auto();
    race_cycles++;
  endtask

  // Result of the lowest busy frame of the engine, held until taken
  task automatic race_result(input int engine, input fth_hyp_code_e code);
    res_frame[engine]   = u_env.frame_busy_r[engine][0] ? 1'b0 : 1'b1;
    res_valid[engine]   = 1'b1;
    res_code[engine]    = code;
    res_requeue[engine] = 1'b0;
    res_metric[engine]  = '0;
  endtask

  function automatic logic disp_waits(input int hyp);
    return u_env.u_srch.u_disp.disp_valid_r && u_env.u_srch.u_disp.live &&
        u_env.u_srch.u_disp.disp_r.hyp == HYP_W'(hyp);
  endfunction

  task automatic race_header(input logic [3:0] cand_count, input logic [MAX_SIZES-1:0] sizes);
    job_axi_err    = 1'b0;
    job_cand_count = cand_count;
    job_cand_et    = 1'b1;
    job_size_valid = sizes;
    job_a_pick     = {MAX_SIZES{2'd1}};
    job_rnti_valid = 2'b11;
    job_rnti_mask  = {MAX_SIZES{2'b01}};
    job_rnti_equal = 1'b0;
    job_deadline   = '0;
    job_unaligned  = 1'b0;
    cand_al        = {CANDS_PER_BEAT{3'd1}};
    cand_sizes     = '0;
    cand_sizes[0]  = sizes;
    if (cand_count == 4'd2) cand_sizes[1] = sizes;
    cand_mem_err = 1'b0;

    sjob_valid   = 1'b1;
    while (!u_env.sjob_ready) begin
      race_step();
      sjob_valid = 1'b1;
    end
    race_step();
    scand_valid = 1'b1;
    while (!u_env.scand_ready) begin
      race_step();
      scand_valid = 1'b1;
    end
  endtask

  // Candidate 0 of the batch in the slot decodes
  task automatic race_decode(input int slot);
    while (!u_env.bank_bound_r[slot] && race_cycles < RACE_WATCHDOG) race_step();
    llr_cand_valid  = 1'b1;
    llr_cand_slot   = SLOT_W'(slot);
    llr_cand_index  = '0;
    llr_cand_status = CAND_OK;
  endtask

  // Every frame ends, and every batch posts its status
  task automatic race_finish(input race_e kind, input int offset);
    d_hold = 1'b0;
    drive_engines();
    while (u_env.u_check.open_r != '0 && race_cycles < RACE_WATCHDOG) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (!u_env.res_wait_r[e] && u_env.frame_busy_r[e] != '0) race_result(e, HYP_CRC_FAIL);
      end
      race_step();
    end
    if (u_env.u_check.open_r != '0) begin
      $display("FAIL: race case %s at offset %0d posts no status", kind.name(), offset);
      $fatal(1);
    end
  endtask

  // Engine 1 is off and engine 0 holds a hypothesis of another batch, so
  // the second sibling stays in the pick stage while no frame is free. The
  // detection of the first sibling frees its frame, and the second one moves
  // to the dispatch stage in the cycle before its skip reaches the pending
  // mask.
  task automatic race_pick();
    reset_block();
    #0.5;
    d_hold    = 1'b1;
    engine_en = 2'b01;
    drive_auto();
    race_cycles = 0;

    race_header(4'd1, 4'b0001);
    race_decode(0);
    while (!disp_waits(0) && race_cycles < RACE_WATCHDOG) race_step();
    d_hold = 1'b0;
    drive_engines();
    race_step();
    d_hold = 1'b1;
    drive_engines();

    race_header(4'd1, 4'b0011);
    race_decode(1);
    while (!disp_waits(0) && race_cycles < RACE_WATCHDOG) race_step();
    d_hold = 1'b0;
    drive_engines();
    race_step();
    while (!u_env.u_srch.u_disp.pick_valid_r && race_cycles < RACE_WATCHDOG) race_step();
    race_result(0, HYP_DETECTED);
    res_frame[0] = 1'b1;
    for (int t = 0; t < 5; t++) race_step();

    race_finish(RACE_PICK, 0);
    engine_en = '1;
  endtask

  task automatic race_case(input race_e kind, input int offset);
    reset_block();
    #0.5;
    d_hold = 1'b1;
    drive_auto();
    race_cycles = 0;

    // Legal batch of two hypotheses, siblings of candidate 0 for the
    // detection, otherwise one on each of two candidates. Candidate 0
    // decodes, so hypothesis 0 turns ready and waits for an engine.
    if (kind == RACE_LLR) race_header(4'd2, 4'b0001);
    else race_header(4'd1, 4'b0011);
    race_decode(0);
    while (!disp_waits(0) && race_cycles < RACE_WATCHDOG) race_step();

    unique case (kind)
      RACE_ABORT: begin
        // The engines open at step 2 and SRCH_ABORT comes at 2 + offset.
        for (int t = 0; t < 4; t++) begin
          d_hold = (t != 2);
          drive_engines();
          if (t == 2 + offset) srch_abort = 1'b1;
          race_step();
        end
      end
      RACE_LLR: begin
        // The engines open at step 2 and the error event of candidate 1
        // comes at 2 + offset. It drops hypothesis 1 a cycle later.
        for (int t = 0; t < 5; t++) begin
          d_hold = (t != 2);
          drive_engines();
          if (t == 2 + offset) begin
            llr_cand_valid  = 1'b1;
            llr_cand_index  = CAND_W'(1);
            llr_cand_status = CAND_LLR_ERROR;
          end
          race_step();
        end
      end
      default: begin
        // Hypothesis 0 goes to engine 0 and hypothesis 1 waits behind it.
        // Hypothesis 0 then detects, and the engines open at the result
        // plus offset.
        d_hold = 1'b0;
        drive_engines();
        race_step();
        d_hold = 1'b1;
        drive_engines();
        while (!disp_waits(1) && race_cycles < RACE_WATCHDOG) race_step();
        for (int t = 0; t < 5; t++) begin
          d_hold = (t < offset);
          drive_engines();
          if (t == 0) race_result(0, HYP_DETECTED);
          race_step();
        end
      end
    endcase

    race_finish(kind, offset);
  endtask

  // Near races, counted in every cycle
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_env.u_srch.disp_take && srch_abort) race_take_abort <= race_take_abort + 1;
      if (u_env.u_srch.disp_take &&
          |(u_env.u_srch.g_slot[0].u_slot.drop_event | u_env.u_srch.g_slot[1].u_slot.drop_event))
        race_take_event <= race_take_event + 1;
      if (u_env.u_srch.disp_take && |(res_valid & u_env.res_ready) &&
          u_env.res[0].code == HYP_DETECTED && res_valid[0] && u_env.res_ready[0])
        race_take_detect <= race_take_detect + 1;
      if (u_env.u_srch.u_disp.disp_valid_r && !u_env.u_srch.u_disp.live)
        race_withdrawn <= race_withdrawn + 1;
      if (u_env.u_check.record_take && u_env.u_srch.u_rec.code_r == HYP_SKIPPED)
        race_skipped <= race_skipped + 1;
      if (u_env.u_srch.u_disp.disp_valid_r &&
          ((u_env.u_srch.u_disp.disp_r.slot == 1'b0 && u_env.u_srch.g_slot[0].u_slot.skip_valid_r) ||
           (u_env.u_srch.u_disp.disp_r.slot == 1'b1 && u_env.u_srch.g_slot[1].u_slot.skip_valid_r)))
        race_skip_stage <= race_skip_stage + 1;
    end
  end

  task automatic reset_block();
    rst_n = 1'b0;
    {sjob_valid, scand_valid, swr_req_ready, swr_data_ready, swr_done_valid} = '0;
    {llr_cand_valid, llr_end_valid, cmp_done_valid, srch_abort} = '0;
    res_valid = '0;
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int drained;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    log_stall = $test$plusargs("log_stall");
    void'($urandom(seed));
    clk         = 1'b0;
    quiet       = 1'b0;
    engine_en   = '1;
    engine_quar = '0;
    res_code    = '{default: HYP_CRC_FAIL};
    res_requeue = '0;
    res_metric  = '0;
    res_frame   = '0;
    d_hold      = 1'b0;
    for (int offset = -1; offset <= 1; offset++) race_case(RACE_ABORT, offset);
    for (int offset = -2; offset <= 1; offset++) race_case(RACE_LLR, offset);
    for (int offset = 0; offset <= 3; offset++) race_case(RACE_SKIP, offset);
    race_pick();
    $display(
        "tb_srch_job: races: %0d takes beside SRCH_ABORT, %0d beside an LLR error drop, %0d beside a detection, %0d dispatches waiting at a skip, %0d offers withdrawn, %0d siblings skipped",
        race_take_abort, race_take_event, race_take_detect, race_skip_stage, race_withdrawn,
        race_skipped);
    if (race_take_abort == 0 || race_take_event == 0 || race_take_detect == 0 ||
        race_skip_stage == 0 || race_withdrawn == 0 || race_skipped == 0) begin
      $display("FAIL: a directed race was not reached");
      $fatal(1);
    end

    draw_header();
    draw_table();
    draw_regime();
    reset_block();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #0.5;
      if ($urandom % 50_000 == 0) begin
        resets++;
        reset_block();
      end
      if (cycle % 5_000 == 0) draw_regime();
      draw_cycle();
      @(posedge clk);
    end

    // Drain: every open batch must post its status
    quiet = 1'b1;
    drained = 0;
    engine_en = '1;
    engine_quar = '0;
    while (u_env.u_check.open_r != '0 && drained < DRAIN_CYCLES) begin
      #0.5;
      draw_cycle();
      @(posedge clk);
      drained++;
    end

    $display(
        "tb_srch_job: %0d statuses, %0d of batches that took a slot, %0d aborted, %0d deadline",
        statuses, slot_statuses, aborted, deadlines);
    $display(
        "tb_srch_job: %0d dispatches, %0d records, %0d requeues, %0d results held, %0d flushes, %0d LLR errors",
        dispatches, records, requeues, held, flushes, llr_errors);
    $display("tb_srch_job: %0d resets, drained in %0d cycles", resets, drained);
    if (u_env.u_check.open_r != '0) begin
      $display("FAIL: batches %b still owe a status after the drain", u_env.u_check.open_r);
      $fatal(1);
    end
    if (slot_statuses == 0 || aborted == 0 || deadlines == 0 || requeues == 0 || held == 0 ||
        flushes == 0 || llr_errors == 0 || records == 0) begin
      $display("FAIL: aborts, deadlines, requeues, held results, flushes or LLR errors not reached");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
