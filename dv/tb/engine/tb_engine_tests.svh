// TESTS
class tb_engine_tests;
  tb_engine_env env;
  int total_passed;
  int total_failed;

  localparam int LATENCY_LIMIT = 900;
  localparam int CYCLES_PER_HYP = 4000;
  localparam int RANDOM_SIZES = 3;  // per level, beside the size-class ends
  localparam int LATENCY_A[4] = '{140, 140, 100, 140};
  localparam int LATENCY_AL[4] = '{8, 16, 4, 4};
  localparam int STOP_TRIES = (DEC_N_MAX < 64) ? 400 : 50;  // early stops are rare at N = 16

  function new(tb_engine_env env);
    this.env = env;
  endfunction

  task start(string name);
    env.reset();
    env.stalls(1'b1);
    env.board.test_name = name;
    env.board.passed = 0;
    env.board.failed = 0;
    env.board.done = {};
    env.board.flushed = {};
    env.programs.release_on_stream = 1'b0;
    env.programs.round_robin = 1'b0;
    env.vif.uncorr_allowed = 1'b0;
  endtask

  task finish(string name);
    env.wait_done(CYCLES_PER_HYP);
    $display("tb_engine: test %0s finished with %0d checks passed and %0d failed", name,
             env.board.passed, env.board.failed);
    total_passed += env.board.passed;
    total_failed += env.board.failed;
  endtask

  function string outcome_counts();
    int counts[string];
    string text;
    foreach (env.board.done[i]) counts[env.board.done[i].expected.code.name()]++;
    text = "";
    foreach (counts[name]) text = {text, $sformatf(" %0s %0d", name, counts[name])};
    return text;
  endfunction

  // CLEAN AND NOISY FRAMES OF EVERY LEVEL AND SIZE CLASS
  task run_frames(string name, bit noisy);
    start(name);
    foreach (AL_LIST[i]) begin
      int sizes[$];
      env.size_classes(AL_LIST[i], sizes);
      repeat (RANDOM_SIZES) sizes.push_back(env.rng.range(sizes[0], sizes[sizes.size()-1]));
      foreach (sizes[j]) begin
        repeat (noisy ? 3 : 2) begin
          tb_hyp h;
          h = env.make_hyp(name, AL_LIST[i], sizes[j]);
          if (noisy) env.set_noise(h, real'(env.rng.range(-10, 30)) / 10.0);
          env.queue_hyp(h);
        end
      end
    end
    finish(name);
    $display("tb_engine: test %0s expected outcomes:%0s", name, outcome_counts());
  endtask

  // ONE SIGN ERROR IN A CLEAN FRAME
  task run_single_flip();
    start("single_flip");
    foreach (AL_LIST[i]) begin
      repeat (3) begin
        tb_hyp h;
        int position;
        int a_max;
        a_max = (AL_LIST[i] == 1 && DCI_A_MAX > 84) ? 84 : DCI_A_MAX;
        h = env.make_hyp("single_flip", AL_LIST[i], env.rng.range(DCI_A_MIN, a_max));
        position = env.rng.range(0, h.rx.size() - 1);
        h.rx[position] = -h.rx[position];
        h.label = $sformatf("single_flip at %0d", position);
        env.queue_hyp(h);
      end
    end
    finish("single_flip");
  endtask

  // ALL-ZERO LLRS: EVERY CANDIDATE METRIC TIES
  task run_zero_llr();
    start("zero_llr");
    foreach (AL_LIST[i]) begin
      int sizes[$];
      env.size_classes(AL_LIST[i], sizes);
      foreach (sizes[j]) begin
        tb_hyp h;
        h = env.make_hyp("zero_llr", AL_LIST[i], sizes[j]);
        foreach (h.rx[k]) h.rx[k] = 0;
        env.queue_hyp(h);
      end
    end
    finish("zero_llr");
    $display("tb_engine: test zero_llr expected outcomes:%0s", outcome_counts());
  endtask

  // SPLITS THAT KEEP BOTH CHILDREN OF FOUR PATHS
  // Noisy frames are drawn until the model reports a split of eight live
  // paths in which four parents keep both children and four die.
  task run_pair_split();
    int found;
    int tries;
    start("pair_split");
    found = 0;
    tries = 0;
    while (found < 4 && tries < 400) begin
      tb_hyp h;
      int al;
      int a;
      real snr_db;
      tries++;
      al = AL_LIST[env.rng.range(1, NUM_AL-1)];
      a  = env.rng.range(DCI_A_MIN, DCI_A_MAX);
      if (E_PER_CCE * al < a + DCI_CRC_LEN) continue;
      h = env.make_hyp("pair_split", al, a);
      snr_db = real'(env.rng.range(-40, 10)) / 10.0;
      env.set_noise(h, snr_db);
      env.predict(h);
      if (h.expected.pair_splits == 0) continue;
      found++;
      $display(
          "tb_engine: pair_split frame %0d after %0d draws: A %0d AL %0d Es/N0 %0.1f dB, %0d such splits, model %0s",
          found, tries, a, al, snr_db, h.expected.pair_splits, h.expected.code.name());
      env.queue_hyp(h);
    end
    env.board.check(found == 4, $sformatf(
                    "only %0d frames with four kept pairs in %0d draws", found, tries));
    finish("pair_split");
  endtask

  // WRONG RNTI SET: EVERY PATH FAILS PART WAY
  task run_early_stop();
    int stops;
    start("early_stop");
    stops = 0;
    foreach (AL_LIST[i]) begin
      int sizes[$];
      env.size_classes(AL_LIST[i], sizes);
      for (int n = 0; n < 2; n++) begin
        tb_hyp h;
`ifdef FTH_PROOF_SIZE
        int first_id;
        first_id = env.next_id;
`endif
        // One wrong RNTI enabled, redrawn until the model stops before the last leaf
        for (int tries = 0; tries < STOP_TRIES; tries++) begin
`ifdef FTH_PROOF_SIZE
          // At N = 16 one size class holds every A, and its ends rarely stop
          // early. Redraws reuse one id, because ids name the LLR store.
          env.next_id = first_id;
          h = env.make_hyp("early_stop", AL_LIST[i], env.rng.range(DCI_A_MIN, DCI_A_MAX));
`else
          h = env.make_hyp("early_stop", AL_LIST[i], sizes[env.rng.range(0, sizes.size()-1)]);
`endif
          env.distinct_rntis(h.rnti_sent, h.rnti);
          h.rnti_en = MAX_RNTIS'(1) << env.rng.range(0, MAX_RNTIS - 1);
          if (n == 1) env.set_noise(h, 1.0);
          env.predict(h);
          if (h.expected.code == HYP_EARLY_STOP) break;
        end
        stops += int'(h.expected.code == HYP_EARLY_STOP);
        $display("tb_engine: early_stop A %0d AL %0d model %0s at leaf %0d", h.code.a, h.al,
                 h.expected.code.name(), h.expected.stop_leaf);
        env.queue_hyp(h);
      end
    end
    env.board.check(stops == 2 * NUM_AL, $sformatf(
                    "model stopped early on %0d of %0d", stops, 2 * NUM_AL));

    // Largest payload: the masked bits sit in the last leaf, so the frame runs to the end.
    for (int n = 0; n < 2; n++) begin
      tb_hyp h;
      h = env.make_hyp("early_stop", 8 << n, DCI_A_MAX);
      env.distinct_rntis(h.rnti_sent, h.rnti);
      h.rnti_en = '1;
      env.predict(h);
      $display("tb_engine: early_stop A %0d AL %0d all RNTIs wrong, model %0s", h.code.a, h.al,
               h.expected.code.name());
      env.queue_hyp(h);
    end
    finish("early_stop");
  endtask

  // VALID CODEWORD ABOVE A LOW THRESHOLD
  task run_threshold();
    start("threshold");
    foreach (AL_LIST[i]) begin
      int sizes[$];
      int made;
      env.size_classes(AL_LIST[i], sizes);
      made = 0;
      for (int tries = 0; tries < 40 && made < 2; tries++) begin
        tb_hyp h;
        h = env.make_hyp("threshold", AL_LIST[i], sizes[env.rng.range(0, sizes.size()-1)]);
`ifdef FTH_PROOF_SIZE
        // Repetition gains up to 20 dB at N = 16, so the noise grows with E.
        env.set_noise(h, -10.0 * $log10(real'(h.code.e) / real'(h.code.n)));
`else
        env.set_noise(h, 0.0);
`endif
        env.predict(h);
        if (h.expected.code != HYP_DETECTED || h.expected.metric == 0) continue;

        // Just below the metric, then exactly at it
        h.threshold = (made == 0) ? env.rng.range(0, h.expected.metric - 1) : h.expected.metric - 1;
        env.predict(h);
        env.board.check(h.expected.code == HYP_THRESHOLD, $sformatf(
                        "model gives %0s below the metric", h.expected.code.name()));
        env.queue_hyp(h);
        made++;
        if (made == 2) begin
          tb_hyp at_metric;
          at_metric = env.make_hyp("threshold", h.al, h.code.a);
          at_metric.rx = h.rx;
          at_metric.payload = h.payload;
          at_metric.rnti = h.rnti;
          at_metric.rnti_en = h.rnti_en;
          at_metric.rnti_sent = h.rnti_sent;
          at_metric.threshold = h.threshold + 1;
          env.queue_hyp(at_metric);
        end
      end
      env.board.check(made == 2, $sformatf(
                      "AL %0d: %0d noisy detections with a nonzero metric", AL_LIST[i], made));
    end
    finish("threshold");
    $display("tb_engine: test threshold expected outcomes:%0s", outcome_counts());
  endtask

  // BOTH FRAMES BUSY WITH DIFFERENT CODES
  task run_two_frames();
    start("two_frames");
    env.dispatcher.gap_max = 0;
    for (int pair = 0; pair < 8; pair++) begin
      tb_hyp first;
      tb_hyp second;
      int al;
      int sizes[$];
      al = AL_LIST[env.rng.range(0, NUM_AL-1)];
      env.size_classes(al, sizes);
      first = env.make_hyp("two_frames", al, sizes[0]);
      if (pair >= 4) env.set_noise(first, 1.0);
      if (pair % 2 == 0) begin
        // Second size of the same candidate
        second = env.make_hyp("two_frames", al, sizes[sizes.size()-1]);
        second.cand = first.cand;
        second.bank = first.bank;
        second.rx = first.rx;
      end else begin
        int other;
        other = AL_LIST[env.rng.range(0, NUM_AL-1)];
        env.size_classes(other, sizes);
        second = env.make_hyp("two_frames", other, sizes[env.rng.range(0, sizes.size()-1)]);
        if (second.code.a == first.code.a && second.code.n == first.code.n) begin
          second = env.make_hyp("two_frames", other, sizes[0] + 1);
        end
        if (pair >= 4) env.set_noise(second, 1.0);
      end
      env.monitor.both_busy_seen = 1'b0;
      env.queue_hyp(first);
      env.queue_hyp(second);
      env.wait_done(CYCLES_PER_HYP);
      env.board.check(env.monitor.both_busy_seen, $sformatf(
                      "pair %0d never had both frames busy: %0s / %0s",
                      pair,
                      first.describe(),
                      second.describe()
                      ));
    end
    finish("two_frames");
  endtask

`ifdef FTH_PROOF_SIZE
  // CODES OF E = N, NOT RATE MATCHED
  task run_unmatched();
    start("unmatched");
    for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
      for (int n = 0; n < 4; n++) begin
        tb_hyp h;
        h = env.make_hyp("unmatched", 1, a, DEC_N_MAX);
        if (n >= 2) env.set_noise(h, real'(env.rng.range(0, 60)) / 10.0);
        env.queue_hyp(h);
      end
    end
    finish("unmatched");
    $display("tb_engine: test unmatched expected outcomes:%0s", outcome_counts());
  endtask
`endif

  // DISPATCH TO RESULT ON AN IDLE ENGINE
  task run_latency();
    start("latency");
    env.stalls(1'b0);
    foreach (LATENCY_A[i]) begin
      tb_hyp h;
      int latency;
      h = env.make_hyp("latency", LATENCY_AL[i], LATENCY_A[i]);
      h.rnti_en = '1;
      env.predict(h);
      env.board.check(h.expected.code == HYP_DETECTED, $sformatf(
                      "model gives %0s", h.expected.code.name()));
      env.queue_hyp(h);
      env.wait_done(CYCLES_PER_HYP);
      latency = (h.result_cycle < 0) ? -1 : int'(h.result_cycle - h.dispatch_cycle);
      $display("tb_engine: latency N %0d A %0d AL %0d: %0d cycles (%0d leaves, %0d split steps)",
               h.code.n, h.code.a, h.al, latency, h.expected.leaves, h.expected.split_steps);
      env.board.check(latency >= 0 && latency <= LATENCY_LIMIT, $sformatf(
                      "latency %0d cycles above %0d: %0s", latency, LATENCY_LIMIT, h.describe()));
    end
    finish("latency");
  endtask

  // OLDER FRAME WITH A YOUNGER ONE ON THE ENGINE
  // The first code goes to an idle engine, and a second decode follows at a
  // growing offset: the same code, the other worst code and a short one.
  int older_totals[WAIT_CAUSES];
  int younger_worst;

  task run_older_latency();
    localparam int OFFSET_STEP = 16;
    localparam int OFFSET_MAX = 400;
    localparam int PARTNER_AL[3] = '{8, 16, 4};
    localparam int PARTNER_A[3] = '{140, 140, 100};
    int latency;
    int worst;

    start("older_latency");
    env.stalls(1'b0);
    env.programs.round_robin = 1'b1;
    older_pair(1'b0, 0, 0, 0, latency);
    $display("tb_engine: older_latency alone: %0d cycles", latency);
    worst = latency;
    younger_worst = 0;
    older_totals = '{default: 0};
    for (int offset = 0; offset <= OFFSET_MAX; offset += OFFSET_STEP) begin
      foreach (PARTNER_AL[p]) begin
        older_pair(1'b1, offset, PARTNER_AL[p], PARTNER_A[p], latency);
        if (latency > worst) worst = latency;
      end
    end
    $display("tb_engine: older_latency worst older %0d cycles, worst younger %0d cycles",
             worst, younger_worst);
    foreach (older_totals[cause])
      if (older_totals[cause] != 0)
        $display("tb_engine: older_latency waits on the younger frame, %0s: %0d cycles",
                 WAIT_NAMES[cause], older_totals[cause]);
    finish("older_latency");
  endtask

  // One decode of A = 140 at AL 8 on an idle engine, joined by a partner
  // offset cycles after its dispatch
  task automatic older_pair(bit with_partner, int offset, int al, int a, output int latency);
    tb_hyp first;
    tb_hyp second;
    int younger;
    string waits;

    first = env.make_hyp("older_latency", 8, 140);
    first.rnti_en = '1;
    env.predict(first);
    env.queue_hyp(first);
    while (first.dispatch_cycle < 0) @(posedge env.vif.clk);
    env.vif.older_waits = '{default: 0};
    env.vif.older_busy_cycles = 0;
    env.vif.younger_idle_held = 0;
    if (with_partner) begin
      second = env.make_hyp("older_latency", al, a);
      second.rnti_en = '1;
      env.predict(second);
      repeat (offset) @(posedge env.vif.clk);
      env.queue_hyp(second);
    end
    env.wait_done(CYCLES_PER_HYP);

    latency = (first.result_cycle < 0) ? -1 : int'(first.result_cycle - first.dispatch_cycle);
    env.board.check(latency >= 0 && latency <= LATENCY_LIMIT, $sformatf(
                    "older latency %0d cycles above %0d with %0s dispatched %0d cycles later",
                    latency, LATENCY_LIMIT, with_partner ? second.describe() : "nothing",
                    with_partner ? second.dispatch_cycle - first.dispatch_cycle : 0));
    if (!with_partner) return;

    younger = (second.result_cycle < 0) ? -1 : int'(second.result_cycle - second.dispatch_cycle);
    if (younger > younger_worst) younger_worst = younger;
    waits = "";
    foreach (older_totals[cause]) begin
      older_totals[cause] += env.vif.older_waits[cause];
      if (env.vif.older_waits[cause] != 0)
        waits = {waits, $sformatf(", %0s %0d", WAIT_NAMES[cause], env.vif.older_waits[cause])};
    end
    $display(
        "tb_engine: older_latency AL %0d A %0d at +%0d: older %0d, younger %0d cycles, %0d both busy, younger held %0d%0s",
        al, a, second.dispatch_cycle - first.dispatch_cycle, latency, younger,
        env.vif.older_busy_cycles, env.vif.younger_idle_held, waits);
  endtask

  `include "tb_engine_err_tests.svh"
  `include "tb_engine_restart_tests.svh"

  task run(string name);
    case (name)
      "noiseless": run_frames("noiseless", 1'b0);
      "noisy": run_frames("noisy", 1'b1);
      "single_flip": run_single_flip();
      "zero_llr": run_zero_llr();
      "pair_split": run_pair_split();
      "early_stop": run_early_stop();
      "threshold": run_threshold();
      "two_frames": run_two_frames();
      "latency": run_latency();
      "older_latency": run_older_latency();
      "flush": run_flush();
      "mem_error": run_mem_error();
      "prog_error": run_prog_error();
      "orphan_leaf": run_orphan_leaf();
      "restart": run_restart();
`ifdef FTH_PROOF_SIZE
      "unmatched": run_unmatched();
`endif
      default: $fatal(1, "tb_engine: no test named %0s", name);
    endcase
  endtask

  task run_all();
`ifdef FTH_PROOF_SIZE
    // The latency, flush, restart and memory error tests are timed and placed for
    // codes of N = 512, and the memory backdoors follow the shipped layout.
    run("noiseless");
    run("noisy");
    run("single_flip");
    run("zero_llr");
    run("pair_split");
    run("early_stop");
    run("threshold");
    run("two_frames");
    run("prog_error");
    run("unmatched");
`else
    run("noiseless");
    run("noisy");
    run("single_flip");
    run("zero_llr");
    run("pair_split");
    run("early_stop");
    run("threshold");
    run("two_frames");
    run("latency");
    run("older_latency");
    run("flush");
    run("mem_error");
    run("prog_error");
    run("restart");
    run("orphan_leaf");
`endif
  endtask
endclass
