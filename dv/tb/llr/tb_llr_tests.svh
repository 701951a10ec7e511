// TESTS
class tb_llr_tests;
  // Longest load, request to last beat, with four engines on one bank. The
  // read order gives no bound of its own, so the limit is the latency budget
  // of the top level, as in fth_llr_pkg.
  localparam longint LOAD_BOUND = longint'(fth_llr_pkg::LOAD_BOUND);

  tb_env env;
  tb_llr_vif vif;
  tb_board board;
  tb_rng rng;
  int next_seq;

  // Batches left open from one test to the next
  int seq_a;
  int seq_c;

  function new(tb_env env);
    this.env = env;
    vif = env.vif;
    board = env.board;
    rng = env.rng;
  endfunction

  // CONTROL
  task automatic cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task automatic bind_batch(int seq, bit bound, int bank, int slot, int als[]);
    @(negedge vif.clk);
    vif.batch_valid = 1'b1;
    vif.batch = fth_llr_batch_t'({rng.next(), rng.next(), rng.next(), rng.next()});
    vif.batch.seq = BATCH_SEQ_W'(seq);
    vif.batch.bound = bound;
    vif.batch.bank = BANK_W'(bank);
    vif.batch.slot = SLOT_W'(slot);
    vif.batch.cand_count = CAND_CNT_W'(als.size());
    foreach (als[c]) vif.batch.al[c] = AL_W'(als[c]);
    do @(posedge vif.clk); while (!vif.batch_ready);
    @(negedge vif.clk);
    vif.batch_valid = 1'b0;
  endtask

  task automatic pulse_close(int bank);
    @(negedge vif.clk);
    vif.close_valid = 1'b1;
    vif.close_bank  = BANK_W'(bank);
    @(negedge vif.clk);
    vif.close_valid = 1'b0;
  endtask

  task automatic pulse_release(int bank);
    @(negedge vif.clk);
    vif.release_valid = 1'b1;
    vif.release_bank  = BANK_W'(bank);
    @(negedge vif.clk);
    vif.release_valid = 1'b0;
    env.drop_bank(bank);
  endtask

  task automatic pulse_restart();
    @(negedge vif.clk);
    vif.seq_restart = 1'b1;
    @(negedge vif.clk);
    vif.seq_restart = 1'b0;
  endtask

  // Stream sent, loads finished and every expected event seen
  task automatic wait_quiet(string label, int limit);
    int count;
    count = 0;
    while (!(env.stream.idle() && env.loads_idle() && board.settled()) && count < limit) begin
      @(posedge vif.clk);
      count++;
    end
    board.check(count < limit, $sformatf("%s: not quiet after %0d cycles", label, limit));
    cycles(40);
  endtask

  task automatic wait_loads(string label, int limit);
    int count;
    count = 0;
    while (!env.loads_idle() && count < limit) begin
      @(posedge vif.clk);
      count++;
    end
    board.check(count < limit, $sformatf("%s: loads still running after %0d cycles", label, limit));
  endtask

  task automatic wait_stream(string label, int limit);
    int count;
    count = 0;
    while (!env.stream.idle() && count < limit) begin
      @(posedge vif.clk);
      count++;
    end
    board.check(count < limit, $sformatf("%s: stream still busy after %0d cycles", label, limit));
  endtask

  function tb_cand make_cand(int bank, int cand, int al_code, real sigma = 1.0);
    tb_cand made;
    made = new(bank, cand, al_code, rng.noisy_llrs(e_of_code(al_code), sigma));
    return made;
  endfunction

  function int beats_of(int al_code);
    return (e_of_code(al_code) + LLR_LANES - 1) / LLR_LANES;
  endfunction

  function void plan_some(tb_cand cand, int count);
    int a_max;
    a_max = (cand.e - DCI_CRC_LEN < DCI_A_MAX) ? cand.e - DCI_CRC_LEN : DCI_A_MAX;
    repeat (count) cand.plan.push_back(rng.range(DCI_A_MIN, a_max));
  endfunction

  // RATE RECOVERY
  // Every legal K of every aggregation level, loaded by four engines while
  // the stream stalls at random.
  task automatic test_recovery();
    int als[] = '{0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 4};
    int order[$];
    tb_cand cands[$];

    seq_a = next_seq++;
    bind_batch(seq_a, 1'b1, 0, 0, als);
    foreach (als[c]) begin
      tb_cand cand;
      cand = make_cand(0, c, als[c]);
      // Extreme values make repeated sums reach -128 before the limit.
      if (c == 2 || c == 11) foreach (cand.llrs[k]) cand.llrs[k] = CH_MIN;
      if (c == 10) foreach (cand.llrs[k]) cand.llrs[k] = CH_MAX;
      cand.plan_all();
      env.add_cand(cand);
      board.expect_cand(0, 0, c, CAND_OK);
      cands.push_back(cand);
      order.push_back(c);
    end
    order.shuffle();
    env.stream.stall_percent = 30;
    foreach (order[k]) void'(env.stream.send(seq_a, order[k], cands[order[k]].llrs));
    wait_quiet("recovery", 400000);
    board.checkpoint("recovery");
  endtask

  // SEQUENCE RULES
  task automatic test_sequence();
    int seq_b;
    int als_b[] = '{1, 0, 2, 3, 4, 0};
    int als_c[] = '{2, 0, 1, 3, 0, 1, 4, 2};
    tb_cand b_cands[$];
    tb_cand c_cands[$];
    tb_cand repeat_copy;
    longint taken;
    int drops;
    int sent;

    // Ahead while the next batch is unbound: batch A ends, B's beats wait.
    seq_b = next_seq++;
    foreach (als_b[c]) begin
      b_cands.push_back(make_cand(1, c, als_b[c]));
      plan_some(b_cands[c], 3);
    end
    taken = env.stream.accepted;
    board.exp_end[0]++;
    env.stream.stall_percent = 10;
    void'(env.stream.send(seq_b, 0, b_cands[0].llrs));
    cycles(80);
    board.check(env.stream.accepted - taken <= 2 && !vif.tready && !env.stream.idle(), $sformatf(
                "sequence: unbound batch took %0d beats, TREADY %0d",
                env.stream.accepted - taken,
                vif.tready
                ));
    board.check(board.exp_end[0] == 0, "sequence: batch A did not end at an ahead beat");
    wait_loads("sequence", 20000);
    pulse_release(0);

    // Bound: B's beats flow. Candidate 3 is cut short, 4 and 5 never come.
    bind_batch(seq_b, 1'b1, 1, 1, als_b);
    for (int c = 0; c < 3; c++) begin
      env.add_cand(b_cands[c]);
      board.expect_cand(1, 1, c, CAND_OK);
      if (c != 0) void'(env.stream.send(seq_b, c, b_cands[c].llrs));
    end
    void'(env.stream.send(seq_b, 3, b_cands[3].llrs, SEND_CUT, 2));
    for (int c = 3; c < 6; c++) board.expect_cand(1, 1, c, CAND_LLR_ERROR);
    board.exp_errs += 3;
    board.exp_end[1]++;

    // Batch C is not bound yet, so its beats end B and then wait.
    seq_c = next_seq++;
    foreach (als_c[c]) c_cands.push_back(make_cand(0, c, als_c[c]));
    drops = 0;
    void'(env.stream.send(seq_c, 0, c_cands[0].llrs));
    sent = env.stream.send(seq_c, 1, c_cands[1].llrs, SEND_SHORT);
    drops += sent;
    board.expect_log(seq_c, 0, 1);
    sent = env.stream.send(seq_c, 2, c_cands[2].llrs, SEND_LONG);
    drops += sent;
    board.expect_log(seq_c, 0, 2);
    sent = env.stream.send(seq_c, 3, c_cands[3].llrs, SEND_LAST_KEEP);
    drops += sent;
    board.expect_log(seq_c, 0, 3);
    sent = env.stream.send(seq_c, 4, c_cands[4].llrs, SEND_MID_KEEP);
    drops += sent;
    board.expect_log(seq_c, 0, 4);
    sent = env.stream.send(seq_c, 5, c_cands[5].llrs, SEND_CUT, 3);
    drops += sent;
    board.expect_log(seq_c, 0, 5);
    void'(env.stream.send(seq_c, 6, c_cands[6].llrs));
    sent = env.stream.send(seq_c, 9, rng.noisy_llrs(e_of_code(0), 1.0));
    drops += sent;
    board.expect_log(seq_c, 0, 9);
    repeat_copy = make_cand(0, 0, als_c[0]);
    sent = env.stream.send(seq_c, 0, repeat_copy.llrs);
    drops += sent;
    board.expect_log(seq_c, 0, 0);
    void'(env.stream.send(seq_c, 7, c_cands[7].llrs));

    // Behind: beats of B and of A after both have ended
    drops += env.stream.send(seq_b, 0, rng.noisy_llrs(80, 1.0), SEND_CUT, 5);
    drops += env.stream.send(seq_a, 1, rng.noisy_llrs(48, 1.0), SEND_CUT, 3);

    foreach (c_cands[c]) begin
      fth_cand_status_e status;
      status = (c == 0 || c == 6 || c == 7) ? CAND_OK : CAND_LLR_ERROR;
      board.expect_cand(0, 0, c, status);
      if (status == CAND_OK) begin
        plan_some(c_cands[c], 4);
        env.add_cand(c_cands[c]);
      end
    end
    board.exp_errs += 7;
    board.exp_drops += longint'(drops);

    // Wait for B to end, then check that C's first beats are held.
    for (int count = 0; count < 20000 && !(board.exp_end[1] == 0); count++) cycles(1);
    board.check(board.exp_end[1] == 0, "sequence: batch B did not end at C's first beat");
    taken = env.stream.accepted;
    cycles(60);
    board.check(env.stream.accepted - taken <= 2 && !vif.tready, $sformatf(
                "sequence: unbound batch C took %0d beats", env.stream.accepted - taken));
    wait_loads("sequence", 20000);
    pulse_release(1);
    bind_batch(seq_c, 1'b1, 0, 0, als_c);
    wait_quiet("sequence", 100000);
    board.checkpoint("sequence");
  endtask

  // A batch that failed before a bank: its beats end C and are dropped.
  task automatic test_failed_batch();
    int seq_d;
    int als[] = '{0, 0};
    int sent;

    seq_d = next_seq++;
    bind_batch(seq_d, 1'b0, 1, 1, als);
    board.exp_end[0]++;
    sent = env.stream.send(seq_d, 0, rng.noisy_llrs(e_of_code(0), 1.0));
    sent += env.stream.send(seq_d, 1, rng.noisy_llrs(e_of_code(0), 1.0), SEND_CUT, 3);
    board.exp_drops += longint'(sent);
    wait_quiet("failed batch", 20000);
    board.checkpoint("failed batch");
    pulse_release(0);
  endtask

  // Close in mid-candidate: the rest of the batch is dropped.
  task automatic test_close();
    int seq_e;
    int als[] = '{3, 1, 4, 0};
    tb_cand cands[$];
    int sent;

    seq_e = next_seq++;
    bind_batch(seq_e, 1'b1, 1, 1, als);
    foreach (als[c]) cands.push_back(make_cand(1, c, als[c]));
    for (int c = 0; c < 2; c++) begin
      plan_some(cands[c], 4);
      env.add_cand(cands[c]);
      board.expect_cand(1, 1, c, CAND_OK);
      void'(env.stream.send(seq_e, c, cands[c].llrs));
    end
    void'(env.stream.send(seq_e, 2, cands[2].llrs, SEND_CUT, 20));
    wait_quiet("close", 20000);
    pulse_close(1);
    board.exp_end[1]++;
    cycles(4);
    sent = env.stream.send(seq_e, 2, rng.noisy_llrs(e_of_code(4) - 20 * LLR_LANES, 1.0));
    sent += env.stream.send(seq_e, 3, cands[3].llrs);
    board.exp_drops += longint'(sent);
    wait_quiet("close", 20000);
    board.checkpoint("close");
    pulse_release(1);
  endtask

  // A bound batch closed before its turn, and a full queue of batch outcomes.
  // Batch X fills bank 0, Y is bound to bank 1 and closed at once, Z1 to Z3
  // failed, and Z3 waits for room behind X.
  task automatic test_queue();
    int seq_x;
    int seq_y;
    int als_x[] = '{0, 1};
    int als_y[] = '{0};
    int none[] = '{0};
    tb_cand cands[$];
    bit z3_bound;
    int sent;

    seq_x = next_seq++;
    seq_y = next_seq++;
    bind_batch(seq_x, 1'b1, 0, 0, als_x);
    bind_batch(seq_y, 1'b1, 1, 1, als_y);
    pulse_close(1);
    bind_batch(next_seq++, 1'b0, 0, 0, none);
    bind_batch(next_seq++, 1'b0, 0, 0, none);
    z3_bound = 1'b0;
    fork
      begin
        bind_batch(seq_y + 3, 1'b0, 0, 0, none);
        z3_bound = 1'b1;
      end
    join_none
    next_seq++;
    cycles(30);
    board.check(!z3_bound, "queue: a fifth batch outcome was taken while four were queued");

    foreach (als_x[c]) begin
      cands.push_back(make_cand(0, c, als_x[c]));
      plan_some(cands[c], 4);
      env.add_cand(cands[c]);
      board.expect_cand(0, 0, c, CAND_OK);
      void'(env.stream.send(seq_x, c, cands[c].llrs));
    end
    board.exp_end[0]++;
    board.exp_end[1]++;
    sent = env.stream.send(seq_y, 0, rng.noisy_llrs(e_of_code(0), 1.0));
    sent += env.stream.send(seq_y + 2, 0, rng.noisy_llrs(e_of_code(0), 1.0));
    sent += env.stream.send(seq_y + 3, 0, rng.noisy_llrs(e_of_code(0), 1.0));
    board.exp_drops += longint'(sent);
    wait_quiet("queue", 20000);
    board.check(z3_bound, "queue: the fifth batch outcome was never taken");
    board.checkpoint("queue");
    pulse_release(0);
    pulse_release(1);
  endtask

  // INGEST RATE
  // Each level fills a bank at full rate while four engines load back to
  // back, first from the bank being filled and then from the other bank,
  // which holds the previous batch. A batch ends at the next one's first beat.
  function automatic void load_totals(output longint sum, output longint count);
    sum   = 0;
    count = 0;
    foreach (env.engines[j]) begin
      for (int n_log = 0; n_log <= DEC_LOG_N_MAX; n_log++) begin
        sum += env.engines[j].latency_sum[n_log];
        count += env.engines[j].latency_count[n_log];
      end
    end
  endfunction

  task automatic rate_pass(bit same_bank, output real rates[NUM_AL]);
    int bank;
    int prev_bank;
    tb_cand prev_cands[$];

    bank = 0;
    prev_bank = -1;
    for (int level = 0; level < NUM_AL; level++) begin
      int seq;
      int als[];
      tb_cand cands[$];
      longint sum_before;
      longint count_before;
      longint sum_after;
      longint count_after;

      seq = next_seq++;
      als = new[MAX_CANDS];
      foreach (als[c]) als[c] = level;
      bind_batch(seq, 1'b1, bank, level % 2, als);
      env.done = {};
      env.load_from = same_bank ? '{} : prev_cands;
      env.jobs_per_event = (level == NUM_AL - 1) ? 8 : 4;
      if (!same_bank && prev_cands.size() == 0) env.jobs_per_event = 0;
      foreach (als[c]) begin
        cands.push_back(make_cand(bank, c, level));
        env.add_cand(cands[c]);
        board.expect_cand(bank, level % 2, c, CAND_OK);
      end
      if (prev_bank >= 0) board.exp_end[prev_bank]++;
      env.stream.stall_percent = 0;
      env.stream.restart_count();
      load_totals(sum_before, count_before);
      foreach (cands[c]) void'(env.stream.send(seq, c, cands[c].llrs));
      wait_stream("rate", 100000);
      load_totals(sum_after, count_after);
      rates[level] = real'(env.stream.accepted) /
          real'(env.stream.last_cycle - env.stream.first_cycle + 1);
      $display(
          "tb_llr: ingest rate at AL %0d, loads from the %0s bank: %0.3f beats per cycle (%0d beats in %0d cycles)",
          al_of_code(level), same_bank ? "same" : "other", rates[level], env.stream.accepted,
          env.stream.last_cycle - env.stream.first_cycle + 1);
      if (count_after > count_before) begin
        $display(
            "tb_llr: loads that ended during that ingest: %0d, %0.1f cycles average from request to last beat",
            count_after - count_before,
            real'(sum_after - sum_before) / real'(count_after - count_before));
      end

      // The previous batch ended at this batch's first beat.
      wait_quiet("rate", 400000);
      if (prev_bank >= 0) pulse_release(prev_bank);
      prev_bank = bank;
      prev_cands = cands;
      bank = 1 - bank;
    end
    env.jobs_per_event = 0;
    env.load_from = {};
    pulse_close(prev_bank);
    board.exp_end[prev_bank]++;
    wait_quiet("rate", 1000);
    board.checkpoint("rate");
    pulse_release(prev_bank);
  endtask

  task automatic test_rates();
    real same[NUM_AL];
    real other[NUM_AL];
    real latency;

    rate_pass(1'b1, same);
    for (int level = 0; level < NUM_AL; level++) begin
      board.check(same[level] >= 1.0, $sformatf(
                  "rate: AL %0d ingest %0.3f beats per cycle beside loads of the same bank",
                  al_of_code(
                      level
                  ),
                  same[level]
                  ));
    end
    rate_pass(1'b0, other);
    for (int level = 0; level < NUM_AL; level++) begin
      board.check(other[level] >= 1.0, $sformatf(
                  "rate: AL %0d ingest %0.3f beats per cycle beside loads of the other bank",
                  al_of_code(
                      level
                  ),
                  other[level]
                  ));
    end

    for (int n_log = 7; n_log <= DEC_LOG_N_MAX; n_log++) begin
      longint sum;
      longint count;
      longint worst;
      sum   = 0;
      count = 0;
      worst = 0;
      foreach (env.engines[j]) begin
        sum += env.engines[j].latency_sum[n_log];
        count += env.engines[j].latency_count[n_log];
        if (env.engines[j].latency_max[n_log] > worst) worst = env.engines[j].latency_max[n_log];
      end
      if (count == 0) continue;
      latency = real'(sum) / real'(count);
      $display(
          "tb_llr: loads of N = %0d so far: %0d loads, %0.1f cycles average from request to last beat (worst %0d)",
          1 << n_log, count, latency, worst);
      board.check(
          worst <= LOAD_BOUND, $sformatf(
          "rate: a load of N = %0d took %0d cycles, bound %0d", 1 << n_log, worst, LOAD_BOUND));
    end
  endtask

  // LEVEL ORDER
  // Batches whose levels fall and rise from one candidate to the next, at
  // full rate while four engines load from the bank being filled. Apart from
  // the wait for its first beat, every batch must take one beat a cycle.
  function automatic llr_array_t repeat_levels(int pattern[], int count);
    llr_array_t levels;
    levels = new[count];
    foreach (levels[c]) levels[c] = pattern[c%pattern.size()];
    return levels;
  endfunction

  task automatic test_level_order();
    llr_array_t batches[$];
    string names[$];
    int bank;
    int prev_bank;
    longint worst;

    batches.push_back(repeat_levels('{4, 0, 4, 1, 3, 0}, 48));
    names.push_back("16, 1, 16, 2, 8, 1");
    batches.push_back(repeat_levels('{4, 0, 0, 0, 4, 1, 3, 0}, 64));
    names.push_back("16, 1, 1, 1, 16, 2, 8, 1");
    batches.push_back(repeat_levels('{4, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0}, 48));
    names.push_back("16 then eleven of 1");
    batches.push_back(repeat_levels('{3, 0, 2, 0, 1, 0, 4, 4, 0, 0, 1, 2}, 64));
    names.push_back("8, 1, 4, 1, 2, 1, 16, 16, 1, 1, 2, 4");
    begin
      llr_array_t levels;
      levels = new[MAX_CANDS];
      foreach (levels[c]) levels[c] = rng.range(0, NUM_AL - 1);
      batches.push_back(levels);
      names.push_back("random");
    end

    foreach (env.engines[j]) env.engines[j].latency_max = '{default: 0};
    bank = 0;
    prev_bank = -1;
    foreach (batches[k]) begin
      int seq;
      int als[];
      tb_cand cands[$];
      longint cycles_taken;

      seq = next_seq++;
      als = batches[k];
      bind_batch(seq, 1'b1, bank, bank, als);
      env.done = {};
      env.load_from = {};
      env.jobs_per_event = 4;
      foreach (als[c]) begin
        cands.push_back(make_cand(bank, c, als[c]));
        env.add_cand(cands[c]);
        board.expect_cand(bank, bank, c, CAND_OK);
      end
      if (prev_bank >= 0) board.exp_end[prev_bank]++;
      env.stream.stall_percent = 0;
      env.stream.restart_count();
      foreach (cands[c]) void'(env.stream.send(seq, c, cands[c].llrs));
      wait_stream("level order", 100000);
      cycles_taken = env.stream.last_cycle - env.stream.first_cycle + 1;
      $display("tb_llr: ingest of levels %s: %0d beats in %0d cycles", names[k],
               env.stream.accepted, cycles_taken);
      board.check(env.stream.accepted == cycles_taken, $sformatf(
                  "level order: levels %s took %0d beats in %0d cycles",
                  names[k],
                  env.stream.accepted,
                  cycles_taken
                  ));
      wait_quiet("level order", 400000);
      if (prev_bank >= 0) pulse_release(prev_bank);
      prev_bank = bank;
      bank = 1 - bank;
    end
    env.jobs_per_event = 0;
    worst = 0;
    foreach (env.engines[j]) begin
      foreach (env.engines[j].latency_max[n_log]) begin
        if (env.engines[j].latency_max[n_log] > worst) worst = env.engines[j].latency_max[n_log];
      end
    end
    $display("tb_llr: loads during those ingests: %0d cycles at most from request to last beat",
             worst);
    board.check(worst <= LOAD_BOUND, $sformatf(
                "level order: a load took %0d cycles, bound %0d", worst, LOAD_BOUND));
    pulse_close(prev_bank);
    board.exp_end[prev_bank]++;
    wait_quiet("level order", 1000);
    board.checkpoint("level order");
    pulse_release(prev_bank);
  endtask

  // BIT FLIPS
  task automatic flip(int bank, int cand, int word, int bit_index);
    @(negedge vif.clk);
    vif.door_bank = bank;
    vif.door_addr = cand * CAND_WORDS + word;
    vif.door_bit = bit_index;
    vif.door_toggle = ~vif.door_toggle;
    @(negedge vif.clk);
  endtask

  // Single flips in one word of every sub-bank and double flips in another,
  // then loads whose error beats come from the model's rate-matching index
  task automatic flip_bank(int bank);
    int seq;
    int als[] = '{3, 0, 1};
    int plans[3][2] = '{'{40, 100}, '{20, 30}, '{60, 80}};
    tb_cand cands[$];
    longint corr_before;
    longint uncorr_before;
    int data_bit;

    seq = next_seq++;
    bind_batch(seq, 1'b1, bank, bank, als);
    foreach (als[c]) begin
      cands.push_back(make_cand(bank, c, als[c]));
      board.expect_cand(bank, bank, c, CAND_OK);
      void'(env.stream.send(seq, c, cands[c].llrs));
    end
    wait_quiet("bit flip", 20000);

    corr_before   = board.ecc_corr;
    uncorr_before = board.ecc_uncorr;
    // Words 8 to 15 of candidate 0 cover the eight sub-banks with single
    // flips, and words 24 to 31 with double flips.
    for (int word = 8; word < 16; word++) flip(bank, 0, word, rng.range(0, LLR_DATA_W - 1));
    for (int word = 24; word < 32; word++) begin
      data_bit = rng.range(0, LLR_DATA_W - 2);
      flip(bank, 0, word, data_bit);
      flip(bank, 0, word, data_bit + 1);
      cands[0].bad_words.push_back(word);
    end
    data_bit = rng.range(0, LLR_DATA_W - 2);
    flip(bank, 1, 2, data_bit);
    flip(bank, 1, 2, data_bit + 1);
    cands[1].bad_words.push_back(2);
    flip(bank, 2, 3, rng.range(0, LLR_DATA_W - 1));
    flip(bank, 2, 4, rng.range(0, LLR_DATA_W - 1));
    foreach (cands[c]) begin
      for (int k = 0; k < 2; k++) env.pool.push_back(env.make_job(cands[c], plans[c][k]));
    end
    wait_quiet("bit flip", 20000);
    // Loads of one word in the same cycle share the read, so a word may be
    // counted once.
    board.check(
        board.ecc_corr >= corr_before + 8, $sformatf(
        "bit flip: bank %0d counted %0d corrected errors", bank, board.ecc_corr - corr_before));
    board.check(board.ecc_uncorr > uncorr_before, $sformatf(
                "bit flip: bank %0d counted no uncorrectable error", bank));
    pulse_close(bank);
    board.exp_end[bank]++;
    wait_quiet("bit flip", 1000);
    pulse_release(bank);
  endtask

  task automatic test_bitflip();
    int seq;
    tb_cand cands[$];
    longint corr_before;
    longint uncorr_before;

    flip_bank(0);
    flip_bank(1);

    // Staging flips while an AL 16 candidate accumulates: a double flip in
    // word 5 fails candidate 3, a single flip in word 7 of candidate 4 is
    // corrected. Both words are read back by beats 37 and 39.
    begin
      int stage_als[] = '{3, 0, 1, 4, 4};
      longint base;
      seq = next_seq++;
      bind_batch(seq, 1'b1, 0, 0, stage_als);
      cands = {};
      for (int c = 3; c < 5; c++) begin
        cands.push_back(make_cand(0, c, stage_als[c]));
        if (c == 4) begin
          plan_some(cands[c-3], 4);
          env.add_cand(cands[c-3]);
        end
        board.expect_cand(0, 0, c, (c == 3) ? CAND_MEM_ERROR : CAND_OK);
      end
      corr_before = board.ecc_corr;
      uncorr_before = board.ecc_uncorr;
      env.stream.stall_percent = 0;
      for (int k = 0; k < 2; k++) begin
        base = env.stream.accepted;
        void'(env.stream.send(seq, k + 3, cands[k].llrs));
        while (env.stream.accepted < base + 12) cycles(1);
        @(negedge vif.clk);
        vif.door_bank = 0;
        vif.stage_word = (k == 0) ? 5 : 7;
        vif.stage_bit = rng.range(0, LLR_DATA_W - 2);
        vif.stage_toggle = ~vif.stage_toggle;
        if (k == 0) begin
          @(negedge vif.clk);
          vif.stage_bit = vif.stage_bit + 1;
          vif.stage_toggle = ~vif.stage_toggle;
        end
        wait_stream("bit flip", 2000);
      end
      wait_quiet("bit flip", 20000);
      board.check(board.ecc_corr > corr_before, "bit flip: no corrected staging error counted");
      board.check(board.ecc_uncorr > uncorr_before,
                  "bit flip: no uncorrectable staging error counted");
    end
    pulse_close(0);
    board.exp_end[0]++;
    wait_quiet("bit flip", 1000);
    board.checkpoint("bit flip");
    pulse_release(0);
  endtask

  // LOAD LATENCY
  // One load at a time for each mother code size, then four siblings of one
  // code at once, which share every bank read.
  task automatic test_load_alone();
    int seq;
    int als[] = '{0, 1, 3};
    int sizes[] = '{20, 60, 100};
    tb_cand cands[$];

    seq = next_seq++;
    bind_batch(seq, 1'b1, 1, 1, als);
    foreach (als[c]) begin
      cands.push_back(make_cand(1, c, als[c]));
      board.expect_cand(1, 1, c, CAND_OK);
      void'(env.stream.send(seq, c, cands[c].llrs));
    end
    wait_quiet("load alone", 20000);
    foreach (cands[c]) begin
      longint alone;
      longint together;
      int n;
      foreach (env.engines[j]) env.engines[j].last_latency = 0;
      env.pool.push_back(env.make_job(cands[c], sizes[c]));
      wait_loads("load alone", 2000);
      alone = 0;
      foreach (env.engines[j])
      if (env.engines[j].last_latency > alone) alone = env.engines[j].last_latency;
      foreach (env.engines[j]) env.engines[j].last_latency = 0;
      // Siblings ask one cycle apart, as dispatch would send them.
      foreach (env.engines[j]) begin
        env.engines[j].delay = j;
        env.engines[j].delay_max = 0;
      end
      repeat (MAX_ENGINES) env.pool.push_back(env.make_job(cands[c], sizes[c]));
      wait_loads("load alone", 2000);
      together = 0;
      foreach (env.engines[j]) begin
        if (env.engines[j].last_latency > together) together = env.engines[j].last_latency;
      end
      foreach (env.engines[j]) env.engines[j].delay_max = 3;
      n = env.code_of(sizes[c], cands[c].e).n;
      $display(
          "tb_llr: load of N = %0d alone: %0d cycles from request to last beat (%0.2f LLRs per cycle), four siblings: %0d cycles each at most",
          n, alone, real'(n) / real'(alone), together);
      board.check(together <= alone + longint'(MAX_ENGINES), $sformatf(
                  "load alone: four sibling loads took %0d cycles, one took %0d", together, alone));
    end
    pulse_close(1);
    board.exp_end[1]++;
    wait_quiet("load alone", 1000);
    board.checkpoint("load alone");
    pulse_release(1);
  endtask

  // FOUR LOADS OF ONE BANK
  // Four engines load four different AL 8 and AL 16 candidates of one bank,
  // asking in consecutive cycles and in one cycle, first with the bank idle
  // and then while the stream fills further candidates of the same bank.
  // Each load must end within LOAD_BOUND cycles of its request.
  task automatic four_loads(tb_cand cands[$], int spacing, output longint worst);
    foreach (env.engines[j]) begin
      env.engines[j].last_latency = 0;
      env.engines[j].delay = j * spacing;
      env.engines[j].delay_max = 0;
    end
    for (int j = 0; j < MAX_ENGINES; j++) env.pool.push_back(env.make_job(cands[j], DCI_A_MAX));
    wait_loads("four loads", 2000);
    worst = 0;
    foreach (env.engines[j]) begin
      if (env.engines[j].last_latency > worst) worst = env.engines[j].last_latency;
      env.engines[j].delay_max = 3;
    end
  endtask

  task automatic test_load_four();
    int seq;
    int als[];
    tb_cand cands[$];
    tb_cand filling[$];
    longint worst;
    longint idle_worst[2];
    longint busy_worst[2];
    int rounds;

    // Candidates 0 to 3 are loaded, 4 to 63 are AL 4 and AL 2 candidates
    // that keep the stream busy during the second part.
    als = new[MAX_CANDS];
    foreach (als[c]) als[c] = (c < 4) ? ((c % 2 == 0) ? 3 : 4) : ((c % 3 == 0) ? 1 : 2);
    seq = next_seq++;
    bind_batch(seq, 1'b1, 0, 0, als);
    foreach (als[c]) begin
      tb_cand cand;
      cand = make_cand(0, c, als[c]);
      board.expect_cand(0, 0, c, CAND_OK);
      if (c < 4) cands.push_back(cand);
      else filling.push_back(cand);
    end
    env.stream.stall_percent = 0;
    foreach (cands[c]) void'(env.stream.send(seq, c, cands[c].llrs));
    wait_stream("four loads", 2000);
    for (int c = 0; c < 4; c++) begin
      while (board.exp_status.exists(c)) cycles(1);
    end

    for (int spacing = 0; spacing < 2; spacing++) begin
      four_loads(cands, 1 - spacing, idle_worst[spacing]);
    end

    foreach (filling[c]) void'(env.stream.send(seq, c + 4, filling[c].llrs));
    cycles(20);
    busy_worst = '{default: 0};
    rounds = 0;
    while (!env.stream.idle() && env.stream.queue.size() > 200) begin
      four_loads(cands, rounds % 2, worst);
      if (worst > busy_worst[rounds%2]) busy_worst[rounds%2] = worst;
      rounds++;
    end
    $display(
        "tb_llr: four loads of four candidates of one bank, request to last beat: %0d cycles at most asked in consecutive cycles, %0d in one cycle; while the bank fills (%0d rounds): %0d in consecutive cycles, %0d in one cycle",
        idle_worst[0], idle_worst[1], rounds, busy_worst[1], busy_worst[0]);
    board.check(idle_worst[0] <= LOAD_BOUND && idle_worst[1] <= LOAD_BOUND, $sformatf(
                "four loads: %0d and %0d cycles with the bank idle, bound %0d",
                idle_worst[0],
                idle_worst[1],
                LOAD_BOUND
                ));
    board.check(rounds >= 10 && busy_worst[0] <= LOAD_BOUND && busy_worst[1] <= LOAD_BOUND,
                $sformatf(
                "four loads: %0d rounds, %0d and %0d cycles while the bank fills, bound %0d",
                rounds,
                busy_worst[0],
                busy_worst[1],
                LOAD_BOUND
                ));
    wait_quiet("four loads", 20000);
    pulse_close(0);
    board.exp_end[0]++;
    wait_quiet("four loads", 1000);
    board.checkpoint("four loads");
    pulse_release(0);
  endtask

  // WRITE CLASH
  // Four AL 16 loads of bank 0 at N = 512, asked by ports 0, 3, 1 and 2 in
  // cycles 6, 6, 7 and 10, while an AL 4 and then an AL 1 candidate land
  // with idle cycles between their writes. The string gives the sub-bank of
  // the write in cycles -4 to 59, and the read turn is at port 2 in cycle 0.
  // Natural sub-blocks 8 to 15 sit in even sub-banks and 16 to 23 in odd
  // ones, so four windows in step want every free sub-bank of one parity.
  // The same stimulus also runs with the writes shifted by up to two cycles
  // and with every other turn.
  localparam string CLASH_WRITES = "01234..5.67..01234567012345..670120.1........23...4........5...6";
  localparam int CLASH_FROM = -4;
  localparam int CLASH_PORTS[MAX_ENGINES] = '{0, 3, 1, 2};
  localparam int CLASH_ASKS[MAX_ENGINES] = '{6, 6, 7, 10};
  localparam int CLASH_FILL[2] = '{2, 0};  // AL 4, AL 1
  localparam int CLASH_TURN = 2;
  localparam int CLASH_SHIFT = 2;
  localparam int CLASH_LEAD = 20;  // cycles from setup to cycle 0
  localparam int WRITE_DELAY = 4;  // beat taken to bank write

  // TURN ORDER
  // Four loads in step, asked in cycle 6 by ports 0 to 3, want the same
  // sub-banks. Equal loads go in turn order, and the turn is at port 0 in
  // cycle 6, so port 0 chooses last among them in cycle 7. Among the writes
  // of an AL 1 and then an AL 4 candidate, one takes sub-bank 0 in the cycle
  // of the turn of port 0 in which its sub-block 8 waits.
  localparam string TURN_WRITES = "01234560123456701..2345..67.012...3..4..5.6.7...01...2";
  localparam int TURN_FROM = -9;
  localparam int TURN_PORTS[MAX_ENGINES] = '{0, 1, 2, 3};
  localparam int TURN_ASKS[MAX_ENGINES] = '{6, 6, 6, 6};
  localparam int TURN_FILL[2] = '{0, 2};  // AL 1, AL 4
  localparam int TURN_TURN = 2;

  // One round of a directed load case. The fill candidates land with the
  // writes of the string, which starts in cycle FROM, and each port asks in
  // its cycle.
  task automatic clash_round(int seq, tb_cand loaded[$], tb_cand fill[$], string pattern, int from,
                             int ports[MAX_ENGINES], int asks[MAX_ENGINES], int shift, int turn,
                             output longint latency[MAX_ENGINES], output string writes);
    int write_cycles[$];
    int start;

    for (int c = 0; c < pattern.len(); c++) begin
      if (pattern[c] != ".") write_cycles.push_back(from + c + shift);
    end

    // The turn in cycle 0 follows from the turn seen now.
    do @(negedge vif.clk); while (vif.load_turn != (turn + 3 * (CLASH_LEAD + 1)) % MAX_ENGINES);
    @(posedge vif.clk);
    start = write_cycles[0] - WRITE_DELAY + CLASH_LEAD;
    env.stream.gap_left = start;
    for (int b = 1; b < write_cycles.size(); b++) begin
      env.stream.gaps.push_back(write_cycles[b] - write_cycles[b-1] - 1);
    end
    foreach (fill[f]) void'(env.stream.send(seq, fill[f].cand, fill[f].llrs));
    foreach (ports[j]) begin
      env.engines[ports[j]].last_latency = 0;
      env.engines[ports[j]].delay = asks[j] + CLASH_LEAD;
      env.engines[ports[j]].delay_max = 0;
      env.engines[ports[j]].own.push_back(env.make_job(loaded[j], DCI_A_MAX));
    end

    // Writes of bank 0 from cycle FROM, one cycle after they are known
    writes = "";
    for (int c = -CLASH_LEAD; c < from + pattern.len(); c++) begin
      @(negedge vif.clk);
      if (c >= from - 1 && c < from + pattern.len() - 1) begin
        if (vif.wr_next == '0) writes = {writes, "."};
        else writes = {writes, $sformatf("%0d", $clog2(vif.wr_next))};
      end
    end
    wait_loads("directed loads", 2000);
    wait_stream("directed loads", 2000);
    foreach (env.engines[j]) begin
      latency[j] = env.engines[j].last_latency;
      env.engines[j].delay_max = 3;
    end
  endtask

  // Four AL 16 candidates to load, then two fill candidates for each of
  // the 20 rounds of writes shifted by up to two cycles and every turn.
  task automatic directed_loads(string label, string pattern, int from, int ports[MAX_ENGINES],
                                int asks[MAX_ENGINES], int fill_als[2], int nominal_turn,
                                output longint nominal[MAX_ENGINES], output longint worst,
                                output int rounds);
    int seq;
    int als[];
    tb_cand loaded[$];
    tb_cand fill[$];
    longint latency[MAX_ENGINES];
    longint round_worst;
    string writes;
    string nominal_writes;

    als = new[4 + 2 * (2 * CLASH_SHIFT + 1) * MAX_ENGINES];
    foreach (als[c]) als[c] = (c < 4) ? 4 : fill_als[c%2];
    seq = next_seq++;
    bind_batch(seq, 1'b1, 0, 0, als);
    foreach (als[c]) begin
      board.expect_cand(0, 0, c, CAND_OK);
      if (c < 4) loaded.push_back(make_cand(0, c, als[c]));
      else fill.push_back(make_cand(0, c, als[c]));
    end
    env.stream.stall_percent = 0;
    foreach (loaded[c]) void'(env.stream.send(seq, c, loaded[c].llrs));
    wait_stream(label, 2000);
    for (int c = 0; c < 4; c++) begin
      while (board.exp_status.exists(c)) cycles(1);
    end

    worst  = 0;
    rounds = 0;
    for (int shift = -CLASH_SHIFT; shift <= CLASH_SHIFT; shift++) begin
      for (int turn = 0; turn < MAX_ENGINES; turn++) begin
        tb_cand pair[$];
        pair = {fill[2*rounds], fill[2*rounds+1]};
        clash_round(seq, loaded, pair, pattern, from, ports, asks, shift, turn, latency, writes);
        rounds++;
        round_worst = 0;
        foreach (latency[j]) if (latency[j] > round_worst) round_worst = latency[j];
        if (round_worst > worst) worst = round_worst;
        if (shift == 0 && turn == nominal_turn) begin
          nominal = latency;
          nominal_writes = writes;
        end
        board.check(round_worst <= LOAD_BOUND, $sformatf(
                    "%s: writes shifted %0d, turn %0d: loads of ports 0 to 3 took %0d, %0d, %0d and %0d cycles, bound %0d",
                    label,
                    shift,
                    turn,
                    latency[0],
                    latency[1],
                    latency[2],
                    latency[3],
                    LOAD_BOUND
                    ));
      end
    end
    $display("tb_llr: %s, bank 0 writes from cycle %0d %s", label, from, nominal_writes);
    board.check(nominal_writes == pattern, $sformatf(
                "%s: bank 0 writes %s, wanted %s", label, nominal_writes, pattern));
    wait_quiet(label, 20000);
    pulse_close(0);
    board.exp_end[0]++;
    wait_quiet(label, 1000);
    board.checkpoint(label);
    pulse_release(0);
  endtask

  task automatic test_load_clash();
    longint nominal[MAX_ENGINES];
    longint worst;
    int rounds;

    directed_loads("write clash", CLASH_WRITES, CLASH_FROM, CLASH_PORTS, CLASH_ASKS, CLASH_FILL,
                   CLASH_TURN, nominal, worst, rounds);
    $display(
        "tb_llr: write clash, loads of ports 0 to 3: %0d, %0d, %0d and %0d cycles; %0d at most over %0d rounds of shifted writes and turns",
        nominal[0], nominal[1], nominal[2], nominal[3], worst, rounds);
  endtask

  task automatic test_load_turn();
    longint nominal[MAX_ENGINES];
    longint worst;
    int rounds;

    directed_loads("turn order", TURN_WRITES, TURN_FROM, TURN_PORTS, TURN_ASKS, TURN_FILL,
                   TURN_TURN, nominal, worst, rounds);
    $display(
        "tb_llr: turn order, loads of ports 0 to 3: %0d, %0d, %0d and %0d cycles; %0d at most over %0d rounds of shifted writes and turns; budget %0d",
        nominal[0], nominal[1], nominal[2], nominal[3], worst, rounds, LOAD_BOUND);
  endtask

  // RANDOM FOUR LOADS
  // In every round four AL 8 or AL 16 loads of bank 0 at N = 512 are asked
  // by the ports in a random order and at random offsets, while one to three
  // candidates of every level stream into the same bank with random idle
  // cycles between beats.
  localparam int RANDOM_BATCHES = 6;

  task automatic test_load_random();
    longint worst;
    int rounds;

    worst = 0;
    rounds = 0;
    env.stream.stall_percent = 0;
    for (int batch = 0; batch < RANDOM_BATCHES; batch++) begin
      int seq;
      int als[];
      tb_cand loaded[$];
      int next;

      als = new[MAX_CANDS];
      foreach (als[c]) als[c] = (c < 4) ? rng.range(3, 4) : rng.range(0, NUM_AL - 1);
      seq = next_seq++;
      bind_batch(seq, 1'b1, 0, 0, als);
      for (int c = 0; c < 4; c++) begin
        loaded.push_back(make_cand(0, c, als[c]));
        board.expect_cand(0, 0, c, CAND_OK);
        void'(env.stream.send(seq, c, loaded[c].llrs));
      end
      wait_stream("random loads", 2000);
      for (int c = 0; c < 4; c++) begin
        while (board.exp_status.exists(c)) cycles(1);
      end

      next = 4;
      while (next < MAX_CANDS) begin
        int order [MAX_ENGINES];
        int count;

        // Stream
        @(posedge vif.clk);
        count = rng.range(1, 3);
        env.stream.gap_left = rng.range(0, 24);
        for (int k = 0; k < count && next < MAX_CANDS; k++) begin
          tb_cand cand;
          int beats;
          cand = make_cand(0, next, als[next]);
          board.expect_cand(0, 0, next, CAND_OK);
          beats = env.stream.send(seq, next, cand.llrs);
          repeat (beats) env.stream.gaps.push_back(rng.chance(50) ? 0 : rng.range(1, 6));
          next++;
        end

        // Loads
        foreach (order[j]) order[j] = j;
        order.shuffle();
        foreach (order[j]) begin
          env.engines[order[j]].last_latency = 0;
          env.engines[order[j]].delay = rng.range(0, 16);
          env.engines[order[j]].delay_max = 0;
          env.engines[order[j]].own.push_back(env.make_job(loaded[j], DCI_A_MAX));
        end
        wait_loads("random loads", 2000);
        foreach (env.engines[j]) begin
          if (env.engines[j].last_latency > worst) worst = env.engines[j].last_latency;
          env.engines[j].delay_max = 3;
        end
        wait_stream("random loads", 4000);
        env.stream.gaps = {};
        rounds++;
      end
      wait_quiet("random loads", 20000);
      pulse_close(0);
      board.exp_end[0]++;
      wait_quiet("random loads", 1000);
      board.checkpoint("random loads");
      pulse_release(0);
    end
    $display("tb_llr: random four loads, %0d rounds: %0d cycles at most from request to last beat",
             rounds, worst);
    board.check(
        worst <= LOAD_BOUND, $sformatf(
        "random loads: a load took %0d cycles over %0d rounds, bound %0d", worst, rounds, LOAD_BOUND
        ));
  endtask

  // RESET
  // Reset in mid-stream and mid-load, a scrub, and a beat offered in the
  // first cycle after the scrub.
  task automatic test_reset();
    int seq;
    int als[] = '{4, 4, 4, 4};
    int small_als[] = '{2, 0};
    int single[] = '{3};
    longint scrub_end;
    tb_cand cands[$];

    seq = next_seq++;
    bind_batch(seq, 1'b1, 0, 0, als);
    env.stream.stall_percent = 10;
    foreach (als[c]) begin
      cands.push_back(make_cand(0, c, als[c]));
      plan_some(cands[c], 16);
      env.add_cand(cands[c]);
      board.expect_cand(0, 0, c, CAND_OK);
      void'(env.stream.send(seq, c, cands[c].llrs));
    end
    cycles(280);
    board.check(board.exp_status.size() < als.size() && !env.loads_idle(), $sformatf(
                "reset: %0d candidates pending, loads idle %0d, stream accepted %0d when reset came",
                board.exp_status.size(),
                env.loads_idle(),
                env.stream.accepted
                ));

    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    vif.scrub_busy = 1'b1;
    env.clear();
    cycles(6);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    board.exp_status.delete();
    board.exp_end = '{default: 0};
    board.exp_drops = board.drops;
    board.exp_errs = board.errs;
    board.logs = {};
    board.exp_logs = {};
    next_seq = 0;

    // The first beat waits for the end of the scrub.
    cands = {};
    seq = next_seq++;
    foreach (small_als[c]) begin
      cands.push_back(make_cand(0, c, small_als[c]));
      plan_some(cands[c], 6);
      env.add_cand(cands[c]);
      board.expect_cand(0, 0, c, CAND_OK);
    end
    env.stream.stall_percent = 0;
    env.stream.restart_count();
    void'(env.stream.send(seq, 0, cands[0].llrs));
    cycles(2048);
    board.check(env.stream.accepted == 0, "reset: beats taken during the scrub");
    @(negedge vif.clk);
    vif.scrub_busy = 1'b0;
    scrub_end = env.cycle + 1;
    cycles(2);
    board.check(env.stream.first_cycle == scrub_end, $sformatf(
                "reset: first beat taken in cycle %0d, scrub ended in cycle %0d",
                env.stream.first_cycle,
                scrub_end
                ));
    bind_batch(seq, 1'b1, 0, 0, small_als);
    void'(env.stream.send(seq, 1, cands[1].llrs));
    wait_quiet("reset", 20000);
    board.checkpoint("reset");

    // Sequence numbers restart once every bank is free.
    pulse_close(0);
    board.exp_end[0]++;
    wait_quiet("restart", 1000);
    pulse_release(0);
    pulse_restart();
    next_seq = 0;
    seq = next_seq++;
    cands = {};
    cands.push_back(make_cand(1, 0, 3));
    plan_some(cands[0], 6);
    env.add_cand(cands[0]);
    board.expect_cand(1, 1, 0, CAND_OK);
    bind_batch(seq, 1'b1, 1, 1, single);
    void'(env.stream.send(seq, 0, cands[0].llrs));
    wait_quiet("restart", 20000);
    pulse_close(1);
    board.exp_end[1]++;
    wait_quiet("restart", 1000);
    board.checkpoint("restart");
    pulse_release(1);
  endtask

  // FIRST BEATS
  // The smallest candidate (AL 1) has seven beats, so a candidate of one beat
  // is always malformed. Batch G is streamed before any batch is queued, so
  // its first beat is ahead of P with no batch at the head and waits. It
  // ends batch F as soon as F is bound.
  task automatic test_first_beat();
    int seq_f;
    int seq_g;
    int seq_h;
    int als_f[] = '{0, 2};
    int als_g[] = '{0, 0, 4, 1, 2, 0, 0, 3, 0, 0};
    int als_h[] = '{1, 0};
    int last_lanes[NUM_AL];
    tb_cand g_cands[$];
    tb_cand h_cands[$];
    longint taken;
    int drops;

    foreach (last_lanes[code]) last_lanes[code] = (e_of_code(code) - 1) % LLR_LANES + 1;
    seq_f = next_seq++;
    seq_g = next_seq++;
    seq_h = next_seq++;
    foreach (als_g[c]) g_cands.push_back(make_cand(1, c, als_g[c]));
    foreach (als_h[c]) h_cands.push_back(make_cand(0, c, als_h[c]));
    env.stream.stall_percent = 10;
    taken = env.stream.accepted;
    drops = 0;

    // Batch G in stream order
    drops += env.stream.send_one(seq_g, 0, last_lanes[0]);
    board.expect_log(seq_g, 1, 0);
    void'(env.stream.send(seq_g, 1, g_cands[1].llrs));
    drops += env.stream.send_one(seq_g, 2, LLR_LANES);
    board.expect_log(seq_g, 1, 2);
    drops += env.stream.send_one(seq_g, 3, 1);
    board.expect_log(seq_g, 1, 3);
    drops += env.stream.send(seq_g, 4, g_cands[4].llrs, SEND_FIRST_KEEP);
    board.expect_log(seq_g, 1, 4);
    drops += env.stream.send_one(seq_g, 5, last_lanes[0]);
    board.expect_log(seq_g, 1, 5);
    void'(env.stream.send(seq_g, 6, g_cands[6].llrs));
    drops += env.stream.send(seq_g, 5, g_cands[5].llrs);
    board.expect_log(seq_g, 1, 5);
    drops += env.stream.send_one(seq_g, 6, last_lanes[0]);
    board.expect_log(seq_g, 1, 6);
    drops += env.stream.send(seq_g, 7, g_cands[7].llrs, SEND_CUT, 1);
    board.expect_log(seq_g, 1, 7);
    void'(env.stream.send(seq_g, 8, g_cands[8].llrs));
    drops += env.stream.send_one(seq_g, 40, LLR_LANES);
    board.expect_log(seq_g, 1, 40);
    drops += env.stream.send_one(seq_g, 9, last_lanes[0]);
    board.expect_log(seq_g, 1, 9);

    // Batch H starts on a one-beat candidate, which ends G.
    drops += env.stream.send_one(seq_h, 0, last_lanes[1]);
    board.expect_log(seq_h, 0, 0);
    void'(env.stream.send(seq_h, 1, h_cands[1].llrs));

    cycles(80);
    board.check(env.stream.accepted - taken <= 2 && !vif.tready, $sformatf(
                "first beat: %0d beats taken with no batch queued, TREADY %0d",
                env.stream.accepted - taken,
                vif.tready
                ));

    // F is bound with G's beat at the head, so it ends with every candidate missing.
    foreach (als_f[c]) board.expect_cand(0, 0, c, CAND_LLR_ERROR);
    board.exp_errs += longint'(als_f.size());
    board.exp_end[0]++;
    bind_batch(seq_f, 1'b1, 0, 0, als_f);
    for (int count = 0; count < 2000 && board.exp_end[0] != 0; count++) cycles(1);
    board.check(board.exp_end[0] == 0, "first beat: batch F did not end at G's first beat");
    cycles(40);
    board.check(env.stream.accepted - taken <= 2 && !vif.tready, $sformatf(
                "first beat: unbound batch G took %0d beats", env.stream.accepted - taken));
    pulse_release(0);

    foreach (g_cands[c]) begin
      fth_cand_status_e status;
      status = (c == 1 || c == 6 || c == 8) ? CAND_OK : CAND_LLR_ERROR;
      board.expect_cand(1, 1, c, status);
      if (status == CAND_OK) begin
        plan_some(g_cands[c], 3);
        env.add_cand(g_cands[c]);
      end
    end
    board.expect_cand(0, 0, 0, CAND_LLR_ERROR);
    board.expect_cand(0, 0, 1, CAND_OK);
    plan_some(h_cands[1], 3);
    env.add_cand(h_cands[1]);
    board.exp_errs += 11;
    board.exp_drops += longint'(drops);
    board.exp_end[1]++;
    bind_batch(seq_g, 1'b1, 1, 1, als_g);
    bind_batch(seq_h, 1'b1, 0, 0, als_h);
    wait_quiet("first beat", 20000);

    pulse_close(0);
    board.exp_end[0]++;
    wait_quiet("first beat", 1000);
    board.checkpoint("first beat");
    pulse_release(0);
    pulse_release(1);
  endtask

  task automatic run_all();
    test_recovery();
    test_sequence();
    test_failed_batch();
    test_close();
    test_queue();
    test_rates();
    test_level_order();
    test_bitflip();
    test_load_alone();
    test_load_four();
    test_load_clash();
    test_load_turn();
    test_load_random();
    test_reset();
    test_first_beat();
  endtask
endclass
