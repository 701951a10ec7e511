// TOP-LEVEL TESTS
typedef class fth_top_enc_tests;
typedef class fth_top_ras_tests;
typedef class fth_top_perf_tests;
typedef class fth_top_net_tests;
typedef class fth_enc_job;

typedef bit [AL_W-1:0] level_queue_t[$];

class fth_top_tests;
  fth_top_env env;

  // Test groups kept in files of their own
  fth_top_enc_tests enc_tests;
  fth_top_ras_tests ras_tests;
  fth_top_perf_tests perf_tests;
  fth_top_net_tests net_tests;

  // Loopback partners for the selfcheck test
  virtual fth_apb_if apb_loop;
  virtual fth_axi_if axi_loop;
  virtual fth_llr_if llr_loop;
  virtual fth_cb_if cb_loop;

  // Settings from plusargs
  int batches = 8;
  int ingest_min_percent = 95;
  int throughput_limit = 16000;
  int engines = MAX_ENGINES;

  int passed;
  int failed;
  int test_failures;  // checks of the running test outside the scoreboard

  function new(fth_top_env env);
    this.env = env;
    enc_tests = new(this);
    ras_tests = new(this);
    perf_tests = new(this);
    net_tests = new(this);
    void'($value$plusargs("BATCHES=%d", batches));
    void'($value$plusargs("INGEST_MIN_PCT=%d", ingest_min_percent));
    void'($value$plusargs("ENGINES=%d", engines));
  endfunction

  function void check(bit ok, string what);
    if (!ok) begin
      test_failures++;
      $display("tb_top: FAIL %0s", what);
    end
  endfunction

  // RUNNER
  task run(string name);
    int sb_before;
    int mem_before;
    int apb_before;
    longint start_cycle;

    $display("tb_top: test %0s, seed %0d", name, env.seed);
    test_failures = 0;
    sb_before = env.sb.failures;
    mem_before = env.mem.violations.size();
    apb_before = env.apb.errors;
    start_cycle = env.ctl.cycle;
    case (name)
      "selfcheck": t_selfcheck();
      "al_levels": t_al_levels();
      "dci_sizes": t_dci_sizes();
      "random": t_random();
      "overlap": t_overlap();
      "illegal": t_illegal();
      "decerr": t_decerr();
      "late_llrs": t_late_llrs();
      "llr_errors": t_llr_errors();
      "llr_first_beat": t_llr_first_beat();
      "abort": t_abort();
      "abort_deadline": t_abort_deadline();
      "ingest_rate": t_ingest_rate();
      "ingest_levels": t_ingest_levels();
      "reset": t_reset();
      "reset_one_edge": t_reset_one_edge();
      "throughput": t_throughput();
      default: begin
        bit found;
        enc_tests.run(name, found);
        if (!found) ras_tests.run(name, found);
        if (!found) perf_tests.run(name, found);
        if (!found) net_tests.run(name, found);
        if (!found) check(1'b0, $sformatf("unknown test %0s", name));
      end
    endcase

    // Common checks
    check(env.mem.violations.size() == mem_before, "memory model saw protocol violations");
    check(env.apb.errors == apb_before, "unexpected PSLVERR");
    check(env.cb.frames.size() == 0, "coded-bit frame with no encode job");
    env.cb.frames = {};
    test_failures += env.sb.failures - sb_before;
    $display("tb_top: test %0s: %0s; %0s; %0d cycles", name, env.sb.counts(), env.mem.counts(),
             env.ctl.cycle - start_cycle);
    if (test_failures == 0) begin
      passed++;
      $display("tb_top: test %0s passed", name);
    end else begin
      failed++;
      $display("tb_top: test %0s FAILED with %0d errors", name, test_failures);
    end
  endtask

  // HELPERS
  function int timeout_for(int hyps);
    return 40000 + 3000 * hyps;
  endfunction

  // The model must find every noiseless DCI that the test sent
  function void check_sent(fth_job job);
    fth_srch_batch batch;
    batch = job.batch;
    foreach (job.plan.tx[c]) begin
      fth_tx tx;
      tx = job.plan.tx[c];
      if (tx == null || job.plan.sigma != 0.0) continue;
      foreach (batch.hyps[h]) begin
        bit same;
        if (batch.hyps[h].cand != c || batch.hyps[h].size != tx.size) continue;
        if (batch.dec[h] == null) begin
          check(1'b0, $sformatf("seq %0d: hyp %0d never decoded by the model", batch.seq, h));
          continue;
        end
        same = batch.dec[h].code == HYP_DETECTED && batch.dec[h].rnti_idx == tx.rnti &&
            batch.dec[h].payload.size() == tx.payload.size();
        foreach (tx.payload[j]) if (same && batch.dec[h].payload[j] != tx.payload[j]) same = 1'b0;
        check(same, $sformatf(
              "seq %0d: model misses the noiseless DCI of %0s (%0s)",
              batch.seq,
              batch.hyps[h].describe(),
              batch.dec[h].describe()
              ));
      end
    end
  endfunction

  function int beats_of_seq(int seq, output longint first, output longint last);
    int count;
    count = 0;
    first = -1;
    last  = -1;
    foreach (env.llr.accepted[i]) begin
      if (fth_srch_ingest::user_seq(env.llr.accepted[i]) != seq) continue;
      if (first < 0) first = env.llr.accept_cycle[i];
      last = env.llr.accept_cycle[i];
      count++;
    end
    return count;
  endfunction

  // Waits until STATUS shows the given count of open batches, then a margin
  // for the bank binding, which the ports do not show.
  task wait_accepted(int count, string what);
    localparam int BIND_MARGIN = 100;
    localparam int ACCEPT_LIMIT = 20000;
    bit [31:0] value;
    longint limit;
    limit = env.ctl.cycle + ACCEPT_LIMIT;
    do begin
      repeat (env.host.poll_interval) @(posedge env.ctl.clk);
      env.apb.read(REG_STATUS, value);
    end while (int'(value[5:4]) < count && env.ctl.cycle < limit);
    check(int'(value[5:4]) >= count, $sformatf(
          "%0s: %0d open batches after %0d cycles, %0d submitted",
          what,
          value[5:4],
          ACCEPT_LIMIT,
          count
          ));
    repeat (BIND_MARGIN) @(posedge env.ctl.clk);
  endtask

  function int plan_beats(fth_batch_plan plan);
    int count;
    count = 0;
    foreach (plan.order[i]) begin
      int al_code;
      al_code = plan.desc.entry_al_code(plan.order[i]);
      count += beats_of_e((al_code <= AL_16) ? e_of_code(al_code) : E_PER_CCE);
    end
    return count;
  endfunction

  // A small legal batch: sizes 40 and 60, two RNTIs, AL 2 and AL 4
  function fth_batch_plan small_batch();
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd40;
    desc.a[1] = 8'd60;
    desc.rnti_mask[0] = 8'b01;
    desc.rnti_mask[1] = 8'b10;
    desc.add_candidate(AL_2, 2, 4'b0001);
    desc.add_candidate(AL_4, 4, 4'b0011);
    plan = new(desc);
    plan.tx = new[2];
    plan.tx[0] = env.traffic.make_tx(desc, 0, 0);
    plan.tx[1] = env.traffic.make_tx(desc, 1, 1);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  // SELFCHECK
  // Drivers and the memory model against the loopback partners, and the
  // traffic generator against the ingest model, with no RTL.
  task t_selfcheck();
    fth_rng rng;
    rng = new(env.seed, 100);
    env.reset();
    selfcheck_apb(rng);
    selfcheck_axi(rng);
    selfcheck_llr(rng);
    selfcheck_cb(rng);
    selfcheck_traffic();
  endtask

  task selfcheck_apb(fth_rng rng);
    fth_apb_driver apb;
    fth_apb_responder responder;
    bit [31:0] shadow[bit [9:0]];
    int checked;
    apb = new(apb_loop, rng);
    responder = new(apb_loop);
    apb.idle();
    fork
      responder.run();
    join_none
    for (int i = 0; i < 200; i++) begin
      bit [11:0] addr;
      bit [31:0] data;
      bit [31:0] value;
      bit [3:0] strb;
      bit slverr;
      addr = {rng.chance(10), 5'(0), 4'(rng.range(0, 15)), 2'(rng.next32())};
      if (rng.chance(50)) begin
        data = rng.next32();
        strb = 4'(rng.next32());
        apb.access(1'b1, addr, data, value, slverr, strb);
        value = shadow.exists(addr[11:2]) ? shadow[addr[11:2]] : 32'h0;
        for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
        shadow[addr[11:2]] = value;
      end else begin
        apb.access(1'b0, addr, '0, data, slverr);
        value = shadow.exists(addr[11:2]) ? shadow[addr[11:2]] : 32'h0;
        check(data == value, $sformatf("apb loop: read %h from %h, wrote %h", data, addr, value));
        checked++;
      end
      check(slverr == addr[11], $sformatf("apb loop: PSLVERR %0d at %h", slverr, addr));
    end
    check(checked > 50, "apb loop: too few reads");
    $display("tb_top: selfcheck apb: %0d accesses, %0d reads compared", apb.accesses, checked);
  endtask

  task selfcheck_axi(fth_rng rng);
    fth_axi_mem mem;
    fth_axi_manager manager;
    bit [39:0] addrs[$];
    int lengths[$];
    word_t written[$][$];
    longint limit;
    int compared;

    mem = new("axi_loop_mem", axi_loop, env.ctl, rng);
    manager = new(axi_loop, rng);
    fork
      mem.run();
      manager.run();
    join_none

    // Random bursts inside their 4 KB page
    for (int i = 0; i < 40; i++) begin
      bit [39:0] addr;
      int beats;
      word_t data[$];
      beats = rng.range(1, 16);
      addr  = 40'h3_0000_0000 + 40'(4096 * i) + 40'(16 * rng.range(0, 256 - beats));
      for (int b = 0; b < beats; b++) data.push_back(rng.word());
      manager.write(addr, data);
      addrs.push_back(addr);
      lengths.push_back(beats);
      written.push_back(data);
    end
    limit = env.ctl.cycle + 20000;
    while (!manager.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    check(manager.idle(), "axi loop: writes did not finish");
    foreach (manager.writes_done[i]) begin
      check(manager.writes_done[i].resp[0] == RESP_OKAY && manager.writes_done[i].id == 0,
            "axi loop: write response");
    end

    // Read back on random IDs, eight open at most
    foreach (addrs[i]) manager.read(3'(rng.range(0, 7)), addrs[i], lengths[i]);
    limit = env.ctl.cycle + 20000;
    while (!manager.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    check(manager.idle(), "axi loop: reads did not finish");
    foreach (manager.reads_done[i]) begin
      fth_axi_burst burst;
      int index;
      burst = manager.reads_done[i];
      index = -1;
      foreach (addrs[j]) if (addrs[j] == burst.addr) index = j;
      if (index < 0) continue;
      foreach (burst.data[b]) begin
        check(burst.data[b] == written[index][b] && burst.resp[b] == RESP_OKAY, $sformatf(
              "axi loop: read %h beat %0d", burst.addr, b));
        compared++;
      end
    end
    check(manager.reads_done.size() == 40, "axi loop: read count");
    check(mem.interleaves > 0, "axi loop: read data never interleaved across IDs");
    check(mem.max_open_reads > 1, "axi loop: never more than one read open");

    // Error ranges: DECERR on a read, SLVERR on a write that leaves memory alone
    mem.add_error(addrs[3], 16, 1'b1, 1'b0, RESP_DECERR, 1);
    mem.add_error(addrs[5], 16, 1'b0, 1'b1, RESP_SLVERR, 1);
    manager.reads_done  = {};
    manager.writes_done = {};
    manager.read(3'd2, addrs[3], lengths[3]);
    begin
      word_t junk[$];
      for (int b = 0; b < lengths[5]; b++) junk.push_back(rng.word());
      manager.write(addrs[5], junk);
    end
    manager.read(3'd4, addrs[4], 1);
    limit = env.ctl.cycle + 5000;
    while (!manager.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    check(manager.reads_done.size() == 2 && manager.writes_done.size() == 1,
          "axi loop: error bursts did not finish");
    foreach (manager.reads_done[i]) begin
      bit [1:0] want;
      want = (manager.reads_done[i].addr == addrs[3]) ? RESP_DECERR : RESP_OKAY;
      foreach (manager.reads_done[i].resp[b]) begin
        check(manager.reads_done[i].resp[b] == want, "axi loop: read error response");
      end
    end
    if (manager.writes_done.size() == 1) begin
      check(manager.writes_done[0].resp[0] == RESP_SLVERR, "axi loop: write error response");
    end
    check(mem.peek(addrs[5]) == written[5][0], "axi loop: failed write changed memory");
    check(mem.violations.size() == 0, "axi loop: memory model saw violations");
    check(manager.violations.size() == 0, "axi loop: manager saw violations");
    $display("tb_top: selfcheck axi: %0s, %0d beats compared", mem.counts(), compared);
  endtask

  task selfcheck_llr(fth_rng rng);
    fth_llr_driver driver;
    fth_llr_receiver receiver;
    fth_stream_beat_t sent[$];
    longint limit;
    bit same;
    driver   = new(llr_loop, env.ctl, rng);
    receiver = new(llr_loop, rng);
    fork
      driver.run();
      receiver.run();
    join_none
    for (int c = 0; c < 5; c++) begin
      int llr[];
      llr = new[E_PER_CCE << (c % 3)];
      foreach (llr[k]) llr[k] = rng.range(-32, 31);
      env.traffic.cand_beats(7, c, llr, sent);
    end
    driver.push(sent);
    limit = env.ctl.cycle + 10000;
    while (!driver.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    repeat (4) @(posedge env.ctl.clk);
    same = receiver.beats.size() == sent.size() && driver.accepted.size() == sent.size();
    foreach (sent[i]) begin
      if (!same) break;
      same = receiver.beats[i] == sent[i] && driver.accepted[i] == sent[i];
    end
    check(same, $sformatf(
          "llr loop: %0d beats sent, %0d received", sent.size(), receiver.beats.size()));
    check(driver.wait_cycles > 0, "llr loop: receiver never stalled the driver");
    $display("tb_top: selfcheck llr: %0d beats, %0d stall cycles", receiver.beats.size(),
             driver.wait_cycles);
  endtask

  task selfcheck_cb(fth_rng rng);
    fth_cb_sink sink;
    fth_cb_source source;
    longint limit;
    int bits;
    sink   = new(cb_loop, rng);
    source = new(cb_loop, rng);
    fork
      sink.run();
      source.run();
    join_none
    for (int f = 0; f < 6; f++) begin
      fth_cb_frame frame;
      frame = new();
      frame.tag = 8'(rng.next32());
      frame.abort = f == 4;
      repeat (rng.range(1, 300)) frame.bits.push_back(rng.chance(50));
      source.queue.push_back(frame);
    end
    begin
      fth_cb_frame sent[$];
      sent  = source.queue;
      limit = env.ctl.cycle + 10000;
      while (!source.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
      repeat (4) @(posedge env.ctl.clk);
      check(sink.frames.size() == sent.size(), "cb loop: frame count");
      foreach (sink.frames[f]) begin
        if (f >= sent.size()) break;
        check(
            sink.frames[f].tag == sent[f].tag && sink.frames[f].abort == sent[f].abort &&
              sink.frames[f].bits == sent[f].bits,
            $sformatf("cb loop: frame %0d", f));
        bits += sink.frames[f].bits.size();
      end
    end
    check(sink.violations.size() == 0, "cb loop: sink saw violations");
    $display("tb_top: selfcheck cb: %0d frames, %0d bits", sink.frames.size(), bits);
  endtask

  // Generator, ingest model and decoder model agree on random batches
  task selfcheck_traffic();
    int decoded;
    for (int i = 0; i < 3; i++) begin
      fth_batch_plan plan;
      fth_srch_batch batch;
      fth_srch_ingest ingest;
      fth_stream_beat_t beats[$];
      fth_job job;
      plan = env.traffic.random_batch(24, 4, 8, 60, 0.0);
      check(plan.desc.violations() == '0, $sformatf(
            "random batch illegal: %b", plan.desc.violations()));
      batch  = new(plan.desc, i, i, env.host.thresholds);
      ingest = new();
      ingest.add_batch(batch);
      env.traffic.stream(plan, i, beats);
      foreach (beats[b]) ingest.beat(beats[b]);
      foreach (batch.llr_state[c]) begin
        bit same;
        same = batch.llr_state[c] == LLR_GOOD && batch.llrs[c].value.size() == plan.llr[c].size();
        foreach (plan.llr[c][k]) if (same && batch.llrs[c].value[k] != plan.llr[c][k]) same = 1'b0;
        check(same, $sformatf("traffic: candidate %0d LLRs differ after ingest", c));
      end
      batch.decode(env.sb.model);
      job = new(batch, plan, 0);
      check_sent(job);
      decoded += batch.hyps.size();
    end
    $display("tb_top: selfcheck traffic: %0d hypotheses decoded by the model", decoded);
  endtask

  // ONE BATCH AT EVERY AGGREGATION LEVEL
  task t_al_levels();
    fth_srch_desc desc;
    fth_batch_plan plan;
    fth_job job;
    env.begin_test();
    desc = new();
    env.traffic.fill_rntis(desc, 3);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd40;
    desc.a[1] = 8'd64;
    desc.rnti_mask[0] = 8'b011;
    desc.rnti_mask[1] = 8'b100;
    for (int al = AL_1; al <= AL_16; al++) desc.add_candidate(3'(al), 8 * al, 4'b0011);
    plan = new(desc);
    plan.tx = new[5];
    for (int c = 0; c < 5; c++) begin
      plan.tx[c] = env.traffic.make_tx(desc, c % 2, (c % 2 == 0) ? (c / 2) % 2 : 2);
    end
    env.traffic.in_order(plan);
    env.submit(plan, job);
    env.wait_done(timeout_for(10), "al_levels");
    if (job.done) check_sent(job);
  endtask

  // EVERY DCI SIZE
  // Four sizes a batch, each carried by one candidate that also tries the next size.
  task t_dci_sizes();
    fth_job jobs[$];
    int first;
    env.begin_test();
    first = DCI_A_MIN;
    while (first <= DCI_A_MAX) begin
      fth_srch_desc desc;
      fth_batch_plan plan;
      fth_job job;
      int sizes;
      int batch;
      batch = jobs.size();
      sizes = DCI_A_MAX - first + 1;
      if (sizes > MAX_SIZES) sizes = MAX_SIZES;
      desc = new();
      env.traffic.fill_rntis(desc, 2);
      desc.size_valid = 4'((1 << sizes) - 1);
      for (int s = 0; s < sizes; s++) begin
        desc.a[s] = 8'(first + s);
        desc.rnti_mask[s] = (s % 3 == 2) ? 8'b11 : 8'(1 << (s % 2));
      end
      plan = new(desc);
      plan.gain = 3.0 + (batch % 6) * 2.0;
      plan.tx = new[sizes];
      for (int i = 0; i < sizes; i++) begin
        bit [MAX_SIZES-1:0] enabled;
        int largest;
        int al_code;
        enabled = '0;
        enabled[i] = 1'b1;
        enabled[(i+1)%sizes] = 1'b1;
        largest = first + ((i + 1 < sizes) ? i + 1 : i);
        al_code = fth_traffic::min_al_code(largest);
        if (al_code < (batch + i) % 5) al_code = (batch + i) % 5;
        desc.add_candidate(3'(al_code), i, enabled);
        plan.tx[i] = env.traffic.make_tx(desc, i, (desc.rnti_mask[i] == 8'b10) ? 1 : 0);
      end
      env.traffic.in_order(plan);
      env.submit(plan, job);
      jobs.push_back(job);
      first += sizes;
    end
    env.wait_done(timeout_for(8 * jobs.size()), "dci_sizes");
    foreach (jobs[i]) if (jobs[i].done) check_sent(jobs[i]);
    $display("tb_top: dci_sizes: %0d batches cover A %0d to %0d", jobs.size(), DCI_A_MIN,
             DCI_A_MAX);
  endtask

  // RANDOM BATCHES WITH NOISE
  task t_random();
    int hyps;
    for (int al = 0; al < NUM_AL; al++) begin
      env.host.thresholds[al] = env.rng.chance(50) ? PM_MAX : env.rng.range(20, 400);
    end
    env.llr.stall_percent = env.rng.range(0, 40);
    env.mem.ar_ready_percent = env.rng.range(20, 100);
    env.mem.r_valid_percent = env.rng.range(20, 100);
    env.mem.w_ready_percent = env.rng.range(20, 100);
    env.begin_test();
    for (int i = 0; i < batches; i++) begin
      fth_batch_plan plan;
      fth_job job;
      real sigma;
      sigma = real'(env.rng.range(0, 9)) / 10.0;
      plan  = env.traffic.random_batch(env.rng.range(1, MAX_HYPS), MAX_SIZES, MAX_RNTIS, 50, sigma);
      env.submit(plan, job);
      hyps += job.batch.hyps.size();
      $display("tb_top: random: %0s, %0d sent, sigma %0.1f", job.batch.describe(),
               plan.transmitted(), sigma);
    end
    env.wait_done(timeout_for(hyps), "random");
    env.host.thresholds = '{default: PM_MAX};
    env.llr.stall_percent = 20;
    env.mem.ar_ready_percent = 60;
    env.mem.r_valid_percent = 80;
    env.mem.w_ready_percent = 70;
  endtask

  // TWO OPEN BATCHES
  function fth_batch_plan wide_batch(int cands, int al_code, bit [31:0] deadline);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 4);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd30;
    desc.a[1] = 8'd50;
    desc.rnti_mask[0] = 8'b0011;
    desc.rnti_mask[1] = 8'b1100;
    desc.deadline = deadline;
    for (int c = 0; c < cands; c++) desc.add_candidate(3'(al_code), c, 4'b0011);
    plan = new(desc);
    plan.tx = new[cands];
    foreach (plan.tx[c]) if (c % 2 == 0) plan.tx[c] = env.traffic.random_tx(desc, c);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  task t_overlap();
    fth_job first;
    fth_job second;
    int aborted;
    int crossed;
    string trace;
    env.begin_test();
    perf_tests.start_probes();
    perf_tests.clear_probes();

    // A fills the engines while B lands in the other bank
    env.submit(wide_batch(32, AL_2, 0), first);
    env.submit(wide_batch(16, AL_4, 0), second);
    env.wait_done(timeout_for(96), "overlap");
    if (first.done && second.done) begin
      $display(
          "tb_top: overlap: first batch status at cycle %0d, second batch's first record at %0d",
          first.status_cycle, second.first_record_cycle);
    end

    // Some dispatch must meet a hypothesis of the other batch still decoding
    crossed = perf_tests.cross_slot_dispatches(trace);
    $display("tb_top: overlap: %0d dispatches while the other batch decoded, first %0s", crossed,
             trace);
    check(crossed > 0, "overlap: the two batches never decoded at the same time");

    // Again with a deadline that cuts the older batch short
    perf_tests.clear_probes();
    env.submit(wide_batch(32, AL_2, 3000), first);
    env.submit(wide_batch(16, AL_4, 0), second);
    env.wait_done(timeout_for(96), "overlap deadline");
    if (first.done) begin
      fth_job_code_e code;
      code = fth_job_code_e'(first.status[13:10]);
      foreach (first.batch.observed[h]) if (first.batch.observed[h] == HYP_ABORTED) aborted++;
      $display("tb_top: overlap: deadline batch ended with %0s, %0d hypotheses aborted",
               code.name(), aborted);
    end
    crossed = perf_tests.cross_slot_dispatches(trace);
    $display("tb_top: overlap: deadline run, %0d dispatches while the other batch decoded, first %0s",
             crossed, trace);
    perf_tests.clear_probes();
    check(!second.done || second.status[13:10] == JOB_OK, "batch after the deadline batch not OK");
  endtask

  // ILLEGAL BATCHES, LLRS SENT ANYWAY
  // One variant per rule, plus CAND_COUNT 0 (which leaves no hypotheses as
  // well) and a misaligned RESULT_ADDR. Each is followed by a good batch.
  task t_illegal();
    bit [31:0] drops;
    int dropped_beats;
    int variants;
    env.begin_test();
    for (int variant = 0; variant < NUM_RULES + 2; variant++) begin
      fth_batch_plan plan;
      fth_job job;
      bit [3:0] cand_skew;
      bit [3:0] result_skew;
      bit [NUM_RULES-1:0] want;
      fth_stream_beat_t beats[$];

      plan = small_batch();
      cand_skew = '0;
      result_skew = '0;
      want = '0;
      want[(variant<NUM_RULES)?variant : RULE_ALIGN] = 1'b1;
      case (variant)
        RULE_CAND_COUNT: begin
          while (plan.desc.table_entries.size() < MAX_CANDS + 1)
          plan.desc.add_candidate(AL_1, 0, '0);
          plan.tx = new[plan.desc.table_entries.size()] (plan.tx);
        end
        RULE_HYP_COUNT: foreach (plan.desc.table_entries[c]) plan.desc.table_entries[c][13:10] = '0;
        RULE_SIZE_A: plan.desc.a[1] = 8'd11;
        RULE_CAND_SIZE: plan.desc.table_entries[0][13:10] = 4'b0101;
        RULE_CAND_AL: plan.desc.table_entries[1][2:0] = 3'd6;
        RULE_CODE_RATE: begin
          plan.desc.table_entries[0][2:0] = AL_1;
          plan.desc.a[0] = 8'd100;
        end
        RULE_RNTI_REPEAT: plan.desc.rnti[1] = plan.desc.rnti[0];
        RULE_MASK_ZERO: plan.desc.rnti_mask[1] = 8'h00;
        RULE_MASK_INVALID: plan.desc.rnti_mask[0] = 8'b0100;
        RULE_ALIGN: cand_skew = 4'h8;
        NUM_RULES: result_skew = 4'h4;
        default: begin
          plan.desc.cand_count = 7'd0;
          want[RULE_CAND_COUNT] = 1'b1;
          want[RULE_HYP_COUNT] = 1'b1;
          want[RULE_ALIGN] = 1'b0;
        end
      endcase

      // Candidates whose code no longer exists carry noise
      foreach (plan.tx[c]) begin
        int al_code;
        fth_code code;
        if (plan.tx[c] == null) continue;
        al_code = plan.desc.entry_al_code(c);
        code = new(
            1'b1,
            int'(plan.desc.a[plan.tx[c].size]),
            (al_code <= AL_16) ? e_of_code(
                al_code
            ) : E_PER_CCE
        );
        if (!code.legal) plan.tx[c] = null;
        else plan.tx[c].payload = new[plan.desc.a[plan.tx[c].size]];
      end

      env.host.submit(plan, job, 1'b0, cand_skew, result_skew);
      check(plan.desc.violations() == want, $sformatf(
            "illegal variant %0d breaks rules %b", variant, plan.desc.violations()));
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);
      dropped_beats += beats.size();
      variants++;

      env.submit(small_batch(), job);
    end
    env.wait_done(timeout_for(3 * variants), "illegal");
    env.read_reg(REG_CNT_LLR_DROP, drops);
    check(int'(drops) == dropped_beats, $sformatf(
          "CNT_LLR_DROP %0d, illegal batches sent %0d beats", drops, dropped_beats));
    $display("tb_top: illegal: %0d illegal batches, %0d beats dropped", variants, drops);
  endtask

  // READ ERRORS BEFORE ACCEPTANCE
  task t_decerr();
    fth_batch_plan plan;
    fth_job job;
    bit [31:0] axi_errors;
    bit [31:0] drops;
    int dropped_beats;
    fth_stream_beat_t beats[$];
    env.begin_test();

    // Candidate-table read returns DECERR
    plan = small_batch();
    plan.table_resp = RESP_DECERR;
    env.submit(plan, job);
    dropped_beats += plan_beats(plan);
    env.submit(small_batch(), job);
    env.wait_done(timeout_for(6), "decerr table");
    check(env.mem.error_hits() > 0, "candidate-table DECERR never returned");
    env.mem.clear_errors();

    // Descriptor read returns SLVERR
    plan = small_batch();
    plan.desc_resp = RESP_SLVERR;
    env.submit(plan, job);
    dropped_beats += plan_beats(plan);
    env.submit(small_batch(), job);
    env.wait_done(timeout_for(6), "slverr descriptor");
    check(env.mem.error_hits() > 0, "descriptor SLVERR never returned");
    env.mem.clear_errors();

    env.read_reg(REG_CNT_AXI_ERR, axi_errors);
    env.read_reg(REG_CNT_LLR_DROP, drops);
    check(axi_errors >= 2, $sformatf("CNT_AXI_ERR %0d after two failed reads", axi_errors));
    check(int'(drops) == dropped_beats, $sformatf(
          "CNT_LLR_DROP %0d, failed batches sent %0d beats", drops, dropped_beats));
  endtask

  // LATE LLRS OF FAILED BATCHES
  // Batches 4 to 7 fail before acceptance, and their LLRs reach the port only
  // after batch 8 with the same candidates is queued. Every one of them must
  // be dropped, or batch 8 decodes stale LLRs.
  function fth_batch_plan search_space();
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd24;
    desc.a[1] = 8'd56;
    desc.rnti_mask[0] = 8'b11;
    desc.rnti_mask[1] = 8'b01;
    desc.add_candidate(AL_2, 0, 4'b0011);
    desc.add_candidate(AL_4, 4, 4'b0011);
    desc.add_candidate(AL_8, 8, 4'b0011);
    plan = new(desc);
    plan.tx = new[3];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.random_tx(desc, c);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  task t_late_llrs();
    fth_batch_plan late[4];
    fth_job jobs[9];
    fth_stream_beat_t beats[$];
    bit [31:0] drops;
    int late_beats;
    env.begin_test();

    for (int b = 0; b < 4; b++) env.submit(search_space(), jobs[b]);
    env.wait_done(timeout_for(24), "late_llrs 0 to 3");

    // Four failures: two illegal, one table DECERR, one descriptor SLVERR
    foreach (late[i]) late[i] = search_space();
    late[0].desc.rnti[1] = late[0].desc.rnti[0];
    late[1].desc.rnti_mask[1] = 8'h00;
    late[2].table_resp = RESP_DECERR;
    late[3].desc_resp = RESP_SLVERR;
    foreach (late[i]) env.host.submit(late[i], jobs[4+i]);
    env.wait_done(timeout_for(4), "late_llrs 4 to 7");
    env.mem.clear_errors();

    // Batch 8 queued, then the stale LLRs, then its own
    env.host.submit(search_space(), jobs[8]);
    foreach (late[i]) begin
      env.traffic.stream(late[i], 4 + i, beats);
    end
    late_beats = beats.size();
    env.traffic.stream(jobs[8].plan, 8, beats);
    env.llr.push(beats);
    env.wait_done(timeout_for(6), "late_llrs 8");

    env.read_reg(REG_CNT_LLR_DROP, drops);
    check(int'(drops) == late_beats, $sformatf("CNT_LLR_DROP %0d, late beats %0d", drops, late_beats
          ));
    check(jobs[8].done && jobs[8].status[13:10] == JOB_OK, "batch 8 not completed OK");
    if (jobs[8].done) check_sent(jobs[8]);
  endtask

  // MALFORMED CANDIDATES
  // Batch X has eight AL 2 candidates: 0, 5 and 6 good, 1 one beat short, 2
  // one beat long, 3 with a wrong last TKEEP, 4 good and then repeated, 7
  // never sent, and a ninth candidate index out of range. Batch Y's beats end
  // X's ingest, so candidate 7 fails too.
  task t_llr_errors();
    fth_batch_plan           plan;
    fth_job                  job;
    fth_job                  next;
    fth_stream_beat_t        beats  [ $];
    bit               [31:0] errors;
    int                      logged;
    int                      ended;
    int                      spare  [];
    env.begin_test();

    plan = wide_batch(8, AL_2, 0);
    env.host.submit(plan, job);
    env.traffic.make_all_llrs(plan);
    spare = new[216];
    foreach (spare[k]) spare[k] = env.rng.range(-32, 31);
    env.traffic.cand_beats(0, 0, plan.llr[0], beats);
    env.traffic.cand_beats(0, 1, plan.llr[1], beats, 13);
    env.traffic.cand_beats(0, 2, plan.llr[2], beats, 15);
    env.traffic.cand_beats(0, 3, plan.llr[3], beats, -1, 16'h0FFF);
    env.traffic.cand_beats(0, 4, plan.llr[4], beats);
    env.traffic.cand_beats(0, 5, plan.llr[5], beats);
    env.traffic.cand_beats(0, 4, spare, beats);
    env.traffic.cand_beats(0, 9, spare, beats);
    env.traffic.cand_beats(0, 6, plan.llr[6], beats);
    env.llr.push(beats);
    env.submit(small_batch(), next);
    env.wait_done(timeout_for(20), "llr_errors");

    logged = env.sb.ingest.llr_errors;
    ended  = env.sb.ingest.ended_without_tlast;
    env.read_reg(REG_CNT_LLR_ERR, errors);
    check(logged == 5 && ended == 1, $sformatf(
          "ingest model counts %0d malformed and %0d ended candidates, test sent 5 and 1",
          logged,
          ended
          ));
    check(int'(errors) >= logged && int'(errors) <= logged + ended, $sformatf(
          "CNT_LLR_ERR %0d, expected %0d to %0d", errors, logged, logged + ended));
    if (job.done) begin
      foreach (job.batch.hyps[h]) begin
        int c;
        c = job.batch.hyps[h].cand;
        if (c inside {1, 2, 3, 7}) begin
          check(job.batch.observed[h] == HYP_LLR_ERROR, $sformatf(
                "hyp %0d of malformed candidate %0d is %0s", h, c, job.batch.observed[h].name()));
        end
      end
    end
    check(next.done && next.status[13:10] == JOB_OK, "batch after the malformed one not OK");
  endtask

  // MALFORMED FIRST BEATS
  // No candidate is shorter than the seven beats of AL 1, so a first beat
  // with TLAST is malformed whatever its TKEEP, and so is a first beat without
  // TLAST that leaves lanes unkept. Batch X ends on a one-beat candidate and
  // must complete with no later beat. Y and Z are bound before their beats go
  // out at full rate, and they meet on a one-beat candidate on each side. The
  // DCIs of malformed candidates are taken out of the plans after their LLRs
  // are made, so that check_sent looks only for the others.
  localparam bit [11:0] REG_IRQ_STATUS = 12'h0E0;
  localparam bit [11:0] REG_ERRLOG_STAT = 12'h140;
  localparam bit [11:0] REG_ERRLOG_DATA0 = 12'h144;
  localparam bit [11:0] REG_ERRLOG_POP = 12'h158;
  localparam int LOG_LLR = 4;

  // One beat of candidate c with the given TKEEP and TLAST
  function void lone_beat(int seq, int c, int llr[], bit [LLR_LANES-1:0] keep, bit last,
                          ref fth_stream_beat_t beats[$]);
    fth_stream_beat_t beat;
    env.traffic.cand_beats(seq, c, llr, beats, 1, keep);
    beat = beats.pop_back();
    beat.last = last;
    beats.push_back(beat);
  endfunction

  // Every beat of candidate c, the first with lanes unkept
  function void short_first(int seq, int c, int llr[], bit [LLR_LANES-1:0] keep,
                            ref fth_stream_beat_t beats[$]);
    int first;
    first = beats.size();
    env.traffic.cand_beats(seq, c, llr, beats);
    beats[first].keep = keep;
  endfunction

  // Pops the error log and counts its LLR entries by batch sequence number
  task llr_log(ref int by_seq[int], output int others);
    bit [31:0] stat;
    bit [31:0] word;
    by_seq.delete();
    others = 0;
    for (int guard = 0; guard < 32; guard++) begin
      env.read_reg(REG_ERRLOG_STAT, stat);
      if (stat[4:0] == 0) break;
      env.read_reg(REG_ERRLOG_DATA0, word);
      if (word[3:0] != 4'(LOG_LLR)) others++;
      else if (by_seq.exists(int'(word[31:16]))) by_seq[int'(word[31:16])]++;
      else by_seq[int'(word[31:16])] = 1;
      env.apb.write(REG_ERRLOG_POP, 32'h1);
    end
  endtask

  function void check_llr_counts(int logged, int ended, int want_logged, string what);
    check(logged == want_logged && ended == 0, $sformatf(
          "%0s: ingest model counts %0d malformed and %0d ended candidates, test sent %0d and 0",
          what,
          logged,
          ended,
          want_logged
          ));
  endfunction

  // Outcome of every hypothesis of the listed candidates
  function void check_cands(fth_job job, int cands[], bit malformed, string what);
    if (!job.done) return;
    foreach (job.batch.hyps[h]) begin
      int c;
      fth_hyp_code_e want;
      bit listed;
      c = job.batch.hyps[h].cand;
      listed = 1'b0;
      foreach (cands[i]) if (cands[i] == c) listed = 1'b1;
      if (!listed) continue;
      want = malformed ? HYP_LLR_ERROR : HYP_DETECTED;
      check(job.batch.observed[h] == want, $sformatf(
            "%0s: hyp %0d of candidate %0d is %0s, expected %0s",
            what,
            h,
            c,
            job.batch.observed[h].name(),
            want.name()
            ));
    end
  endfunction

  task t_llr_first_beat();
    fth_job           job;
    fth_job           pair      [2];
    fth_job           next;
    fth_stream_beat_t beats     [$];
    int               seq;
    int               spare     [];
    int               log_count [int];
    int               log_other;
    int               logged;
    int               dropped;
    bit        [31:0] errors;
    bit        [31:0] drops;
    bit        [31:0] irq;
    int               bad_x     [] = '{0, 2, 3, 4, 5, 8};
    int               good_x    [] = '{1, 6, 7, 9};
    int               bad_y     [] = '{2};
    int               good_y    [] = '{0, 1};
    int               bad_z     [] = '{1, 2};
    int               good_z    [] = '{0};
    env.begin_test();

    // Batch X, candidates 0 to 9
    env.host.submit(
        level_batch(repeated('{AL_1, AL_1, AL_16, AL_2, AL_4, AL_8, AL_2, AL_1, AL_2, AL_4}, 1)),
        job);
    seq = job.batch.seq;
    env.traffic.make_all_llrs(job.plan);
    spare = new[E_PER_CCE];
    foreach (spare[k]) spare[k] = env.rng.range(-32, 31);
    lone_beat(seq, 0, job.plan.llr[0], last_keep_of_e(E_PER_CCE), 1'b1, beats);
    env.traffic.cand_beats(seq, 1, job.plan.llr[1], beats);
    lone_beat(seq, 3, job.plan.llr[3], 16'h0001, 1'b1, beats);
    short_first(seq, 4, job.plan.llr[4], 16'h00FF, beats);
    lone_beat(seq, 5, job.plan.llr[5], 16'h7FFF, 1'b0, beats);
    env.traffic.cand_beats(seq, 6, job.plan.llr[6], beats);
    env.traffic.cand_beats(seq, 7, job.plan.llr[7], beats);
    lone_beat(seq, 7, spare, last_keep_of_e(E_PER_CCE), 1'b1, beats);
    lone_beat(seq, 8, spare, '1, 1'b1, beats);
    env.traffic.cand_beats(seq, 8, job.plan.llr[8], beats);
    lone_beat(seq, 10, spare, '1, 1'b1, beats);
    lone_beat(seq, 63, spare, 16'h0003, 1'b0, beats);
    env.traffic.cand_beats(seq, 9, job.plan.llr[9], beats);
    lone_beat(seq, 2, job.plan.llr[2], '1, 1'b1, beats);
    env.llr.push(beats);
    foreach (bad_x[i]) job.plan.tx[bad_x[i]] = null;
    env.wait_done(timeout_for(10), "llr_first_beat X");

    logged  = env.sb.ingest.llr_errors;
    dropped = env.sb.ingest.dropped_malformed + env.sb.ingest.dropped_by_sequence;
    check_llr_counts(logged, env.sb.ingest.ended_without_tlast, 10, "X");
    check_cands(job, bad_x, 1'b1, "X");
    check_cands(job, good_x, 1'b0, "X");
    if (job.done) check_sent(job);
    env.read_reg(REG_CNT_LLR_ERR, errors);
    env.read_reg(REG_CNT_LLR_DROP, drops);
    env.read_reg(REG_IRQ_STATUS, irq);
    check(int'(errors) == logged, $sformatf("X: CNT_LLR_ERR %0d, expected %0d", errors, logged));
    check(int'(drops) == dropped, $sformatf("X: CNT_LLR_DROP %0d, expected %0d", drops, dropped));
    check(irq[2], "X: IRQ_STATUS.ERROR clear after LLR errors");
    llr_log(log_count, log_other);
    check(log_other == 0 && log_count.num() == 1 && log_count.exists(seq) &&
              log_count[seq] == logged, $sformatf(
          "X: error log holds %0d LLR entries of batch %0d and %0d others, expected %0d",
          log_count.exists(seq) ? log_count[seq] : 0,
          seq,
          log_other,
          logged
          ));
    $display("tb_top: llr_first_beat: X %0d LLR errors, %0d beats dropped", errors, drops);

    // Y ends and Z starts on a one-beat candidate at full rate
    env.llr.stall_percent = 0;
    env.host.submit(level_batch(repeated('{AL_2, AL_4, AL_1}, 1)), pair[0]);
    env.host.submit(level_batch(repeated('{AL_1, AL_2, AL_4}, 1)), pair[1]);
    wait_accepted(2, "llr_first_beat Y and Z");
    beats = {};
    foreach (pair[i]) env.traffic.make_all_llrs(pair[i].plan);
    seq = pair[0].batch.seq;
    env.traffic.cand_beats(seq, 0, pair[0].plan.llr[0], beats);
    env.traffic.cand_beats(seq, 1, pair[0].plan.llr[1], beats);
    lone_beat(seq, 2, pair[0].plan.llr[2], last_keep_of_e(E_PER_CCE), 1'b1, beats);
    seq = pair[1].batch.seq;
    lone_beat(seq, 1, pair[1].plan.llr[1], '1, 1'b1, beats);
    env.traffic.cand_beats(seq, 0, pair[1].plan.llr[0], beats);
    short_first(seq, 2, pair[1].plan.llr[2], 16'h0FFF, beats);
    env.llr.push(beats);
    foreach (bad_y[i]) pair[0].plan.tx[bad_y[i]] = null;
    foreach (bad_z[i]) pair[1].plan.tx[bad_z[i]] = null;
    env.wait_done(timeout_for(6), "llr_first_beat Y and Z");
    env.llr.stall_percent = 20;

    check_llr_counts(env.sb.ingest.llr_errors - logged, env.sb.ingest.ended_without_tlast, 3,
                     "Y and Z");
    logged  = env.sb.ingest.llr_errors;
    dropped = env.sb.ingest.dropped_malformed + env.sb.ingest.dropped_by_sequence;
    check_cands(pair[0], bad_y, 1'b1, "Y");
    check_cands(pair[0], good_y, 1'b0, "Y");
    check_cands(pair[1], bad_z, 1'b1, "Z");
    check_cands(pair[1], good_z, 1'b0, "Z");
    foreach (pair[i]) if (pair[i].done) check_sent(pair[i]);
    env.read_reg(REG_CNT_LLR_ERR, errors);
    env.read_reg(REG_CNT_LLR_DROP, drops);
    check(int'(errors) == logged, $sformatf("Y and Z: CNT_LLR_ERR %0d, expected %0d", errors, logged
          ));
    check(int'(drops) == dropped, $sformatf("Y and Z: CNT_LLR_DROP %0d, expected %0d", drops,
                                            dropped));
    llr_log(log_count, log_other);
    check(log_other == 0 && log_count.num() == 2 &&
              log_count.exists(pair[0].batch.seq) && log_count[pair[0].batch.seq] == 1 &&
              log_count.exists(pair[1].batch.seq) && log_count[pair[1].batch.seq] == 2,
          $sformatf("Y and Z: error log holds LLR entries of %0d batches and %0d others", log_count.num(),
                    log_other));

    // The next batch decodes as usual
    env.submit(small_batch(), next);
    env.wait_done(timeout_for(3), "llr_first_beat next");
    check(next.done && next.status[13:10] == JOB_OK, "batch after the malformed first beats not OK");
  endtask

  // HOST ABORT UNDER LOAD
  task t_abort();
    fth_job job;
    fth_job next;
    longint limit;
    env.begin_test();
    env.submit(wide_batch(32, AL_4, 0), job);
    limit = env.ctl.cycle + 100000;
    while (job.beat_writes.num() < 8 && !job.done && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    job.batch.abort_window = 1'b1;
    env.apb.write(REG_CMD, 32'h1);
    env.wait_done(timeout_for(64), "abort");
    if (job.done) begin
      fth_job_code_e code;
      int aborted;
      code = fth_job_code_e'(job.status[13:10]);
      foreach (job.batch.observed[h]) if (job.batch.observed[h] == HYP_ABORTED) aborted++;
      $display("tb_top: abort: batch ended with %0s, %0d of %0d hypotheses aborted", code.name(),
               aborted, job.batch.hyps.size());
    end
    env.submit(small_batch(), next);
    env.wait_done(timeout_for(3), "abort next");
    check(next.done && next.status[13:10] == JOB_OK, "batch after the abort not OK");
  endtask

  // ABORT AND DEADLINE IN ONE CYCLE
  // The acceptance cycle is not seen at the ports, so each attempt aims the
  // CMD write from the doorbell with the latency measured on the previous
  // one, and the cycles are recovered afterwards from the status count and
  // the summary's B response. The batch gets no LLRs, so nothing resolves
  // before the abort or the deadline. Every attempt is checked exactly, and
  // the test ends once the abort has acted one cycle before, in and one
  // cycle after the deadline cycle.
  task t_abort_deadline();
    int deadline;
    int latency;
    int skews[int];
    deadline = 400;
    env.begin_test();
    repeat (2048) @(posedge env.ctl.clk);
    env.mem.read_latency_min = 8;
    env.mem.read_latency_max = 8;
    env.mem.ar_ready_percent = 100;
    env.mem.r_valid_percent = 100;
    env.apb.idle_percent = 0;

    latency = 60;
    for (int attempt = 0; attempt < 24 && skews.num() < 3; attempt++) begin
      fth_batch_plan plan;
      fth_job job;
      longint doorbell;
      longint command;
      longint target;
      longint accepted;
      longint passes;
      int skew;
      fth_job_code_e want;
      fth_job_code_e got;
      plan = small_batch();
      plan.desc.deadline = 32'(deadline);
      env.host.submit(plan, job);
      doorbell = env.ctl.cycle;
      job.batch.abort_window = 1'b1;

      // Aim the write so that its access phase ends one cycle before the
      // deadline cycle, moved by one cycle either way on some attempts
      target = doorbell + latency + deadline + (attempt % 3) - 1;
      while (env.ctl.cycle < target - 2) @(posedge env.ctl.clk);
      env.apb.write(REG_CMD, 32'h1);
      command = env.ctl.cycle;
      env.wait_done(timeout_for(4), "abort_deadline");
      if (!job.done) break;

      // Cycles recovered from the status, abort acting at command + 1
      accepted = job.last_resp_cycle - longint'(job.status[95:64]) + 1;
      passes = accepted + deadline + 1;
      latency = int'(accepted - doorbell);
      skew = int'(command + 1 - passes);
      want = (skew <= 0) ? JOB_ABORTED : JOB_DEADLINE;
      got = fth_job_code_e'(job.status[13:10]);
      $display(
          "tb_top: abort_deadline: attempt %0d: doorbell %0d, CMD %0d, accepted %0d, abort acts %0d cycles from the deadline, %0s",
          attempt, doorbell, command, accepted, skew, got.name());
      check(got == want, $sformatf(
            "abort_deadline: abort %0d cycles from the deadline gave %0s, expected %0s", skew,
            got.name(), want.name()));
      if (skew >= -1 && skew <= 1) skews[skew] = 1;
    end
    check(skews.exists(0), "abort_deadline: abort never acted in the deadline cycle");
    env.apb.idle_percent = 30;
    env.mem.read_latency_min = 2;
    env.mem.read_latency_max = 40;
    env.mem.ar_ready_percent = 60;
    env.mem.r_valid_percent = 80;
  endtask

  // INGEST RATE AT EVERY LEVEL WHILE ENGINES LOAD
  // Two batches of 32 candidates per level. Both are bound before their beats
  // are sent, so the span of a batch holds no wait for a bank, and the
  // engines load each candidate from the bank that is still filling.
  task t_ingest_rate();
    localparam int SCRUB_CYCLES = 2048;  // deepest RAM wrapper, one word per cycle
    localparam int BIND_CYCLES = 2000;
    bit [AL_W-1:0] levels[] = '{AL_1, AL_2, AL_4, AL_8, AL_16};
    env.llr.stall_percent = 0;
    env.begin_test();
    // begin_test resets the block and does not wait for the scrub, which
    // holds off the descriptor fetch.
    repeat (SCRUB_CYCLES) @(posedge env.ctl.clk);
    foreach (levels[l]) begin
      fth_job jobs[2];
      int cand_beats;
      cand_beats = (108 * (1 << levels[l]) + 15) / 16;
      foreach (jobs[i]) begin
        fth_srch_desc  desc;
        fth_batch_plan plan;
        desc = new();
        env.traffic.fill_rntis(desc, 1);
        desc.size_valid = 4'b0001;
        desc.a[0] = (levels[l] == AL_1) ? 8'd40 : 8'd100;
        desc.rnti_mask[0] = 8'b1;
        for (int c = 0; c < 32; c++) desc.add_candidate(levels[l], (c % 8) << levels[l], 4'b0001);
        plan = new(desc);
        plan.tx = new[32];
        foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, 0, 0);
        env.traffic.in_order(plan);
        env.host.submit(plan, jobs[i]);
      end
      repeat (BIND_CYCLES) @(posedge env.ctl.clk);
      foreach (jobs[i]) begin
        fth_stream_beat_t beats[$];
        env.traffic.stream(jobs[i].plan, jobs[i].batch.seq, beats);
        env.llr.push(beats);
      end
      env.wait_done(timeout_for(64), "ingest_rate");

      foreach (jobs[i]) begin
        longint first;
        longint last;
        int count;
        int percent;
        count   = beats_of_seq(jobs[i].batch.seq, first, last);
        percent = (count > 0) ? int'((100 * longint'(count)) / (last - first + 1)) : 0;
        $display("tb_top: ingest_rate: AL %0d batch %0d took %0d beats in %0d cycles (%0d%%)",
                 1 << levels[l], i, count, last - first + 1, percent);
        check(count == 32 * cand_beats && percent >= ingest_min_percent, $sformatf(
              "AL %0d ingest rate %0d%% below %0d%%", 1 << levels[l], percent, ingest_min_percent));
      end
    end
    env.llr.stall_percent = 20;
  endtask

  // INGEST WITH LEVELS FALLING AND RISING IN ONE BATCH
  // Pairs of batches are bound before their beats go out at full rate, so a
  // gap after the first beat of a batch is a stall of the port. Every
  // candidate carries a DCI, so engines load each one as its TLAST lands,
  // from the bank still filling.
  function fth_batch_plan level_batch(level_queue_t levels);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 1);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd40;
    desc.a[1] = 8'd100;
    desc.rnti_mask[0] = 8'b1;
    desc.rnti_mask[1] = 8'b1;
    foreach (levels[c]) begin
      desc.add_candidate(levels[c], (c << levels[c]) % 128,
                         (levels[c] == AL_1) ? 4'b0001 : 4'b0010);
    end
    plan = new(desc);
    plan.tx = new[levels.size()];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, (levels[c] == AL_1) ? 0 : 1, 0);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  function level_queue_t repeated(bit [AL_W-1:0] pattern[], int times);
    level_queue_t levels;
    repeat (times) foreach (pattern[i]) levels.push_back(pattern[i]);
    return levels;
  endfunction

  function int cand_al(fth_batch_plan plan, int c);
    return al_of_code(plan.desc.entry_al_code(c));
  endfunction

  function string level_list(fth_batch_plan plan);
    string text;
    text = "";
    for (int c = 0; c < plan.cand_count(); c++) begin
      text = {text, (c == 0) ? "" : ",", $sformatf("%0d", cand_al(plan, c))};
    end
    return text;
  endfunction

  // Stall cycles after the first beat of a batch, each gap named by the beat
  // that waited and the candidate before it
  function void ingest_gaps(fth_job job, output int count, output longint first,
                            output longint last, output int stalls, output string gaps[$]);
    longint previous;
    int cand;
    int beat;
    int earlier;
    count = 0;
    first = -1;
    last = -1;
    stalls = 0;
    gaps = {};
    cand = -1;
    earlier = -1;
    foreach (env.llr.accepted[i]) begin
      int gap;
      if (fth_srch_ingest::user_seq(env.llr.accepted[i]) != job.batch.seq) continue;
      if (fth_srch_ingest::user_cand(env.llr.accepted[i]) != cand) begin
        earlier = cand;
        cand = fth_srch_ingest::user_cand(env.llr.accepted[i]);
        beat = 0;
      end
      gap = (count == 0) ? 0 : int'(env.llr.accept_cycle[i] - previous) - 1;
      if (gap > 0) begin
        string text;
        int al;
        stalls += gap;
        al = cand_al(job.plan, cand);
        text =
            $sformatf("%0d cycles before beat %0d of candidate %0d (AL %0d)", gap, beat, cand, al);
        if (earlier >= 0) begin
          al   = cand_al(job.plan, earlier);
          text = {text, $sformatf(" after candidate %0d (AL %0d)", earlier, al)};
        end
        gaps.push_back(text);
      end
      if (count == 0) first = env.llr.accept_cycle[i];
      previous = env.llr.accept_cycle[i];
      last = previous;
      beat++;
      count++;
    end
  endfunction

  task t_ingest_levels();
    level_queue_t orders[$];
    level_queue_t levels;
    bit [AL_W-1:0] all_levels[] = '{AL_1, AL_2, AL_4, AL_8, AL_16};
    fth_rng rng;
    rng = new(env.seed, 300);  // same orders whatever ran before
    env.llr.stall_percent = 0;
    env.begin_test();
    perf_tests.start_probes();

    // Falling and rising within a batch
    orders.push_back(repeated('{AL_16, AL_1, AL_16, AL_2, AL_8, AL_1}, 4));
    orders.push_back(repeated('{AL_16, AL_1, AL_1, AL_1, AL_1, AL_1, AL_1, AL_1}, 3));
    orders.push_back(repeated('{AL_1, AL_2, AL_4, AL_8, AL_16, AL_8, AL_4, AL_2, AL_1}, 3));
    orders.push_back(repeated('{AL_16, AL_8, AL_4, AL_2, AL_1}, 5));

    // Short cases, with every program compiled by now so that engines load
    // while these fill
    orders.push_back(repeated('{AL_16, AL_1, AL_2, AL_4, AL_8}, 1));
    orders.push_back(repeated('{AL_8, AL_1, AL_4, AL_8}, 1));

    // Random orders over every level
    repeat (2) begin
      levels = {};
      repeat (32) levels.push_back(all_levels[rng.range(0, 4)]);
      orders.push_back(levels);
    end

    for (int pair = 0; pair < orders.size() / 2; pair++) begin
      fth_job jobs[2];
      foreach (jobs[i]) env.host.submit(level_batch(orders[2*pair+i]), jobs[i]);
      wait_accepted(2, "ingest_levels");
      perf_tests.clear_probes();
      foreach (jobs[i]) begin
        fth_stream_beat_t beats[$];
        env.traffic.stream(jobs[i].plan, jobs[i].batch.seq, beats);
        env.llr.push(beats);
      end
      env.wait_done(timeout_for(64), "ingest_levels");

      foreach (jobs[i]) begin
        longint first;
        longint last;
        int count;
        int stalls;
        int loads;
        int sent;
        string gaps[$];
        ingest_gaps(jobs[i], count, first, last, stalls, gaps);
        loads = perf_tests.dispatches_between(first, last);
        $display(
            "tb_top: ingest_levels: batch %0d (AL %0s) took %0d beats, %0d cycles after its first (%0.3f beats per cycle), %0d dispatches while filling, %0d stall cycles in %0d gaps",
            jobs[i].batch.seq, level_list(jobs[i].plan), count, last - first,
            (last > first) ? real'(count - 1) / real'(last - first) : 0.0, loads, stalls,
            gaps.size());
        foreach (gaps[g]) begin
          $display("tb_top: ingest_levels: batch %0d, %0s", jobs[i].batch.seq, gaps[g]);
        end
        sent = plan_beats(jobs[i].plan);
        check(count == sent, $sformatf(
              "ingest_levels: batch %0d took %0d beats, %0d sent", jobs[i].batch.seq, count, sent));
        check(stalls == 0, $sformatf(
              "ingest_levels: batch %0d stalled %0d cycles after its first beat",
              jobs[i].batch.seq,
              stalls
              ));
        check(loads > 0, $sformatf(
              "ingest_levels: batch %0d saw no engine load while filling", jobs[i].batch.seq));
        if (jobs[i].done) check_sent(jobs[i]);
      end
    end
    env.llr.stall_percent = 20;
  endtask

  // RESET IN MID-TRAFFIC
  task t_reset();
    fth_batch_plan plan;
    fth_job job;
    bit [31:0] value;
    bit ready;
    longint limit;
    longint busy_cycle;
    longint release_cycle;
    bit [31:0] status_value;
    bit [31:0] odd_status;
    int scrub_cycles;
    scrub_cycles = 2048;
    odd_status = 32'h7;
    env.begin_test();

    // Traffic under way
    env.submit(wide_batch(16, AL_4, 0), job);
    limit = env.ctl.cycle + 50000;
    while (job.beat_writes.num() == 0 && !job.done && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    repeat (env.rng.range(0, 200)) @(posedge env.ctl.clk);
    check(!job.done, "batch finished before the reset");

    // Reset, then an access in the first cycle after it
    env.assert_reset();
    repeat (6) @(posedge env.ctl.clk);
    env.sb.reset();
    env.host.reset_state();
    env.ctl.rst_n <= 1'b1;
    release_cycle = env.ctl.cycle;
    env.apb.read_at_release(REG_ID, value, ready);
    check(ready && value == ID_VALUE, $sformatf(
          "first access after reset: ready %0d ID %h", ready, value));
    env.apb.idle_percent = 0;
    busy_cycle = env.ctl.cycle;
    env.apb.read(REG_STATUS, status_value);
    check(status_value[0], "SCRUB_BUSY clear straight after reset");

    // Rings set up and a doorbell rung during the scrub
    env.host.start();
    plan = wide_batch(8, AL_2, 0);
    env.submit(plan, job);
    limit = env.ctl.cycle;
    env.apb.read(REG_STATUS, status_value);
    check(status_value[0], "scrub ended before the doorbell, case not reached");
    while (status_value[0] && env.ctl.cycle < release_cycle + 200000) begin
      busy_cycle = limit;
      limit = env.ctl.cycle;
      if (status_value != 32'h7) odd_status = status_value;
      env.apb.read(REG_STATUS, status_value);
    end
    check(odd_status == 32'h7, $sformatf(
          "STATUS read as %h during the scrub with a doorbell rung, expected 7", odd_status));
    env.apb.idle_percent = 30;
    $display("tb_top: reset: SCRUB_BUSY read as 1 at cycle %0d after release",
             busy_cycle - release_cycle);

    // A read takes two or three cycles, so the last busy read starts near the end
    check(busy_cycle - release_cycle >= scrub_cycles - 6 &&
              busy_cycle - release_cycle <= scrub_cycles + 2, $sformatf(
          "SCRUB_BUSY last read as 1 at cycle %0d, scrub lasts %0d cycles",
          busy_cycle - release_cycle, scrub_cycles));
    check(
        env.mem.first_read_cycle < 0 || env.mem.first_read_cycle > busy_cycle, $sformatf(
        "descriptor fetched at cycle %0d during the scrub", env.mem.first_read_cycle - release_cycle
        ));
    foreach (env.llr.accept_cycle[i]) begin
      if (env.llr.accept_cycle[i] > release_cycle && env.llr.accept_cycle[i] <= busy_cycle) begin
        check(1'b0, "LLR beat accepted during the scrub");
        break;
      end
    end
    env.wait_done(timeout_for(16), "reset");
    check(job.done, "batch after reset did not complete");

    // STATUS read in a quiet reset of four edges
    env.assert_reset();
    repeat (2) @(posedge env.ctl.clk);
    fork
      env.apb.read_in_reset(REG_STATUS, status_value);
      begin
        repeat (4) @(posedge env.ctl.clk);
        env.sb.reset();
        env.host.reset_state();
        env.ctl.rst_n <= 1'b1;
      end
    join
    check(status_value == 32'h3, $sformatf("STATUS set up in reset read as %h, expected 3",
                                           status_value));

    // STATUS from the first cycle after a quiet reset to the end of the scrub
    env.assert_reset();
    repeat (4) @(posedge env.ctl.clk);
    env.sb.reset();
    env.host.reset_state();
    env.ctl.rst_n <= 1'b1;
    release_cycle = env.ctl.cycle;
    env.apb.read_at_release(REG_STATUS, status_value, ready);
    check(ready && status_value == 32'h7, $sformatf(
          "STATUS in the first cycle after reset: ready %0d value %h, expected 7", ready,
          status_value));
    env.apb.idle_percent = 0;
    odd_status = 32'h7;
    while (status_value[0] && env.ctl.cycle < release_cycle + 20000) begin
      if (status_value != 32'h7) odd_status = status_value;
      env.apb.read(REG_STATUS, status_value);
    end
    env.apb.idle_percent = 30;
    check(odd_status == 32'h7, $sformatf("STATUS read as %h during a quiet scrub, expected 7",
                                         odd_status));
    check(status_value == 32'h6, $sformatf("STATUS read as %h after a quiet scrub, expected 6",
                                           status_value));
  endtask

  // RESETS OF ONE EDGE
  // Every register with its reset value. STATUS is live and reads 0x7 until
  // the scrub ends.
  task check_reset_values(string what);
    bit [11:0] addrs[$];
    bit [31:0] values[$];
    bit [31:0] value;
    string wrong;
    addrs = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020};
    values = '{
        ID_VALUE,
        32'h0001_0000,
        0,
        0,
        32'h7,
        32'((1 << engines) - 1),
        0,
        32'h0010_0004,
        32'h0004_0100
    };

    // Ring registers
    for (int ring = 0; ring < 4; ring++) begin
      int last;
      last = (ring == 0) ? 5 : 4;  // the search descriptor ring adds SRCH_SEQ
      for (int i = 0; i <= last; i++) begin
        addrs.push_back(12'('h040 + 'h20 * ring + 4 * i));
        values.push_back(0);
      end
    end

    // Thresholds and interrupt
    for (int al = 0; al < NUM_AL; al++) begin
      addrs.push_back(REG_THR_AL1 + 12'(4 * al));
      values.push_back(32'hFFF);
    end
    addrs = {addrs, 12'h0E0, 12'h0E4, 12'h0E8, 12'h0EC};
    values = {values, 32'h0, 32'h0, 32'h1, 32'h0};

    // Counters and error log
    for (int offset = 'h100; offset <= 'h158; offset += 4) begin
      addrs.push_back(12'(offset));
      values.push_back(0);
    end

    wrong = "";
    foreach (addrs[i]) begin
      env.apb.read(addrs[i], value);
      if (value != values[i]) wrong = {wrong, $sformatf(" %h:%h/%h", addrs[i], value, values[i])};
    end
    check(wrong == "", $sformatf("%0s: registers after reset (offset:read/expected)%0s", what,
                                 wrong));
  endtask

  // Drops i_rst_n for the next edge alone. The caller has kept the APB port
  // and the host threads quiet.
  task pulse_reset(output longint release_cycle);
    env.ctl.rst_n <= 1'b0;
    env.host.running = 1'b0;
    @(posedge env.ctl.clk);
    env.llr.flush();
    env.sb.reset();
    env.host.reset_state();
    env.mem.first_read_cycle = -1;
    env.ctl.rst_n <= 1'b1;
    release_cycle = env.ctl.cycle;
  endtask

  // Reset values, then rings and a batch rung during the scrub, then
  // SCRUB_BUSY until it clears. The batch must equal the model.
  task recover(string what, longint release_cycle, bit with_encode);
    localparam int SCRUB_CYCLES = 2048;
    fth_job job;
    fth_enc_job encode_job;
    bit [31:0] value;
    longint last_busy;
    longint first_clear;
    bit [31:0] odd_status;

    check_reset_values(what);
    env.host.start();
    if (with_encode) enc_tests.enc.start();
    env.submit(level_batch('{AL_8, AL_1}), job);
    if (with_encode) enc_tests.submit_random(encode_job);

    last_busy = -1;
    first_clear = -1;
    odd_status = 32'h7;
    while (first_clear < 0 && env.ctl.cycle < release_cycle + 4 * SCRUB_CYCLES) begin
      longint at;
      at = env.ctl.cycle;
      env.apb.read(REG_STATUS, value);
      if (!value[0]) first_clear = at;
      else last_busy = at;
      if (value[0] && value != 32'h7) odd_status = value;
    end
    check(odd_status == 32'h7, $sformatf("%0s: STATUS read as %h during the scrub, expected 7",
                                         what, odd_status));
    check(last_busy >= 0 && first_clear > 0 && last_busy - release_cycle < SCRUB_CYCLES + 2 &&
              first_clear - release_cycle >= SCRUB_CYCLES - 2, $sformatf(
          "%0s: SCRUB_BUSY last read 1 at cycle %0d and first read 0 at %0d after reset, scrub lasts %0d",
          what, last_busy - release_cycle, first_clear - release_cycle, SCRUB_CYCLES));
    check(
        env.mem.first_read_cycle < 0 || env.mem.first_read_cycle > last_busy, $sformatf(
        "%0s: descriptor fetched at cycle %0d, during the scrub", what,
        env.mem.first_read_cycle - release_cycle));

    env.wait_done(timeout_for(2), what);
    check(job.done && job.status[13:10] == JOB_OK, $sformatf("%0s: batch after reset not OK", what));
    if (job.done) check_sent(job);
    if (with_encode) begin
      enc_tests.end_test(enc_tests.timeout_for(1, encode_job.e), what);
      check(encode_job.done && encode_job.status[13:10] == JOB_OK && encode_job.frame != null,
            $sformatf("%0s: %0s after reset not OK with a frame", what, encode_job.describe()));
    end
  endtask

  // Waits for the edge at which the port takes the first beat of a candidate
  task wait_first_beat(int seq, int cand, output bit found);
    longint limit;
    limit = env.ctl.cycle + 20000;
    found = 1'b0;
    while (!found && env.ctl.cycle < limit) begin
      @(posedge env.ctl.clk);
      found = env.llr.vif.tvalid && env.llr.vif.tready &&
          env.llr.vif.tuser == {16'(seq), 6'(cand)};
    end
  endtask

  function int beats_taken(int from, int cand);
    int count;
    count = 0;
    for (int i = from; i < env.llr.accepted.size(); i++) begin
      if (fth_srch_ingest::user_cand(env.llr.accepted[i]) == cand) count++;
    end
    return count;
  endfunction

  task t_reset_one_edge();
    localparam int CAND_BEATS = 54;  // AL 8, E = 864
    localparam int FIRST_REPEAT = 32;  // first beat past N = 512
    localparam int SWEPT = 1;  // candidate whose beats the reset walks over
    localparam int PAST_END = 6;  // edges swept after its last beat
    fth_rng rng;
    bit hit[int];
    longint release_cycle;
    rng = new(env.seed, 310);
    env.llr.stall_percent = 0;
    env.apb.idle_percent = 0;
    env.begin_test();

    // The middle one of three AL 8 candidates at full rate. Its repeated
    // LLRs are summed in the staging accumulator.
    for (int edge_at = FIRST_REPEAT - 1; edge_at <= CAND_BEATS + PAST_END; edge_at++) begin
      fth_job job;
      fth_stream_beat_t beats[$];
      bit found;
      int taken;
      int first_beat;
      string what;
      what = $sformatf("reset_one_edge: edge %0d", edge_at);
      env.host.submit(level_batch('{AL_8, AL_8, AL_8}), job);
      wait_accepted(1, what);
      first_beat = env.llr.accepted.size();
      env.traffic.stream(job.plan, job.batch.seq, beats);
      env.llr.push(beats);
      wait_first_beat(job.batch.seq, SWEPT, found);
      check(found, $sformatf("%0s: candidate %0d never reached the port", what, SWEPT));
      repeat (edge_at - 1) @(posedge env.ctl.clk);
      pulse_reset(release_cycle);
      taken = beats_taken(first_beat, SWEPT);
      hit[taken] = 1'b1;
      $display("tb_top: reset_one_edge: reset at edge %0d, %0d beats of candidate %0d taken",
               edge_at, taken, SWEPT);
      recover(what, release_cycle, 1'b0);
    end
    for (int beat = FIRST_REPEAT - 1; beat <= CAND_BEATS; beat++) begin
      check(hit.exists(beat), $sformatf(
            "reset_one_edge: no reset met candidate %0d with %0d beats taken", SWEPT, beat));
    end

    // Random moments of mixed search and encode traffic
    env.llr.stall_percent = 20;
    enc_tests.enc.clear_counts();
    enc_tests.enc.start();
    for (int round = 0; round < 4; round++) begin
      string what;
      int quiet;
      what = $sformatf("reset_one_edge: mixed round %0d", round);
      for (int i = 0; i < 2; i++) begin
        fth_job job;
        env.submit(env.traffic.random_batch(rng.range(1, 16), MAX_SIZES, MAX_RNTIS, 50, 0.3), job);
      end
      for (int i = 0; i < 3; i++) begin
        fth_enc_job job;
        enc_tests.submit_random(job);
      end
      repeat (rng.range(0, 2500)) @(posedge env.ctl.clk);

      // Host threads stop ringing and acknowledging before the reset
      env.host.running = 1'b0;
      enc_tests.enc.running = 1'b0;
      quiet = 0;
      while (quiet < 4) begin
        @(posedge env.ctl.clk);
        quiet = env.apb.locked ? 0 : quiet + 1;
      end
      $display("tb_top: %0s: reset at cycle %0d with %0d batches and %0d encode jobs open", what,
               env.ctl.cycle, env.sb.open_jobs(), enc_tests.enc.open.size());
      pulse_reset(release_cycle);
      recover(what, release_cycle, 1'b1);
    end
    test_failures += enc_tests.enc.failures;
    enc_tests.restore_defaults();
    env.apb.idle_percent = 30;
  endtask

  // THROUGHPUT AND LATENCY
  function fth_batch_plan worst_batch(int cands, int al_first);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = 4'b0001;
    desc.a[0] = 8'(DCI_A_MAX);
    desc.rnti_mask[0] = 8'b11;
    for (int c = 0; c < cands; c++)
    desc.add_candidate(3'((c % 2 == 0) ? al_first : AL_8 + AL_16 - al_first), c, 4'b0001);
    plan = new(desc);
    plan.tx = new[cands];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, 0, c % 2);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  task t_throughput();
    fth_job job;
    longint first;
    longint last;
    int worst;
    env.llr.stall_percent = 0;
    env.begin_test();

    // 64 hypotheses of N = 512, A = 140
    env.submit(worst_batch(64, AL_8), job);
    env.wait_done(timeout_for(64), "throughput");
    if (job.done) begin
      void'(beats_of_seq(job.batch.seq, first, last));
      $display(
          "tb_top: throughput: 64 hypotheses finish %0d cycles after the last LLR (limit %0d), status after %0d",
          job.last_record_cycle - last, throughput_limit, job.status_cycle - last);
      check(job.last_record_cycle >= last && job.last_record_cycle - last <= throughput_limit,
            "throughput target missed");
    end

    // One worst code at a time on idle engines
    worst = 0;
    for (int al = AL_8; al <= AL_16; al++) begin
      env.submit(worst_batch(1, al), job);
      env.wait_done(timeout_for(1), "latency");
      if (job.done) begin
        int latency;
        void'(beats_of_seq(job.batch.seq, first, last));
        latency = int'(job.first_record_cycle - last);
        if (latency > worst) worst = latency;
        $display("tb_top: latency: A 140 at AL %0d, last LLR to record write %0d cycles",
                 al_of_code(al), latency);
      end
    end
    $display(
        "tb_top: latency: worst %0d cycles from the last LLR to the record write (reported; dispatch-to-result target 900 is checked in the engine testbench)",
        worst);
    env.llr.stall_percent = 20;
  endtask
endclass
