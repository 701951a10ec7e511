// TESTS
class tb_tests;
  tb_env env;
  tb_rng rng;
  int passed;
  int failed;
  bit [AXI_ADDR_W-1:0] region;
  tb_batch none[$];

  function new(tb_env env, int seed);
    this.env = env;
    rng = new(64'(seed) + 64'd77);
    region = 40'h01_0000_0000;
  endfunction

  // BATCH BUILDERS
  function tb_batch new_batch();
    tb_batch b;
    b = new(0, 0, region);
    region += 40'h1_0000;
    return b;
  endfunction

  // Sizes, RNTIs and masks of a legal descriptor
  function void legal_header(tb_batch b, int sizes);
    int order[$];
    b.size_valid = '0;
    for (int s = 0; s < MAX_SIZES; s++) order.push_back(s);
    order.shuffle();
    for (int i = 0; i < sizes; i++) b.size_valid[order[i]] = 1'b1;
    // Payload sizes at the rule edges: the smallest and largest, the edges
    // of puncturing and shortening at AL 1 and 2, and a full AL 1 code
    for (int s = 0; s < MAX_SIZES; s++) begin
      int edges[7] = '{12, 23, 24, 70, 71, 84, 140};
      b.a[s] = 8'(rng.chance(30) ? edges[rng.range(0, 6)] : rng.range(DCI_A_MIN, DCI_A_MAX));
    end
    b.rnti_valid = '0;
    while (b.rnti_valid == '0) b.rnti_valid = MAX_RNTIS'(rng.next());
    for (int r = 0; r < MAX_RNTIS; r++) begin
      bit unique_value;
      unique_value = 1'b0;
      while (!unique_value) begin
        b.rnti[r] = RNTI_W'(rng.next());
        unique_value = 1'b1;
        for (int q = 0; q < r; q++) if (b.rnti[q] == b.rnti[r]) unique_value = 1'b0;
      end
    end
    for (int s = 0; s < MAX_SIZES; s++) begin
      b.rnti_mask[s] = '0;
      while (b.rnti_mask[s] == '0) b.rnti_mask[s] = MAX_RNTIS'(rng.next()) & b.rnti_valid;
    end
  endfunction

  // Candidates until the batch has exactly the given hypothesis count
  function void fill_candidates(tb_batch b, int count, int max_per_cand = 4);
    int made;
    made = 0;
    while (made < count) begin
      int al_code;
      bit [MAX_SIZES-1:0] fits;
      bit [MAX_SIZES-1:0] pick;
      int room;
      al_code = rng.range(0, 4);
      fits = '0;
      for (int s = 0; s < MAX_SIZES; s++) begin
        if (b.size_valid[s] && int'(b.a[s]) + DCI_CRC_LEN <= e_of(al_code)) fits[s] = 1'b1;
      end
      if (fits == '0) continue;
      room = count - made;
      if (room > max_per_cand) room = max_per_cand;
      pick = '0;
      while (pick == '0 || $countones(pick) > room) pick = MAX_SIZES'(rng.next()) & fits;
      b.add_candidate(al_code, pick, rng);
      made += $countones(pick);
    end
  endfunction

  function tb_batch legal_batch(int count, int sizes = 0);
    tb_batch b;
    b = new_batch();
    legal_header(b, (sizes == 0) ? rng.range(1, MAX_SIZES) : sizes);
    fill_candidates(b, count);
    b.pad_table(rng);
    b.expand();
    plan_events(b, 0, 0, 0, 300);
    b.plan_answers(rng, 30, 8, 20, 200);
    if (b.violations() != '0)
      $fatal(1, "tb_srch: legal batch builder broke rule %b", b.violations());
    return b;
  endfunction

  // Candidate events: percentages of LLR errors, staging errors and missing
  // candidates, and the spread of the event times.
  function void plan_events(tb_batch b, int llr_pct, int mem_pct, int walk_pct, int spread);
    foreach (b.cand_event[c]) begin
      int draw;
      draw = rng.range(0, 99);
      if (draw < llr_pct) b.cand_event[c] = EV_LLR;
      else if (draw < llr_pct + mem_pct) b.cand_event[c] = EV_MEM;
      else if (draw < llr_pct + mem_pct + walk_pct) b.cand_event[c] = EV_WALK;
      else b.cand_event[c] = EV_OK;
      b.cand_delay[c] = rng.range(0, spread);
    end
    b.walk_delay = 0;
    foreach (b.cand_event[c]) if (b.cand_event[c] == EV_WALK) b.walk_delay = spread + 50;
  endfunction

  // RUNNING
  task run_batches(tb_batch list[$], int timeout);
    longint start;
    foreach (list[i]) env.submit(list[i]);
    start = env.cycle;
    while (!env.quiet() && env.cycle - start < longint'(timeout)) @(negedge env.vif.clk);
    if (!env.quiet()) begin
      env.error($sformatf(
                "time-out after %0d cycles: %0d headers, %0d open batches, %0d events",
                timeout,
                env.hdr_q.size(),
                env.open_batches.size(),
                env.events.size()
                ));
      foreach (env.open_batches[seq]) begin
        tb_batch b;
        int left;
        b = env.open_batches[seq];
        left = 0;
        foreach (b.hyps[h]) if (b.hyps[h].records == 0) left++;
        $display("  open %0s: bound %0d slot %0d, %0d hyps without a record", b.describe(),
                 b.bound, b.slot, left);
      end
    end
    repeat (20) @(negedge env.vif.clk);
    env.final_checks();
  endtask

  task run(string name);
    int errors_before;
    errors_before = env.errors;
    $display("tb_srch: test %0s", name);
    case (name)
      "sizes": t_sizes();
      "illegal": t_illegal();
      "overlap": t_overlap();
      "engines": t_engines();
      "cand_et": t_cand_et();
      "deadline": t_deadline();
      "abort": t_abort();
      "llr_err": t_llr_err();
      "rank": t_rank();
      "wr_err": t_wr_err();
      "frz": t_frz();
      "reset": t_reset();
      "dup_crc": t_dup_crc();
      "flush_disp": t_flush_disp();
      "requeue": t_requeue();
      "requeue_stop": t_requeue_stop();
      default: env.error({"unknown test ", name});
    endcase
    if (env.errors == errors_before) begin
      passed++;
      $display("tb_srch: test %0s passed", name);
    end else begin
      failed++;
      $display("tb_srch: test %0s FAILED with %0d errors", name, env.errors - errors_before);
    end
  endtask

  task run_all();
    string names[$] = '{
        "sizes",
        "illegal",
        "overlap",
        "engines",
        "cand_et",
        "deadline",
        "abort",
        "llr_err",
        "rank",
        "wr_err",
        "frz",
        "reset",
        "dup_crc",
        "flush_disp",
        "requeue",
        "requeue_stop"
    };
    foreach (names[i]) run(names[i]);
  endtask

  // Outcome counts over the finished batches
  function int outcomes(fth_hyp_code_e code);
    int count;
    count = 0;
    foreach (env.finished[i]) begin
      foreach (env.finished[i].hyps[h]) begin
        if (env.finished[i].hyps[h].records != 0 && env.finished[i].hyps[h].rec0[3:0] == code)
          count++;
      end
    end
    return count;
  endfunction

  function int statuses(fth_job_code_e code);
    int count;
    count = 0;
    foreach (env.finished[i]) if (env.finished[i].status.code == code) count++;
    return count;
  endfunction

  // LEGAL BATCHES OF EVERY SIZE
  task t_sizes();
    tb_batch list[$];
    env.finished = {};
    for (int n = 1; n <= MAX_HYPS; n++) list.push_back(legal_batch(n));
    run_batches(list, 400000);
    env.check(env.finished.size() == MAX_HYPS, "sizes: not every batch finished");
    env.check(outcomes(HYP_DETECTED) > 0 && outcomes(HYP_MEM_ERROR) > 0, "sizes: outcome mix");
  endtask

  // EVERY LEGALITY RULE
  function tb_batch rule_batch(int rule);
    tb_batch b;
    b = new_batch();
    legal_header(b, 4);
    case (rule)
      0: begin  // CAND_COUNT of zero
        b.cand_count = 0;
      end
      1: begin  // CAND_COUNT above 64, table not read
        fill_candidates(b, 4);
        b.cand_count = 7'(rng.range(65, 127));
      end
      2: begin  // no hypothesis
        for (int c = 0; c < 5; c++) b.add_candidate(rng.range(0, 4), '0, rng);
        b.pad_table(rng);
      end
      3: begin  // 65 or more hypotheses
        b.size_valid = '1;
        for (int s = 0; s < MAX_SIZES; s++) b.a[s] = 8'(rng.range(DCI_A_MIN, 60));
        for (int c = 0; c < 17; c++) b.add_candidate(rng.range(2, 4), '1, rng);
        b.pad_table(rng);
      end
      4: begin  // A below 12
        fill_candidates(b, 6);
        b.a[rng.range(0, 3)] = 8'(rng.range(0, DCI_A_MIN - 1));
      end
      5: begin  // A above 140, on candidates of AL 16 so the code rate holds
        int size;
        fill_candidates(b, 6);
        size = rng.range(0, 3);
        b.a[size] = 8'(rng.range(DCI_A_MAX + 1, 255));
        foreach (b.table_entries[c])
        if (b.table_entries[c][10+size]) b.table_entries[c][2:0] = 3'd4;
      end
      6: begin  // a candidate enables a size that is not valid
        b.size_valid = 4'b0011;
        b.a[2] = 8'(DCI_A_MIN);
        b.a[3] = 8'(DCI_A_MIN);
        fill_candidates(b, 5);
        b.table_entries[rng.range(0, b.table_count()-1)][12+rng.range(0, 1)] = 1'b1;
      end
      7: begin  // level code above 4
        fill_candidates(b, 5);
        b.table_entries[rng.range(0, b.table_count()-1)][2:0] = 3'(rng.range(5, 7));
      end
      8: begin  // code rate above one
        b.a[0] = 8'(E_PER_CCE - DCI_CRC_LEN + 1);
        fill_candidates(b, 4);
        b.add_candidate(0, 4'b0001, rng);
        b.pad_table(rng);
      end
      9: begin  // repeated RNTI
        fill_candidates(b, 4);
        b.rnti_valid = 8'hff;
        b.rnti[rng.range(4, 7)] = b.rnti[rng.range(0, 3)];
      end
      10: begin  // zero RNTI mask on a valid size
        fill_candidates(b, 4);
        b.rnti_mask[rng.range(0, 3)] = '0;
      end
      11: begin  // mask selects an RNTI that is not valid
        fill_candidates(b, 4);
        b.rnti_valid = 8'h0f;
        b.rnti_mask[rng.range(0, 3)] = 8'h10 << rng.range(0, 3);
      end
      12: begin  // unaligned candidate table
        fill_candidates(b, 4);
        b.cand_addr[3:0] = 4'(rng.range(1, 15));
      end
      13: begin  // unaligned result buffer
        fill_candidates(b, 4);
        b.result_addr[3:0] = 4'(rng.range(1, 15));
      end
      14: begin  // descriptor or table read failed
        fill_candidates(b, 4);
        b.axi_err = 1'b1;
      end
      default: begin  // uncorrectable error in the table's landing buffer
        fill_candidates(b, 20);
        b.mem_err_beat = rng.range(0, (b.table_count() - 1) / 8);
      end
    endcase
    b.pad_table(rng);
    if (b.table_count() > 0) b.expand();
    return b;
  endfunction

  task t_illegal();
    tb_batch list[$];
    int fails;
    bit [8:0] rule_bits[14];
    rule_bits[0]  = (9'd1 << RULE_CAND_COUNT) | (9'd1 << RULE_HYP_COUNT);
    rule_bits[1]  = 9'd1 << RULE_CAND_COUNT;
    rule_bits[2]  = 9'd1 << RULE_HYP_COUNT;
    rule_bits[3]  = 9'd1 << RULE_HYP_COUNT;
    rule_bits[4]  = 9'd1 << RULE_SIZE_A;
    rule_bits[5]  = 9'd1 << RULE_SIZE_A;
    rule_bits[6]  = 9'd1 << RULE_CAND_SIZE;
    rule_bits[7]  = 9'd1 << RULE_CAND_AL;
    rule_bits[8]  = 9'd1 << RULE_CODE_RATE;
    rule_bits[9]  = 9'd1 << RULE_RNTI_REPEAT;
    rule_bits[10] = 9'd1 << RULE_MASK;
    rule_bits[11] = 9'd1 << RULE_MASK;
    rule_bits[12] = 9'd1 << RULE_ALIGN;
    rule_bits[13] = 9'd1 << RULE_ALIGN;
    env.finished  = {};
    for (int rule = 0; rule < 16; rule++) begin
      tb_batch bad;
      bad = rule_batch(rule);
      if (rule < 14 && bad.violations() != rule_bits[rule]) begin
        env.error($sformatf("illegal: case %0d breaks rules %b", rule, bad.violations()));
      end
      list.push_back(bad);
      list.push_back(legal_batch(rng.range(1, 12)));
    end
    run_batches(list, 200000);
    fails = statuses(JOB_ILLEGAL);
    env.check(fails == 14, $sformatf("illegal: %0d JOB_ILLEGAL statuses, expected 14", fails));
    env.check(statuses(JOB_AXI_ERROR) == 1 && statuses(JOB_MEM_ERROR) == 1, "illegal: read faults");
  endtask

  // TWO OVERLAPPING BATCHES
  // Each pair has an older batch whose candidates arrive in two bursts and a
  // younger one whose candidates arrive between them, so the younger batch
  // is dispatched in the older one's gap. The older batch of the last pair
  // reaches its deadline in the gap while the younger one runs on.
  task t_overlap();
    int switches;
    env.finished = {};
    switches = 0;
    for (int pair = 0; pair < 3; pair++) begin
      tb_batch list[$];
      bit [95:0] order[$];
      int last;
      for (int i = 0; i < 2; i++) begin
        tb_batch b;
        b = legal_batch(rng.range(24, 64));
        foreach (b.cand_delay[c]) begin
          if (i == 1) b.cand_delay[c] = rng.range(300, 500);
          else if (2 * c < b.cand_delay.size()) b.cand_delay[c] = rng.range(0, 100);
          else b.cand_delay[c] = rng.range(4000, 4200);
        end
        b.plan_answers(rng, 30, 0, 200, 900);
        list.push_back(b);
      end
      if (pair == 2) list[0].deadline = 32'(rng.range(2000, 3000));
      run_batches(list, 200000);

      foreach (list[i]) begin
        foreach (list[i].hyps[h]) begin
          if (list[i].hyps[h].dispatched) order.push_back({list[i].hyps[h].disp_cycle, 32'(i)});
        end
      end
      order.sort();
      last = -1;
      foreach (order[i]) begin
        if (last >= 0 && last != int'(order[i][31:0])) switches++;
        last = int'(order[i][31:0]);
      end
      if (pair == 2) begin
        env.check(list[0].status.code == JOB_DEADLINE, "overlap: older batch missed its deadline");
        env.check(list[1].status.code inside {JOB_OK, JOB_HYP_ERRORS} && !list[1].any_aborted(),
                  "overlap: younger batch hit by the older batch's deadline");
      end
    end
    env.check(switches >= 5, $sformatf(
              "overlap: only %0d changes of batch between dispatches", switches));
  endtask

  // ENGINE CHOICE: idle first, disabled and quarantined engines skipped
  task t_engines();
    tb_batch list  [$];
    longint  start;
    env.finished = {};
    env.second_frame_dispatches = 0;
    for (int i = 0; i < 8; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(8, 40));
      b.plan_answers(rng, 30, 5, 50, 600);
      list.push_back(b);
    end
    foreach (list[i]) env.submit(list[i]);
    start = env.cycle;
    while (!env.quiet() && env.cycle - start < 64'd300000) begin
      repeat (400) @(negedge env.vif.clk);
      env.engine_en   = MAX_ENGINES'(rng.range(1, 15));
      env.engine_quar = MAX_ENGINES'(rng.chance(30) ? rng.range(0, 15) : 0) & ~env.engine_en;
      if (rng.chance(30)) env.engine_quar = env.engine_en & ~(env.engine_en & -env.engine_en);
    end
    env.engine_en   = '1;
    env.engine_quar = '0;
    run_batches(none, 100000);
    env.check(env.second_frame_dispatches > 0, "engines: no second-frame dispatch happened");
  endtask

  // CANDIDATE-LEVEL EARLY TERMINATION
  task t_cand_et();
    tb_batch list[$];
    env.finished  = {};
    env.engine_en = 4'b0001;
    for (int i = 0; i < 6; i++) begin
      tb_batch b;
      b = new_batch();
      legal_header(b, 4);
      for (int s = 0; s < MAX_SIZES; s++) b.a[s] = 8'(rng.range(DCI_A_MIN, 80));
      fill_candidates(b, rng.range(16, 48));
      b.pad_table(rng);
      b.cand_et = (i != 5);
      b.expand();
      plan_events(b, 0, 0, 0, 100);
      b.plan_answers(rng, 50, 0, 50, 150);
      list.push_back(b);
    end
    run_batches(list, 400000);
    env.engine_en = '1;
    env.check(outcomes(HYP_SKIPPED) > 0, "cand_et: no hypothesis was skipped");
  endtask

  // DEADLINE WITH FRAMES IN FLIGHT
  task t_deadline();
    tb_batch list[$];
    env.finished = {};
    env.flushes = 0;
    env.early_pct = 50;
    env.end_delay_max = 300;
    env.load_max = 200;
    for (int i = 0; i < 6; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(16, 64));
      b.deadline = 32'(rng.range(200, 1500));
      plan_events(b, 0, 0, 0, 600);
      b.plan_answers(rng, 30, 0, 300, 1200);
      list.push_back(b);
    end
    list.push_back(legal_batch(10));
    run_batches(list, 300000);
    env.early_pct = 0;
    env.end_delay_max = 6;
    env.load_max = 40;
    env.check(statuses(JOB_DEADLINE) > 0, "deadline: no batch reached its deadline");
    env.check(outcomes(HYP_ABORTED) > 0 && env.flushes > 0, "deadline: nothing aborted or flushed");
  endtask

  // HOST ABORT UNDER LOAD
  task t_abort();
    tb_batch list  [$];
    longint  start;
    env.finished  = {};
    env.flushes   = 0;
    env.early_pct = 50;
    env.load_max  = 200;
    for (int i = 0; i < 8; i++) begin
      tb_batch b;
      b = legal_batch((i % 2 == 0) ? rng.range(16, 64) : rng.range(1, 4));
      plan_events(b, 0, 0, 0, 800);
      b.plan_answers(rng, 30, 0, 300, 1500);
      list.push_back(b);
    end
    foreach (list[i]) env.submit(list[i]);
    start = env.cycle;
    for (int k = 0; k < 4; k++) begin
      repeat (rng.range(600, 2500)) @(negedge env.vif.clk);
      env.abort_pending = 1'b1;
    end
    run_batches(none, 300000);

    // A frame flushed while its load still streams: the bank waits for the load
    begin
      tb_batch b;
      b = legal_batch(2);
      b.plan_answers(rng, 30, 0, 2000, 3000);
      env.early_pct = 100;
      env.load_min  = 300;
      env.load_max  = 400;
      env.submit(b);
      start = env.cycle;
      while (!b.hyps[0].dispatched && env.cycle - start < 64'd20000) @(negedge env.vif.clk);
      repeat (60) @(negedge env.vif.clk);
      env.abort_pending = 1'b1;
      run_batches(none, 100000);
      env.load_min = 4;
      env.check(b.status.code == JOB_ABORTED, "abort: batch with a streaming load not aborted");
    end
    env.early_pct = 0;
    env.end_delay_max = 6;
    env.load_max = 40;
    env.check(statuses(JOB_ABORTED) > 0, "abort: no batch carried JOB_ABORTED");
    env.check(outcomes(HYP_ABORTED) > 0 && env.flushes > 0, "abort: nothing aborted or flushed");
  endtask

  // LLR ERRORS
  task t_llr_err();
    tb_batch list[$];
    env.finished = {};
    env.end_delay_max = 400;
    for (int i = 0; i < 10; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(4, 64));
      plan_events(b, 15, 10, (i % 3 == 0) ? 15 : 0, 400);
      list.push_back(b);
    end
    run_batches(list, 300000);
    env.end_delay_max = 6;
    env.check(outcomes(HYP_LLR_ERROR) > 0 && outcomes(HYP_MEM_ERROR) > 0,
              "llr_err: no LLR or staging error outcome");
  endtask

  // RANKING TIES AND DUPLICATES
  task t_rank();
    tb_batch list[$];
    int dups;
    env.finished = {};
    for (int i = 0; i < 8; i++) begin
      tb_batch b;
      tb_hyp   first[MAX_SIZES];
      b = legal_batch(rng.range(8, 64));
      foreach (first[s]) first[s] = null;
      foreach (b.hyps[h]) begin
        tb_hyp hyp;
        hyp = b.hyps[h];
        b.set_answer(hyp, rng.chance(85) ? HYP_DETECTED : HYP_THRESHOLD, 100 * rng.range(1, 4),
                     rng);
        // Copies: whole, CRC and RNTI only (still a duplicate), payload and
        // RNTI only (not a duplicate)
        if (first[hyp.size] == null) first[hyp.size] = hyp;
        else if (rng.chance(60)) begin
          int kind;
          kind = rng.range(0, 2);
          if (kind != 1) hyp.crc = first[hyp.size].crc;
          if (kind != 2) hyp.payload = first[hyp.size].payload;
          hyp.rnti_idx = first[hyp.size].rnti_idx;
        end
      end
      list.push_back(b);
    end
    run_batches(list, 300000);
    dups = 0;
    foreach (list[i]) if (list[i].status_seen) dups += list[i].duplicates();
    env.check(dups > 0, "rank: no duplicate was ranked");
  endtask

  // RESULT WRITE ERRORS
  task t_wr_err();
    tb_batch list[$];
    env.finished = {};
    for (int i = 0; i < 6; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(2, 40));
      if (i % 3 == 0) b.wr_err_hyp = rng.range(0, b.hyps.size() - 1);
      if (i % 3 == 1) b.sum_err = 1'b1;
      list.push_back(b);
    end
    run_batches(list, 300000);
    env.check(statuses(JOB_AXI_ERROR) == 4, $sformatf(
              "wr_err: %0d JOB_AXI_ERROR statuses, expected 4", statuses(JOB_AXI_ERROR)));
  endtask

  // PROGRAM STORE REFUSALS AND COMPILE ERRORS
  task t_frz();
    tb_batch list[$];
    env.finished = {};
    env.refusals = 0;
    env.frz_slots = 3;
    env.cmp_err_pct = 15;
    env.miss_low = 2;
    env.miss_high = 12;
    for (int i = 0; i < 12; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(20, 64), 4);
      plan_events(b, 25, 10, 0, 300);
      list.push_back(b);
    end
    run_batches(list, 400000);
    env.frz_slots = NUM_PROG_SLOTS;
    env.cmp_err_pct = 0;
    env.miss_low = 20;
    env.miss_high = 120;
    env.check(env.refusals > 0, "frz: no compile was refused");
  endtask

  // RESET IN MID-TRAFFIC
  task t_reset();
    tb_batch list[$];
    env.finished = {};
    for (int i = 0; i < 4; i++) begin
      tb_batch b;
      b = legal_batch(rng.range(16, 64));
      b.plan_answers(rng, 30, 5, 100, 600);
      env.submit(b);
    end
    repeat (rng.range(1500, 3000)) @(negedge env.vif.clk);
    env.reset_for(rng.range(2, 6));
    env.finished = {};
    env.first_takes = 0;
    list.push_back(legal_batch(rng.range(1, 64)));
    list.push_back(legal_batch(rng.range(1, 64)));
    run_batches(list, 200000);
    env.check(env.first_takes == 1, "reset: no header shown in the first cycle after reset");
    env.check(env.finished.size() == 2, "reset: the batches after reset did not finish");
  endtask

  // DUPLICATES THAT DIFFER IN THE LAST PARITY BITS
  // Each batch has four detections whose results reach the unit one at a
  // time, in the order lead, X, Y, Z: a lead on another size, then X, then
  // Y and Z with X's A, RNTI index and payload. Forward rounds give Y the CRC
  // bits of X with the round's mask flipped and Z exactly those of X. Reverse
  // rounds give Y other low CRC bits and Z the mask flipped. The mask lies
  // in p_20 to p_23, the last four c' bits of every K.
  int dup_gap = 600;  // cycles between candidate events
  int stale_hits[2][4];  // rounds whose marks one stale bit changes

  function bit same_beats(tb_beat_t left[$], tb_beat_t right[$]);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) if (left[i] != right[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Duplicate mark of a hypothesis in a summary, -1 when it is not listed
  function int dup_mark(tb_beat_t beats[$], int index);
    if (beats.size() == 0) return -1;
    for (int i = 0; i < int'(beats[0][6:0]) && 1 + i / 4 < beats.size(); i++) begin
      bit [31:0] entry;
      entry = beats[1+i/4][32*(i%4)+:32];
      if (int'(entry[5:0]) == index) return int'(entry[6]);
    end
    return -1;
  endfunction

  // Entries in strictly ascending (metric, hypothesis index)
  function bit ranked(tb_beat_t beats[$]);
    bit [17:0] last;
    if (beats.size() == 0) return 1'b0;
    for (int i = 0; i < int'(beats[0][6:0]); i++) begin
      bit [31:0] entry;
      if (1 + i / 4 >= beats.size()) return 1'b0;
      entry = beats[1+i/4][32*(i%4)+:32];
      if (i > 0 && {entry[19:8], entry[5:0]} <= last) return 1'b0;
      last = {entry[19:8], entry[5:0]};
    end
    return 1'b1;
  endfunction

  // Expected summary if the CRC bits under stale were kept from the payload
  // result that reached the unit before, the first one keeping its own
  function void stale_summary(tb_batch b, bit [DCI_CRC_LEN-1:0] stale, output tb_beat_t beats[$]);
    tb_hyp order[$];
    bit [DCI_CRC_LEN-1:0] kept[$];
    foreach (b.hyps[h]) begin
      tb_hyp hyp;
      int pos;
      hyp = b.hyps[h];
      if (!hyp.returned || !has_payload(hyp.ret_code)) continue;
      pos = order.size();
      while (pos > 0 && order[pos-1].ret_cycle > hyp.ret_cycle) pos--;
      order.insert(pos, hyp);
    end
    foreach (order[i]) kept.push_back(order[i].crc);
    for (int i = 1; i < order.size(); i++) order[i].crc = (kept[i] & ~stale) | (kept[i-1] & stale);
    b.build_summary(beats);
    foreach (order[i]) order[i].crc = kept[i];
  endfunction

  task dup_round(bit reverse, bit [DCI_CRC_LEN-1:0] mask);
    bit [DCI_CRC_LEN-1:0] tail;
    tb_batch b;
    tb_batch list[$];
    tb_hyp role[4];  // lead, X, Y, Z
    int place[$];
    int sizes[$];
    int metric_x;
    int metric_z;
    int tie;
    int pattern[$];
    tb_beat_t want[$];
    tb_beat_t stale[$];
    bit intended;
    int mark_y;
    int mark_z;
    string name;

    tail = DCI_CRC_LEN'(4'hf) << 20;
    b = new_batch();
    legal_header(b, 2);
    for (int s = 0; s < MAX_SIZES; s++) if (b.size_valid[s]) sizes.push_back(s);
    sizes.shuffle();
    while (b.a[sizes[0]] == b.a[sizes[1]]) b.a[sizes[0]] = 8'(rng.range(DCI_A_MIN, DCI_A_MAX));

    // One hypothesis per candidate, roles in random table order
    place = '{0, 1, 2, 3};
    place.shuffle();
    for (int c = 0; c < 4; c++) begin
      int size;
      int low;
      size = (place[0] == c) ? sizes[0] : sizes[1];
      low  = 0;
      while (int'(b.a[size]) + DCI_CRC_LEN > e_of(low)) low++;
      b.add_candidate(rng.range(low, 4), MAX_SIZES'(1) << size, rng);
    end
    b.pad_table(rng);
    b.expand();
    foreach (role[r]) begin
      role[r] = b.hyps[place[r]];
      b.cand_delay[place[r]] = dup_gap * (r + 1);
      b.set_answer(role[r], HYP_DETECTED, 0, rng);
      role[r].delay = 50;
    end

    // Metrics below every threshold, Z worse than X, ties with Y
    metric_x = rng.range(0, 60);
    metric_z = metric_x + rng.range(1, 30);
    role[0].metric = rng.range(0, 99);
    role[1].metric = metric_x;
    tie = rng.range(0, 2);
    if (tie == 0) role[2].metric = metric_x;
    else if (tie == 1) role[2].metric = metric_z;
    else role[2].metric = rng.range(0, 99);
    role[3].metric = metric_z;

    // The lead matches X in p_20 to p_23, so X is the same under stale bits
    role[0].crc = (role[0].crc & ~tail) | (role[1].crc & tail);
    for (int r = 2; r < 4; r++) begin
      role[r].payload = role[1].payload;
      role[r].rnti_idx = role[1].rnti_idx;
      role[r].crc = role[1].crc;
    end
    if (!reverse) role[2].crc ^= mask;
    else begin
      role[2].crc ^= DCI_CRC_LEN'(rng.range(1, (1 << 20) - 1));
      role[3].crc ^= mask;
    end
    if (b.violations() != '0) $fatal(1, "tb_srch: dup_crc batch broke rule %b", b.violations());

    list.push_back(b);
    run_batches(list, 20000);
    name = $sformatf("dup_crc: %0s, mask %h on %0s", b.describe(), mask, reverse ? "Z" : "Y");
    env.check(b.status_seen, {name, ": no status"});
    if (!b.status_seen) return;

    // Arrival order and the place of p_20 to p_23 in c'
    foreach (role[r]) begin
      env.check(role[r].returned && role[r].ret_code == HYP_DETECTED, $sformatf(
                "%0s: %0s not returned as a detection", name, role[r].describe()));
      if (r > 0) begin
        env.check(role[r-1].ret_cycle < role[r].ret_cycle, $sformatf(
                  "%0s: result of role %0d at cycle %0d, role %0d at %0d",
                  name,
                  r - 1,
                  role[r-1].ret_cycle,
                  r,
                  role[r].ret_cycle
                  ));
      end
    end
    dci_pattern(role[1].k, pattern);
    for (int i = role[1].k - 4; i < role[1].k; i++) begin
      env.check(pattern[i] >= role[1].a + 20, $sformatf(
                "%0s: c'_%0d is c_%0d, not one of p_20 to p_23", name, i, pattern[i]));
    end

    // Expected and observed marks
    b.build_summary(want);
    intended = dup_mark(want, role[3].index) == int'(!reverse);
    for (int r = 0; r < 3; r++) if (dup_mark(want, role[r].index) != 0) intended = 1'b0;
    env.check(intended, {name, ": expected marks"});
    mark_y = dup_mark(b.summary, role[2].index);
    mark_z = dup_mark(b.summary, role[3].index);
    env.check(mark_z == int'(!reverse), $sformatf("%0s: Z mark %0d", name, mark_z));
    env.check(mark_y == 0, $sformatf("%0s: Y mark %0d", name, mark_y));
    env.check(ranked(b.summary), {name, ": summary not ranked by (metric, hypothesis index)"});

    // The marks must change with the round's bits or all of p_20 to p_23 stale
    stale_summary(b, mask, stale);
    env.check(!same_beats(stale, want), {name, ": marks unchanged with the masked bits stale"});
    stale_summary(b, tail, stale);
    env.check(!same_beats(stale, want), {name, ": marks unchanged with p_20 to p_23 stale"});
    for (int m = 0; m < 4; m++) begin
      stale_summary(b, DCI_CRC_LEN'(1) << (20 + m), stale);
      if (!same_beats(stale, want)) stale_hits[reverse][m]++;
    end
  endtask

  task t_dup_crc();
    bit [DCI_CRC_LEN-1:0] masks[$];
    env.finished = {};
    foreach (stale_hits[k, m]) stale_hits[k][m] = 0;
    for (int m = 20; m < 24; m++) masks.push_back(DCI_CRC_LEN'(1) << m);
    masks.push_back(DCI_CRC_LEN'(4'hf) << 20);
    masks.push_back(DCI_CRC_LEN'(rng.range(1, 15)) << 20);
    foreach (masks[i]) for (int kind = 0; kind < 2; kind++) dup_round(kind == 1, masks[i]);
    $display("tb_srch: dup_crc rounds changed by a stale p_20 to p_23, forward %0d %0d %0d %0d",
             stale_hits[0][0], stale_hits[0][1], stale_hits[0][2], stale_hits[0][3]);
    $display("tb_srch: dup_crc rounds changed by a stale p_20 to p_23, reverse %0d %0d %0d %0d",
             stale_hits[1][0], stale_hits[1][1], stale_hits[1][2], stale_hits[1][3]);
    for (int m = 0; m < 4; m++) begin
      env.check(stale_hits[0][m] > 0 && stale_hits[1][m] > 0, $sformatf(
                "dup_crc: p_%0d taken from the previous result changes no mark", 20 + m));
    end
    env.check(env.finished.size() == masks.size() * 2, "dup_crc: not every batch finished");
  endtask

  // FLUSH IN THE CYCLE AFTER A DISPATCH OF ITS SLOT
  // The host abort is raised in the cycle in which a hypothesis of the
  // batch is offered to an engine, so the flush meets a frame taken one
  // cycle before. That frame must be flushed and give exactly one record,
  // HYP_ABORTED. Rounds alternate between one open batch and two, with the
  // abort aimed at the younger batch's slot in the latter.
  task t_flush_disp();
    int met;
    met = 0;
    env.finished = {};
    for (int round = 0; round < 12; round++) begin
      tb_batch list   [$];
      tb_batch target;
      longint  start;
      bit      two;
      two = (round % 2 == 1);
      for (int i = 0; i < (two ? 2 : 1); i++) begin
        tb_batch b;
        b = legal_batch(rng.range(24, 64));
        plan_events(b, 0, 0, 0, 60);
        b.plan_answers(rng, 20, 0, 400, 900);
        list.push_back(b);
      end
      target = list[$];
      env.abort_dispatch_cycles = {};
      foreach (list[i]) env.submit(list[i]);
      start = env.cycle;

      // Wait until the target batch has dispatched a few hypotheses
      while (env.cycle - start < 64'd20000) begin
        int count;
        count = 0;
        foreach (target.hyps[h]) count += int'(target.hyps[h].dispatched);
        if (target.bound && count >= 2 + round % 5) break;
        @(negedge env.vif.clk);
      end
      env.abort_on_dispatch = two ? target.slot : -2;
      run_batches(none, 100000);
      env.abort_on_dispatch = -1;

      env.check(env.abort_dispatch_cycles.size() == 1, $sformatf(
                "flush_disp: round %0d, the abort met no dispatch", round));
      if (env.abort_dispatch_cycles.size() != 1) continue;
      foreach (list[i]) begin
        foreach (list[i].hyps[h]) begin
          tb_hyp hyp;
          hyp = list[i].hyps[h];
          if (!hyp.returned || hyp.disp_cycle != env.abort_dispatch_cycles[0]) continue;
          if (!list[i].abort_seen) continue;
          met++;
          env.check(hyp.ret_code == HYP_ABORTED && hyp.records == 1, $sformatf(
                    "flush_disp: %0s taken in the abort cycle %0d returned %0s with %0d records",
                    hyp.describe(),
                    hyp.disp_cycle,
                    hyp.ret_code.name(),
                    hyp.records
                    ));
          env.check(hyp.ret_cycle - hyp.disp_cycle <= 64 + 20, $sformatf(
                    "flush_disp: %0s ended %0d cycles after the abort",
                    hyp.describe(),
                    hyp.ret_cycle - hyp.disp_cycle
                    ));
        end
      end
      env.check(target.status_seen && target.status.code == JOB_ABORTED, $sformatf(
                "flush_disp: round %0d, %0s not aborted", round, target.describe()));
    end
    $display("tb_srch: flush_disp, %0d frames taken in the cycle of the abort", met);
    env.check(met >= 12, $sformatf("flush_disp: only %0d frames met the abort", met));
  endtask

  // REQUEUED RESULTS
  // Some dispatches are answered with requeue results, early in the decode
  // as a restart of the engine would. Each requeued hypothesis needs a
  // program use of its own before it goes out again, so the use count of
  // every program slot must end at zero. The second phase runs one engine,
  // so both of its frames are often requeued together, and the third adds
  // refused compiles.
  function void plan_requeues(tb_batch b, int percent, int twice_percent);
    foreach (b.hyps[h]) begin
      b.hyps[h].requeue_plan = 0;
      if (rng.chance(percent)) b.hyps[h].requeue_plan = rng.chance(twice_percent) ? 2 : 1;
    end
  endfunction

  task t_requeue();
    tb_batch list[$];
    int requeued;
    int both;
    env.finished = {};
    env.requeues = 0;
    env.both_requeued = 0;

    for (int phase = 0; phase < 3; phase++) begin
      list = {};
      if (phase == 1) env.engine_en = 4'b0100;
      if (phase == 2) begin
        env.engine_en   = '1;
        env.frz_slots   = 3;
        env.cmp_err_pct = 20;
        env.miss_low    = 2;
        env.miss_high   = 12;
      end
      for (int i = 0; i < 4; i++) begin
        tb_batch b;
        b = legal_batch(rng.range(8, 64), (phase == 2) ? 4 : 0);
        b.cand_et = (i == 3);
        b.plan_answers(rng, 30, 5, 60, 400);
        plan_requeues(b, (phase == 1) ? 60 : 25, 30);
        list.push_back(b);
      end
      run_batches(list, 400000);
    end
    env.engine_en   = '1;
    env.frz_slots   = NUM_PROG_SLOTS;
    env.cmp_err_pct = 0;
    env.miss_low    = 20;
    env.miss_high   = 120;

    requeued = 0;
    foreach (env.finished[i]) begin
      foreach (env.finished[i].hyps[h]) begin
        tb_hyp hyp;
        hyp = env.finished[i].hyps[h];
        if (hyp.requeues == 0) continue;
        requeued++;
        env.check(hyp.records == 1, $sformatf(
                  "requeue: %0s requeued %0d times has %0d records",
                  hyp.describe(),
                  hyp.requeues,
                  hyp.records
                  ));
      end
    end
    $display("tb_srch: requeue, %0d requeue results, %0d hypotheses requeued, %0d with both frames",
             env.requeues, requeued, env.both_requeued);
    env.check(env.requeues > 0 && requeued > 0, "requeue: no requeue result was taken");
    env.check(env.both_requeued > 0, "requeue: no engine had both frames requeued");
  endtask

  // REQUEUED HYPOTHESES WHEN THEIR SLOT STOPS
  // One engine with slow decodes keeps requeued hypotheses waiting. A host
  // abort, or the deadline, then ends the batch while some of them wait,
  // and they must resolve as HYP_ABORTED with no dispatch after the abort.
  task t_requeue_stop();
    int waiting_seen;
    int aborted_after;
    env.finished  = {};
    waiting_seen  = 0;
    aborted_after = 0;
    env.engine_en = 4'b0010;
    for (int round = 0; round < 6; round++) begin
      tb_batch b;
      longint start;
      bit use_deadline;
      use_deadline = (round % 2 == 1);
      b = legal_batch(rng.range(16, 48));
      plan_events(b, 0, 0, 0, 40);
      b.plan_answers(rng, 20, 0, 600, 1200);
      plan_requeues(b, 70, 20);
      if (use_deadline) b.deadline = 32'(rng.range(1500, 4000));
      env.submit(b);
      start = env.cycle;
      if (!use_deadline) begin
        // Abort once a requeued hypothesis is waiting
        while (env.cycle - start < 64'd50000) begin
          bit waiting;
          waiting = 1'b0;
          foreach (b.hyps[h]) begin
            if (b.hyps[h].requeues != 0 && !b.hyps[h].dispatched && b.hyps[h].records == 0)
              waiting = 1'b1;
          end
          if (waiting) break;
          @(negedge env.vif.clk);
        end
        repeat (rng.range(0, 3)) @(negedge env.vif.clk);
        env.abort_pending = 1'b1;
      end
      run_batches(none, 200000);

      foreach (b.hyps[h]) begin
        tb_hyp hyp;
        hyp = b.hyps[h];
        if (hyp.requeues != 0 && !hyp.dispatched) begin
          waiting_seen++;
          env.check(hyp.records == 1 && hyp.rec0[3:0] == HYP_ABORTED, $sformatf(
                    "requeue_stop: %0s requeued and never dispatched again, outcome %0d",
                    hyp.describe(),
                    hyp.rec0[3:0]
                    ));
          aborted_after++;
        end
      end
      env.check(b.status_seen && b.status.code == (use_deadline ? JOB_DEADLINE : JOB_ABORTED),
                $sformatf("requeue_stop: %0s ended with %0s", b.describe(), b.status.code.name()));
    end
    env.engine_en = '1;
    $display("tb_srch: requeue_stop, %0d requeued hypotheses resolved by the stop", aborted_after);
    env.check(waiting_seen > 0, "requeue_stop: no requeued hypothesis was waiting at a stop");
  endtask
endclass
