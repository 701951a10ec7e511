// TESTS
class tb_pbch_tests;
  tb_env env;
  tb_pbch_vif vif;
  tb_board board;
  tb_rng rng;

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

  function tb_plan plan(string label);
    tb_plan item;
    item = new();
    item.label = label;
    item.gap = rng.chance(30) ? 0 : rng.range(1, 12);
    return item;
  endfunction

  // A random stop at a point of the job that the kind names
  function void random_stop(tb_plan item);
    item.stop = tb_stop_e'(rng.range(int'(STOP_AT_START), int'(STOP_AT_CYCLE)));
    case (item.stop)
      STOP_IN_BURST: item.stop_at = rng.range(0, WORDS);
      STOP_BURST_END: item.stop_at = rng.range(0, 3);
      STOP_IN_COMBINE: item.stop_at = rng.chance(30) ? WORDS * rng.range(0, 3) : rng.range(0, 160);
      STOP_AT_CYCLE: item.stop_at = rng.range(0, 500);
      default: item.stop_at = 0;
    endcase
    item.closed_first = rng.chance(30);
  endfunction

  task automatic reset_unit(int hold);
    env.start_reset(hold, SCRUB_CYCLES);
    do @(posedge vif.clk); while (env.reset_left != 0 || env.scrub_left != 0);
  endtask

  // Waits until every planned job has ended in the unit. A hung unit is
  // reset, so the tests after it still run.
  task automatic wait_quiet(string label, int limit);
    int waited;
    waited = 0;
    while (!env.quiet() && !env.hung && waited < limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (!env.quiet()) begin
      if (!env.hung) board.check(1'b0, $sformatf("%s: jobs left after %0d cycles", label, waited));
      reset_unit(4);
    end
    cycles(4);
    board.checkpoint(label);
  endtask

  // PHASES
  // Jobs of one new burst each, from an empty store
  task automatic test_single();
    board.scope = "single";
    for (int n = 0; n < 16; n++) begin
      tb_plan item;
      item = plan($sformatf("single %0d", n));
      item.force_new = 1'b1;
      item.max_old = 0;
      item.hyp_style = n % 3;
      env.plans.push_back(item);
    end
    wait_quiet("single", 40000);
  endtask

  // Up to four bursts a job, back to back or with gaps
  task automatic test_multi(int count);
    board.scope = "multi";
    for (int n = 0; n < count; n++) begin
      tb_plan item;
      item = plan($sformatf("multi %0d", n));
      item.no_new = rng.chance(20);
      env.plans.push_back(item);
    end
    wait_quiet("multi", 400 * count);
  endtask

  // Failed bursts leave their slot clear, and later jobs cannot name it
  task automatic test_burst_errors();
    board.scope = "burst errors";
    for (int n = 0; n < 24; n++) begin
      tb_plan item;
      item = plan($sformatf("burst error %0d", n));
      item.force_new = 1'b1;
      if (n % 3 != 2) item.burst = rng.chance(50) ? PLAN_LLR_ERROR : PLAN_MEM_ERROR;
      env.plans.push_back(item);
    end
    wait_quiet("burst errors", 20000);
  endtask

  // Stops at every point of a job, with stray stops while the unit is idle
  task automatic test_stops(int count);
    board.scope = "stops";
    env.stop_when_idle = 1'b1;
    for (int n = 0; n < count; n++) begin
      tb_plan item;
      item = plan($sformatf("stop %0d", n));
      if (n % 4 != 3) random_stop(item);
      env.plans.push_back(item);
    end
    wait_quiet("stops", 400 * count);
    env.stop_when_idle = 1'b0;
  endtask

  // Single flips are corrected and counted once per read
  task automatic test_single_flips();
    board.scope = "single flips";
    for (int n = 0; n < 30; n++) begin
      tb_plan item;
      item = plan($sformatf("single flip %0d", n));
      item.fault = FAULT_SINGLE;
      item.max_old = rng.range(1, 4);
      env.plans.push_back(item);
    end
    wait_quiet("single flips", 30000);
  endtask

  // Uncorrectable store reads before and while combining, in one slot or
  // two, and at the first words of a later hypothesis
  task automatic test_store_errors(int count, int ready_percent);
    board.scope = "store errors";
    env.log_ready_percent = ready_percent;
    for (int n = 0; n < count; n++) begin
      tb_plan item;
      item = plan($sformatf("store error %0d", n));
      item.fault = tb_fault_e'(rng.range(int'(FAULT_DOUBLE_EARLY), int'(FAULT_DOUBLE_EDGE)));
      if (n % 5 == 4) item.fault = FAULT_NONE;  // refills the slots
      item.hyp_style = rng.chance(50) ? 1 : -1;
      item.force_new = n % 5 == 4;
      env.plans.push_back(item);
    end
    wait_quiet("store errors", 800 * count);
    env.log_ready_percent = 70;
  endtask

  // Stops that meet store errors
  task automatic test_meeting();
    board.scope = "meeting";
    for (int n = 0; n < 30; n++) begin
      tb_plan item;
      item = plan($sformatf("meeting %0d", n));
      item.hyp_style = 1;
      if (n % 4 == 3) begin
        item.force_new = 1'b1;
      end else begin
        item.fault = rng.chance(70) ? FAULT_DOUBLE_LATE : FAULT_DOUBLE_EARLY;
        item.stop = rng.chance(50) ? STOP_IN_COMBINE : STOP_AT_CYCLE;
        item.stop_at = (item.stop == STOP_IN_COMBINE) ? rng.range(0, 40) : rng.range(0, 120);
      end
      env.plans.push_back(item);
    end
    wait_quiet("meeting", 30000);
  endtask

  // Resets in the middle of jobs, each followed by the scrub, a stop in the
  // first cycle after reset and a job in the first cycle after the scrub
  task automatic test_resets(int count);
    board.scope = "resets";
    for (int n = 0; n < count; n++) begin
      int hold;
      for (int k = 0; k < 3; k++) begin
        tb_plan item;
        item = plan($sformatf("reset %0d job %0d", n, k));
        if (rng.chance(40)) item.fault = FAULT_DOUBLE_LATE;
        if (rng.chance(30)) random_stop(item);
        env.plans.push_back(item);
      end
      if (n % 3 == 2) env.log_ready_percent = 0;
      cycles(rng.range(1, 600));
      hold = rng.range(1, 8);
      env.start_reset(hold, SCRUB_CYCLES);
      do @(posedge vif.clk); while (env.reset_left != 0);
      env.log_ready_percent = 70;
      begin
        tb_plan item;
        item = plan($sformatf("after reset %0d", n));
        item.gap = 0;
        env.plans.push_back(item);
      end
      do @(posedge vif.clk); while (env.scrub_left != 0);
      wait_quiet($sformatf("reset %0d", n), 20000);
    end
  endtask

  // Resets of one edge at each cycle from the burst outcome into the
  // combiner's store reads, each followed by the scrub and two jobs
  task automatic test_one_edge_resets(int window);
    board.scope = "one-edge";
    for (int offset = 1; offset <= window; offset++) begin
      tb_plan item;
      int waited;
      item = plan($sformatf("one-edge reset %0d", offset));
      item.force_new = 1'b1;
      item.max_old = 0;
      item.hyp_style = 1;
      env.outcome_reset = offset;
      env.plans.push_back(item);
      waited = 0;
      while ((env.outcome_reset != 0 || env.reset_edge >= 0 || env.reset_left != 0) &&
             waited < 4000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (env.outcome_reset != 0 || env.reset_edge >= 0) begin
        board.check(1'b0, $sformatf("one-edge reset %0d: no burst outcome", offset));
        env.outcome_reset = 0;
        env.reset_edge = -1;
        wait_quiet($sformatf("one-edge reset %0d", offset), 2000);
        continue;
      end

      for (int k = 0; k < 2; k++) begin
        item = plan($sformatf("after one-edge reset %0d job %0d", offset, k));
        item.gap = 0;
        env.plans.push_back(item);
      end
      do @(posedge vif.clk); while (env.scrub_left != 0);
      wait_quiet($sformatf("one-edge reset %0d", offset), 20000);
    end
  endtask

  // Every kind at once
  task automatic test_random(int count);
    board.scope = "random";
    env.stop_when_idle = 1'b1;
    for (int n = 0; n < count; n++) begin
      tb_plan item;
      item = plan($sformatf("random %0d", n));
      item.no_new = rng.chance(15);
      if (rng.chance(25)) random_stop(item);
      if (rng.chance(30))
        item.fault = tb_fault_e'(rng.range(int'(FAULT_SINGLE), int'(FAULT_DOUBLE_EDGE)));
      if (rng.chance(10)) item.burst = rng.chance(50) ? PLAN_LLR_ERROR : PLAN_MEM_ERROR;
      env.plans.push_back(item);
    end
    env.log_ready_percent = 40;
    wait_quiet("random", 600 * count);
    env.log_ready_percent = 70;
    env.stop_when_idle = 1'b0;
  endtask

  task automatic run_all();
    test_single();
    test_multi(80);
    test_burst_errors();
    test_stops(80);
    test_single_flips();
    test_store_errors(40, 70);
    test_store_errors(12, 3);
    test_meeting();
    test_resets(8);
    test_one_edge_resets(40);
    test_random(120);
    env.score.summary();
  endtask
endclass
