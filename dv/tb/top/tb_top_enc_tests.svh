// ENCODE TESTS
class fth_top_enc_tests;
  fth_top_tests base;
  fth_top_env env;
  fth_enc_host enc;
  fth_rng rng;

  // Settings from plusargs
  string vector_path = "dv/tests/cases/uci_vectors.txt";
  int sweep_jobs = 5000;
  int abort_rounds = 20;
  real min_beats_per_cycle = 0.25;  // 16 coded bits per cycle

  function new(fth_top_tests base);
    fth_rng host_rng;
    this.base = base;
    this.env = base.env;
    rng = new(env.seed, 200);
    host_rng = new(env.seed, 201);
    enc = new(env.ctl, env.cb.vif, env.apb, env.mem, host_rng);
    void'($value$plusargs("UCI_VECTORS=%s", vector_path));
    void'($value$plusargs("ENC_SWEEP_JOBS=%d", sweep_jobs));
    void'($value$plusargs("ENC_ABORT_ROUNDS=%d", abort_rounds));
  endfunction

  // Runs the named test and reports whether the name belongs to this group
  task run(string name, output bit found);
    int failures_before;
    found = 1'b1;
    failures_before = enc.failures;
    case (name)
      "enc_selfcheck": t_selfcheck();
      "enc_vectors": t_vectors();
      "enc_illegal": t_illegal();
      "enc_axi_err": t_axi_err();
      "enc_abort": t_abort();
      "enc_with_search": t_with_search();
      "enc_throughput": t_throughput();
      "enc_ring_full": t_ring_full();
      "enc_status_wait": t_status_wait();
      "enc_status_chain": t_status_chain();
      "enc_disable": t_disable();
      "enc_sweep": t_sweep();
      "enc_abort_wait": t_abort_wait();
      default: found = 1'b0;
    endcase
    if (!found) return;
    base.test_failures += enc.failures - failures_before;
    $display("tb_top: %0s: %0s", name, enc.counts());
    restore_defaults();
  endtask

  // HELPERS
  task begin_test();
    env.begin_test();
    enc.clear_counts();
    enc.start();
  endtask

  function void restore_defaults();
    env.cb.ready_percent = 70;
    env.mem.ar_ready_percent = 60;
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 70;
    env.mem.r_valid_percent = 80;
    env.mem.b_valid_percent = 80;
    env.mem.read_latency_min = 2;
    env.mem.read_latency_max = 40;
    env.mem.clear_errors();
    enc.keep_finished = 1'b1;
    enc.esr_log = 3;
  endfunction

  // Random TREADY stalls and AXI backpressure
  function void shake();
    env.cb.ready_percent = rng.range(15, 100);
    env.mem.ar_ready_percent = rng.range(20, 100);
    env.mem.r_valid_percent = rng.range(20, 100);
    env.mem.aw_ready_percent = rng.range(20, 100);
    env.mem.w_ready_percent = rng.range(20, 100);
    env.mem.b_valid_percent = rng.range(20, 100);
    env.mem.read_latency_max = rng.range(2, 120);
  endfunction

  // Generous bound for a list of jobs under stalls
  function longint timeout_for(int jobs, longint bits);
    return 40000 + 3000 * longint'(jobs) + 2 * bits;
  endfunction

  // Frames are matched by the encode host, so the search sink's copies go
  // after a count check.
  function void drop_sink_frames(string what);
    base.check(env.cb.frames.size() == enc.frames_seen, $sformatf(
               "%0s: coded-bit sink saw %0d frames, encode monitor %0d",
               what,
               env.cb.frames.size(),
               enc.frames_seen
               ));
    env.cb.frames   = {};
    enc.frames_seen = 0;
  endfunction

  task end_test(longint timeout, string what);
    enc.finish(timeout, what);
    if (enc.statuses_seen == enc.submitted) enc.check_idle(what);
    drop_sink_frames(what);
  endtask

  task submit_legal(int a, int e, output fth_enc_job job);
    job = enc.new_job(a, e);
    enc.expect_model(job);
    enc.submit(job);
  endtask

  task submit_random(output fth_enc_job job);
    int a;
    int e;
    enc.random_legal(a, e);
    submit_legal(a, e, job);
  endtask

  // SELFCHECK
  // The vector reader against the model, and the frame and status checks on
  // hand-made frames, with no RTL involved.
  function fth_enc_frame make_frame(fth_enc_job job, int bits, bit aborted);
    fth_enc_frame frame;
    frame = new();
    frame.tag = job.tag;
    frame.abort = aborted;
    for (int b = 0; b < (bits + 63) / 64; b++) begin
      fth_enc_beat_t beat;
      int valid;
      valid = (bits - 64 * b > 64) ? 64 : bits - 64 * b;
      beat.data = '0;
      for (int i = 0; i < valid; i++) beat.data[i] = job.expected[64*b+i];
      beat.last = 64 * b + valid == bits;
      beat.user = {beat.last && aborted, 7'(valid), job.tag};
      beat.offer_cycle = 200 + 2 * b;
      beat.accept_cycle = 201 + 2 * b;
      frame.beats.push_back(beat);
      for (int i = 0; i < valid; i++) frame.bits.push_back(job.expected[64*b+i]);
    end
    return frame;
  endfunction

  function word_t make_status(fth_enc_job job, fth_job_code_e code, int cycles);
    word_t entry;
    entry = '0;
    entry[7:0] = 8'(job.ring_idx);
    entry[8] = 1'b1;
    entry[9] = JOB_ENCODE;
    entry[13:10] = code;
    entry[47:32] = {8'h0, job.tag};
    entry[95:64] = 32'(cycles);
    return entry;
  endfunction

  // Runs one check and compares the failures it raised with the expected count
  function void probe(fth_enc_job job, int want, string what);
    int failures;
    failures  = enc.failures;
    job.frame = null;
    enc.check_job(job);
    base.check(
        enc.failures - failures == want, $sformatf(
        "enc_selfcheck: %0s raised %0d failures, expected %0d", what, enc.failures - failures, want
        ));
    enc.frames = {};
  endfunction

  task t_selfcheck();
    fth_uci_vector_file file;
    fth_enc_job job;
    fth_enc_frame frame;
    int compared;
    file = new();
    file.load(vector_path);
    base.check(
        file.errors.size() == 0 && file.vectors.size() > 300, $sformatf(
        "enc_selfcheck: %0d vectors, %0d read errors", file.vectors.size(), file.errors.size()));
    foreach (file.vectors[v]) begin
      bit model[];
      if (v % 7 != 0) continue;
      fth_encoder::encode_uci(file.vectors[v].payload, file.vectors[v].e, model);
      base.check(model == file.vectors[v].coded, {
                 "enc_selfcheck: model differs on ", file.vectors[v].id});
      compared++;
    end

    enc.quiet = 1'b1;
    job = enc.new_job(100, 300);
    enc.expect_model(job);
    job.ring_idx = 3;
    job.tag = 8'd77;
    job.doorbell_cycle = 100;
    job.status_cycle = 400;

    // A whole frame, then one bit, the length, the tag and the flag wrong
    enc.frames = '{make_frame(job, 300, 1'b0)};
    job.status = make_status(job, JOB_OK, 250);
    probe(job, 0, "whole frame");
    frame = make_frame(job, 300, 1'b0);
    frame.bits[123] = !frame.bits[123];
    enc.frames = '{frame};
    probe(job, 1, "flipped bit");
    enc.frames = '{make_frame(job, 299, 1'b0)};
    probe(job, 1, "short frame");
    frame = make_frame(job, 300, 1'b0);
    frame.beats[1].user[7:0] = 8'd78;
    enc.frames = '{frame};
    probe(job, 1, "tag change");
    enc.frames = '{make_frame(job, 300, 1'b1)};
    probe(job, 1, "abort flag on JOB_OK");
    enc.frames = {};
    probe(job, 1, "missing frame");

    // Status fields
    enc.frames = '{make_frame(job, 300, 1'b0)};
    job.status = make_status(job, JOB_OK, 250);
    job.status[100] = 1'b1;
    probe(job, 1, "reserved bit");
    enc.frames = '{make_frame(job, 300, 1'b0)};
    job.status = make_status(job, JOB_OK, 350);
    probe(job, 1, "cycles past the status write");
    enc.frames = '{make_frame(job, 300, 1'b0)};
    job.status = make_status(job, JOB_OK, 5);
    probe(job, 1, "cycles shorter than the frame");

    // Aborts and jobs without frames
    job.may_abort = 1'b1;
    enc.frames = '{make_frame(job, 128, 1'b1)};
    job.status = make_status(job, JOB_ABORTED, 250);
    probe(job, 0, "cut frame");
    enc.frames = '{make_frame(job, 128, 1'b0)};
    probe(job, 1, "cut frame without the flag");
    enc.frames = {};
    probe(job, 0, "aborted without a frame");
    job.may_abort = 1'b0;
    probe(job, 1, "abort not allowed");
    job = enc.new_job(1013, 1087);
    job.ring_idx = 4;
    job.tag = 8'd78;
    job.doorbell_cycle = 100;
    job.status_cycle = 400;
    job.status = make_status(job, JOB_ILLEGAL, 40);
    probe(job, 0, "illegal job");
    enc.frames = '{make_frame(job, 64, 1'b0)};
    probe(job, 1, "frame of an illegal job");

    enc.quiet = 1'b0;
    enc.clear_counts();
    $display("tb_top: enc_selfcheck: %0d vectors read, %0d compared with the model",
             file.vectors.size(), compared);
  endtask

  // EVERY UCI VECTOR
  task t_vectors();
    fth_uci_vector_file file;
    longint bits;
    file = new();
    file.load(vector_path);
    begin_test();

    // The counts are cleared by begin_test, so file errors are counted after it
    foreach (file.errors[i]) enc.fail({"enc_vectors: ", file.errors[i]});
    if (file.vectors.size() == 0) enc.fail({"enc_vectors: no vector read from ", vector_path});

    foreach (file.vectors[v]) begin
      fth_uci_vector vector;
      fth_enc_job job;
      vector = file.vectors[v];
      if (v % 48 == 0) shake();
      job = enc.new_job(vector.a, vector.e);
      job.payload = vector.payload;
      job.expected = vector.coded;
      if (!job.legal) enc.fail($sformatf("enc_vectors: %0s is outside the legal set", vector.id));
      enc.submit(job);
      bits += vector.e;
    end
    end_test(timeout_for(file.vectors.size(), bits), "enc_vectors");
    $display("tb_top: enc_vectors: %0d vectors from %0s", file.vectors.size(), vector_path);
  endtask

  // ILLEGAL DESCRIPTORS AT EACH EDGE OF THE LEGAL SET
  // Each is followed by the legal job just across the edge.
  task t_illegal();
    int illegal_a[$];
    int illegal_e[$];
    int legal_a  [$];
    int legal_e  [$];
    int count;
    illegal_a = '{11, 0, 1013, 1023, 20, 20, 12, 13, 19, 20, 360, 1012, 359, 12, 500};
    illegal_e = '{100, 100, 1087, 1087, 8193, 16383, 20, 21, 27, 30, 1088, 1088, 8193, 0, 510};
    legal_a   = '{12, 12, 1012, 1012, 20, 20, 12, 13, 19, 20, 360, 1012, 359, 12, 500};
    legal_e   = '{100, 100, 1087, 1087, 8192, 8192, 21, 22, 28, 31, 1087, 1087, 8192, 21, 511};
    begin_test();
    foreach (illegal_a[i]) begin
      fth_enc_job job;
      if (i % 4 == 0) shake();
      job = enc.new_job(illegal_a[i], illegal_e[i]);
      base.check(!job.legal, $sformatf(
                 "enc_illegal: model takes A %0d E %0d as legal", illegal_a[i], illegal_e[i]));
      enc.submit(job);
      submit_legal(legal_a[i], legal_e[i], job);
      base.check(job.legal, $sformatf(
                 "enc_illegal: model takes A %0d E %0d as illegal", legal_a[i], legal_e[i]));
      count++;
    end
    end_test(timeout_for(2 * count, 200000), "enc_illegal");
    foreach (enc.finished[i]) begin
      fth_enc_job job;
      job = enc.finished[i];
      if (!job.legal) begin
        base.check(job.status[13:10] == JOB_ILLEGAL && job.frame == null, $sformatf(
                   "enc_illegal: %0s not a single JOB_ILLEGAL without frame", job.describe()));
      end
    end
    $display("tb_top: enc_illegal: %0d illegal descriptors, each followed by a legal one", count);
  endtask

  // AXI ERRORS ON THE DESCRIPTOR, PAYLOAD AND STATUS WRITE
  task t_axi_err();
    bit [1:0] responses[2];
    fth_enc_job job;
    responses = '{RESP_SLVERR, RESP_DECERR};
    begin_test();
    submit_random(job);
    enc.wait_statuses(timeout_for(1, 8192));
    foreach (responses[r]) begin
      for (int where = 0; where < 3; where++) begin
        fth_enc_job failing;
        fth_enc_job next;
        bit [31:0] axi_before;
        bit [31:0] axi_after;
        bit [31:0] words[5];
        int entries;
        int hits_before;
        int hits;
        int a;
        int e;
        string what;
        what = $sformatf(
            "enc_axi_err %0s on the %0s",
            (responses[r] == RESP_SLVERR) ? "SLVERR" : "DECERR",
            (where == 0) ? "descriptor read" : (where == 1) ? "payload read" : "status write"
        );
        shake();
        env.read_reg(REG_CNT_AXI_ERR, axi_before);
        hits_before = env.mem.error_hits();

        // The failing job runs alone, so a burst never covers a second job
        enc.random_legal(a, e);
        failing = enc.new_job(a, e);
        if (where == 0) failing.desc_resp = responses[r];
        if (where == 1) failing.payload_resp = responses[r];
        if (where == 2) failing.status_resp = responses[r];
        enc.expect_model(failing);
        enc.submit(failing);
        enc.wait_statuses(timeout_for(1, failing.e));
        repeat (64) @(posedge env.ctl.clk);
        base.check(failing.done, {what, ": no status"});
        hits = env.mem.error_hits() - hits_before;
        base.check(hits > 0, {what, ": error response never given"});
        env.mem.clear_errors();

        // Error log entry
        enc.read_log(entries, words);
        if (where < 2) begin
          base.check(
              entries == 1 && words[0][3:0] == fth_enc_host::LOG_KIND_AXI &&
                     int'(words[0][31:16]) == failing.ring_idx,
              $sformatf(
              "%0s: error log holds %0d entries, head %h, expected kind %0d ring %0d",
              what,
              entries,
              words[0],
              fth_enc_host::LOG_KIND_AXI,
              failing.ring_idx
              ));
        end else begin
          bit same;
          same = failing.done && words[1] == failing.status[31:0] &&
              words[2] == failing.status[63:32] && words[3] == failing.status[95:64] &&
              words[4] == failing.status[127:96];
          base.check(entries == 1 && words[0][3:0] == fth_enc_host::LOG_KIND_STATUS && same,
                     $sformatf(
                     "%0s: error log holds %0d entries, head %h %h %h %h %h, status %h",
                     what,
                     entries,
                     words[0],
                     words[1],
                     words[2],
                     words[3],
                     words[4],
                     failing.status
                     ));
          base.check(failing.status_write_resp == responses[r], {what, ": status write not failed"
                     });
        end
        if (entries != 0) enc.pop_log();
        enc.read_log(entries, words);
        base.check(entries == 0, $sformatf("%0s: %0d log entries after the pop", what, entries));
        env.read_reg(REG_CNT_AXI_ERR, axi_after);
        base.check(
            axi_after - axi_before == 32'(hits), $sformatf(
            "%0s: CNT_AXI_ERR rose by %0d for %0d failed bursts", what, axi_after - axi_before, hits
            ));

        // The next job is correct
        submit_random(next);
        enc.wait_statuses(timeout_for(1, next.e));
        base.check(next.done && next.status[13:10] == JOB_OK, {what, ": next job not JOB_OK"});
      end
    end
    end_test(timeout_for(2, 16384), "enc_axi_err");
  endtask

  // ENC_ABORT
  // Jobs accepted before the pulse end as JOB_OK with a whole frame, with a
  // cut frame, or with no frame, in that order, and descriptors read ahead
  // run whole afterwards. The pulse follows the CMD write by a cycle or two,
  // so timing checks allow a few cycles either way.
  localparam int ABORT_SLACK = 4;

  function void check_abort(fth_enc_job jobs[$], longint abort_cycle, string what);
    int phase;  // 0 whole frames before, 1 cut or aborted, 2 whole frames after
    int whole;
    int cut;
    int dropped;
    phase = 0;
    foreach (jobs[i]) begin
      fth_enc_job job;
      job = jobs[i];
      if (!job.done) continue;
      if (job.status[13:10] == JOB_OK && job.frame != null) begin
        if (job.frame.first_offer() < abort_cycle - ABORT_SLACK &&
            job.frame.last_offer() > abort_cycle + ABORT_SLACK) begin
          base.check(1'b0, $sformatf("%0s: %0s ran on across the abort uncut", what, job.describe()
                     ));
        end
        if (phase == 1) phase = 2;
        whole++;
      end else if (job.status[13:10] == JOB_ABORTED && job.frame != null) begin
        base.check(phase == 0, $sformatf("%0s: %0s cut after an aborted job", what, job.describe()
                   ));
        base.check(
            job.frame.first_offer() <= abort_cycle + ABORT_SLACK &&
                   job.frame.last_offer() >= abort_cycle - ABORT_SLACK,
            $sformatf(
            "%0s: %0s cut at cycle %0d, abort at %0d",
            what,
            job.describe(),
            job.frame.last_offer(),
            abort_cycle
            ));
        for (int b = 0; b + 1 < job.frame.beats.size(); b++) begin
          if (job.frame.beats[b].offer_cycle > abort_cycle + ABORT_SLACK) begin
            base.check(
                1'b0, $sformatf(
                "%0s: %0s sent beat %0d after the abort without TLAST", what, job.describe(), b));
            break;
          end
        end
        phase = 1;
        cut++;
      end else if (job.status[13:10] == JOB_ABORTED) begin
        base.check(phase < 2, $sformatf(
                   "%0s: %0s aborted after a job that ran whole", what, job.describe()));
        phase = 1;
        dropped++;
      end
    end
    base.check(cut <= 1, $sformatf("%0s: %0d frames cut", what, cut));
    $display("tb_top: %0s: %0d whole frames, %0d cut, %0d aborted without a frame", what, whole,
             cut, dropped);
  endfunction

  task abort_now(output longint abort_cycle);
    env.apb.write(REG_CMD, fth_enc_host::CMD_ENC_ABORT);
    abort_cycle = env.ctl.cycle;
  endtask

  // Waits until the stream has taken some beats of the current frame
  task wait_beats(int beats, longint timeout);
    longint limit;
    limit = env.ctl.cycle + timeout;
    while ((enc.current == null || enc.current.beats.size() < beats) && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
  endtask

  task t_abort();
    fth_enc_job jobs[$];
    fth_enc_job job;
    fth_enc_job next;
    longint abort_cycle;
    begin_test();

    // Mid-frame under TREADY stalls
    env.cb.ready_percent = 30;
    submit_legal(200, 8192, job);
    job.may_abort = 1'b1;
    jobs = '{job};
    wait_beats(10, 100000);
    base.check(enc.current != null, "enc_abort mid-frame: frame never started");
    abort_now(abort_cycle);
    submit_random(next);
    enc.wait_statuses(timeout_for(2, 16384));
    check_abort(jobs, abort_cycle, "enc_abort mid-frame");
    base.check(job.done && job.status[13:10] == JOB_ABORTED && job.frame != null, {
               "enc_abort mid-frame: the running frame was not cut"});

    // Mid-fetch, with the payload read still in flight
    env.cb.ready_percent = 80;
    env.mem.read_latency_min = 300;
    env.mem.read_latency_max = 400;
    begin
      int reads;
      longint limit;
      reads = env.mem.reads_accepted;
      submit_legal(600, 1000, job);
      job.may_abort = 1'b1;
      jobs = '{job};
      limit = env.ctl.cycle + 20000;
      while (env.mem.reads_accepted < reads + 2 && env.ctl.cycle < limit) @(posedge env.ctl.clk);
      repeat (rng.range(1, 100)) @(posedge env.ctl.clk);
      base.check(env.mem.open_reads() != 0, "enc_abort mid-fetch: no read in flight");
      abort_now(abort_cycle);
    end
    env.mem.read_latency_min = 2;
    env.mem.read_latency_max = 40;
    submit_random(next);
    enc.wait_statuses(timeout_for(2, 16384));
    check_abort(jobs, abort_cycle, "enc_abort mid-fetch");

    // With jobs queued behind a running frame
    env.cb.ready_percent = 40;
    jobs = {};
    for (int i = 0; i < 6; i++) begin
      submit_legal(rng.range(20, 300), rng.range(2000, 8192), job);
      job.may_abort = 1'b1;
      jobs.push_back(job);
    end
    wait_beats(rng.range(2, 30), 100000);
    abort_now(abort_cycle);
    for (int i = 0; i < 2; i++) submit_random(next);
    enc.wait_statuses(timeout_for(8, 65536));
    check_abort(jobs, abort_cycle, "enc_abort queued");

    // Random pulses over short random job lists, each list settled before the next
    for (int round = 0; round < abort_rounds; round++) begin
      int count;
      jobs = {};
      env.cb.ready_percent = rng.range(20, 100);
      count = rng.range(2, 6);
      for (int i = 0; i < count; i++) begin
        submit_random(job);
        job.may_abort = 1'b1;
        jobs.push_back(job);
      end
      repeat (rng.range(0, 600)) @(posedge env.ctl.clk);
      abort_now(abort_cycle);
      enc.wait_statuses(timeout_for(count, 65536));
      check_abort(jobs, abort_cycle, $sformatf("enc_abort round %0d", round));
    end

    // With nothing running
    env.cb.ready_percent = 70;
    abort_now(abort_cycle);
    repeat (50) @(posedge env.ctl.clk);
    submit_random(next);
    end_test(timeout_for(1, 8192), "enc_abort");
    base.check(next.done && next.status[13:10] == JOB_OK, "enc_abort: job after an idle abort");
  endtask

  // SEARCH BATCHES WHILE ENCODE JOBS STREAM
  task t_with_search();
    int hyps;
    int jobs;
    longint bits;
    begin_test();
    fork
      for (int i = 0; i < 6; i++) begin
        fth_batch_plan plan;
        fth_job job;
        if (i % 2 == 0) plan = base.small_batch();
        else plan = env.traffic.random_batch(rng.range(1, 32), MAX_SIZES, MAX_RNTIS, 50, 0.3);
        env.submit(plan, job);
        hyps += job.batch.hyps.size();
      end
      for (int i = 0; i < 40; i++) begin
        fth_enc_job job;
        if (i % 10 == 0) shake();
        submit_random(job);
        bits += job.e;
        jobs++;
        repeat (rng.range(0, 400)) @(posedge env.ctl.clk);
      end
    join
    env.wait_done(base.timeout_for(hyps), "enc_with_search");
    end_test(timeout_for(jobs, bits), "enc_with_search");
    $display("tb_top: enc_with_search: %0d hypotheses and %0d encode jobs", hyps, jobs);
  endtask

  // THROUGHPUT
  task t_throughput();
    fth_enc_job job;
    fth_enc_job jobs[$];
    fth_code code;
    longint first;
    longint last;
    int beats;
    real rate;
    env.cb.ready_percent = 100;
    env.mem.ar_ready_percent = 100;
    env.mem.r_valid_percent = 100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.b_valid_percent = 100;
    env.mem.read_latency_min = 2;
    env.mem.read_latency_max = 2;
    begin_test();

    // The doorbell waits for the scrub after reset, so the figure is the
    // block's own latency
    do begin
      bit [31:0] status;
      env.apb.read(12'h010, status);
      if (!status[0]) break;
      repeat (16) @(posedge env.ctl.clk);
    end while (1'b1);

    // One job of N = 1,024 and E = 8,192 on an idle block
    code = new(1'b0, 200, 8192);
    base.check(code.n == 1024, $sformatf("enc_throughput: model N %0d for A 200, E 8192", code.n));
    submit_legal(200, 8192, job);
    enc.wait_statuses(timeout_for(1, 8192));
    if (job.done && job.frame != null) begin
      $display("tb_top: enc_throughput: doorbell to last beat, N 1024 E 8192: %0d cycles",
               job.frame.last_accept() - job.doorbell_cycle);
    end else begin
      base.check(1'b0, "enc_throughput: no frame for the single job");
    end

    // Back-to-back jobs with TREADY held high
    for (int i = 0; i < 12; i++) begin
      submit_legal(200, 8192, job);
      jobs.push_back(job);
    end
    enc.wait_statuses(timeout_for(12, 12 * 8192));
    first = -1;
    last  = -1;
    foreach (jobs[i]) begin
      if (!jobs[i].done || jobs[i].frame == null) continue;
      if (first < 0) first = jobs[i].frame.beats[0].accept_cycle;
      last = jobs[i].frame.last_accept();
      beats += jobs[i].frame.beats.size();
    end
    if (first >= 0 && beats == 12 * 128) begin
      rate = real'(beats) / real'(last - first + 1);
      $display(
          "tb_top: enc_throughput: 12 back-to-back frames, %0d beats in %0d cycles, %0.3f beats per cycle (%0.1f coded bits per cycle, limit %0.1f)",
          beats, last - first + 1, rate, 64.0 * rate, 64.0 * min_beats_per_cycle);
      base.check(rate >= min_beats_per_cycle, "enc_throughput: coded-bit rate below the limit");
    end else begin
      base.check(1'b0, $sformatf("enc_throughput: %0d of %0d beats seen", beats, 12 * 128));
    end
    end_test(timeout_for(1, 8192), "enc_throughput");
  endtask

  // FULL STATUS RING
  // A two-entry ring holds one status. Completed jobs must wait behind it
  // until software consumes it.
  task t_ring_full();
    fth_enc_job job;
    enc.esr_log = 1;
    begin_test();
    enc.hold_acks = 1'b1;
    for (int i = 0; i < 6; i++) submit_legal(rng.range(12, 100), rng.range(150, 600), job);
    repeat (4000) @(posedge env.ctl.clk);
    base.check(
        enc.statuses_seen == 1, $sformatf(
        "enc_ring_full: %0d statuses written to a two-entry ring never consumed", enc.statuses_seen
        ));
    enc.hold_acks = 1'b0;
    end_test(timeout_for(6, 4000), "enc_ring_full");
  endtask

  // STATUS COUNT BEHIND A WAITING STATUS
  // Acceptance and the status offer are not seen at the ports, so a count
  // may exceed the doorbell to last beat span by OFFER_SLACK cycles at most.
  localparam int OFFER_SLACK = 4;
  localparam int HOLD_CYCLES = 8000;

  task wait_scrub();
    bit [31:0] status;
    do begin
      env.apb.read(REG_STATUS, status);
      if (!status[0]) break;
      repeat (16) @(posedge env.ctl.clk);
    end while (1'b1);
  endtask

  // Releases ESR_CONS for one write, then holds it again
  task acknowledge_once();
    int writes;
    longint limit;
    writes = enc.cons_cycles.size();
    limit = env.ctl.cycle + 1000;
    enc.hold_acks = 1'b0;
    while (enc.cons_cycles.size() == writes && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    enc.hold_acks = 1'b1;
  endtask

  // Waits for the ESR_CONS write that covers every status seen
  task wait_acknowledged(longint timeout);
    longint limit;
    limit = env.ctl.cycle + timeout;
    while (enc.cons_counts[$] != enc.statuses_seen && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
  endtask

  function void check_framed_count(fth_enc_job job, string what);
    longint cycles;
    longint span;
    if (!job.done || job.frame == null) begin
      base.check(1'b0, $sformatf("%0s: %0s has no status or no frame", what, job.describe()));
      return;
    end
    cycles = longint'(job.status[95:64]);
    span = job.frame.last_accept() - job.doorbell_cycle;
    $display(
        "tb_top: %0s: %0s doorbell to last beat %0d, cycle count %0d, doorbell to status write %0d",
        what, job.describe(), span, cycles, job.status_cycle - job.doorbell_cycle);
    base.check(cycles <= span + OFFER_SLACK, $sformatf(
               "%0s: %0s counts %0d cycles, over its doorbell to last beat span %0d plus %0d",
               what, job.describe(), cycles, span, OFFER_SLACK));
  endfunction

  task t_status_wait();
    fth_enc_job jobs[$];
    fth_enc_job job;
    fth_enc_job previous;
    fth_enc_job frameless;
    longint cycles;
    longint bound;
    int seen;
    enc.esr_log = 1;
    env.cb.ready_percent = 100;
    begin_test();
    wait_scrub();

    // Four framed jobs behind one status that fills the ring
    enc.hold_acks = 1'b1;
    for (int i = 0; i < 4; i++) begin
      submit_legal(100, 1000, job);
      jobs.push_back(job);
    end
    repeat (HOLD_CYCLES) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == 1, $sformatf(
               "enc_status_wait: %0d statuses written to a two-entry ring never consumed",
               enc.statuses_seen));
    $display("tb_top: enc_status_wait: %0d frames sent while ESR_CONS was held", enc.frames_seen);
    enc.hold_acks = 1'b0;
    enc.wait_statuses(timeout_for(4, 4000));
    foreach (jobs[i]) check_framed_count(jobs[i], "enc_status_wait framed");
    wait_acknowledged(1000);

    // A job without a frame behind a waiting status, which then waits for
    // its own space for a further HOLD_CYCLES
    seen = enc.statuses_seen;
    jobs = {};
    enc.hold_acks = 1'b1;
    submit_legal(100, 1000, job);
    jobs.push_back(job);
    submit_legal(100, 1000, previous);
    jobs.push_back(previous);
    frameless = enc.new_job(100, 1000);
    frameless.payload_resp = RESP_SLVERR;
    enc.submit(frameless);
    jobs.push_back(frameless);
    submit_legal(100, 1000, job);
    jobs.push_back(job);
    repeat (HOLD_CYCLES) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == seen + 1, $sformatf(
               "enc_status_wait frameless: %0d statuses written to a ring with one free entry",
               enc.statuses_seen - seen));
    acknowledge_once();
    repeat (HOLD_CYCLES) @(posedge env.ctl.clk);
    enc.hold_acks = 1'b0;
    end_test(timeout_for(8, 8000), "enc_status_wait");
    check_framed_count(jobs[0], "enc_status_wait frameless");
    check_framed_count(previous, "enc_status_wait frameless");
    check_framed_count(jobs[3], "enc_status_wait frameless");

    // Its offer follows the offer of the status before it, which follows that
    // job's last beat. Its acceptance is not seen at the ports, so the bound
    // runs from its doorbell with the same OFFER_SLACK as a framed job.
    if (frameless.done && previous.done && previous.frame != null) begin
      cycles = longint'(frameless.status[95:64]);
      bound  = previous.frame.last_accept() - frameless.doorbell_cycle + OFFER_SLACK;
      $display(
          "tb_top: enc_status_wait frameless: %0s cycle count %0d, doorbell to the last beat before it %0d, to the status write before it %0d, to its own status write %0d",
          frameless.describe(), cycles, previous.frame.last_accept() - frameless.doorbell_cycle,
          previous.status_cycle - frameless.doorbell_cycle,
          frameless.status_cycle - frameless.doorbell_cycle);
      base.check(frameless.status[13:10] == JOB_AXI_ERROR && frameless.frame == null, $sformatf(
                 "enc_status_wait frameless: %0s not JOB_AXI_ERROR without a frame",
                 frameless.describe()));
      base.check(cycles <= bound, $sformatf(
                 "enc_status_wait frameless: %0s counts %0d cycles, past the last beat before it plus %0d (%0d)",
                 frameless.describe(), cycles, OFFER_SLACK, bound));
    end else begin
      base.check(1'b0, "enc_status_wait frameless: no status for the frameless job or the one before it");
    end
  endtask

  // CHAIN OF JOBS WITHOUT A FRAME BEHIND A WAITING STATUS
  // Each job without a frame is offered two cycles after the job before it,
  // so the chain's offers follow the last beat before it, two cycles apart.
  // The bound of a job runs from its doorbell to that last beat plus two
  // cycles for every earlier job of the chain, with the OFFER_SLACK of
  // enc_status_wait. That slack already covers the first job's own two
  // cycles, as the frameless check there does, because its acceptance
  // follows a descriptor read of several cycles after the doorbell.
  localparam int CHAIN_FRAMED = 2;
  localparam int CHAIN_JOBS = 8;

  task chain_pass(bit failed_read[CHAIN_JOBS], string what);
    fth_enc_job jobs[$];
    fth_enc_job job;
    fth_enc_job framed;
    int idle_percent;
    int seen;
    string doorbells;
    seen = enc.statuses_seen;

    // One doorbell per APB write, with no idle cycle between them
    enc.hold_acks = 1'b1;
    idle_percent = env.apb.idle_percent;
    env.apb.idle_percent = 0;
    for (int i = 0; i < CHAIN_JOBS; i++) begin
      if (i < CHAIN_FRAMED) begin
        submit_legal(100, 1000, job);
      end else begin
        job = enc.new_job(100, 60);
        if (failed_read[i]) job.payload_resp = RESP_SLVERR;
        enc.submit(job);
      end
      jobs.push_back(job);
    end
    env.apb.idle_percent = idle_percent;
    foreach (jobs[i]) doorbells = {doorbells, $sformatf(" %0d", jobs[i].doorbell_cycle)};
    $display("tb_top: %0s: doorbells at%0s", what, doorbells);

    // ESR_CONS held, then advanced as each status arrives
    repeat (HOLD_CYCLES) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == seen + 1, $sformatf(
               "%0s: %0d statuses written to a ring with one free entry", what,
               enc.statuses_seen - seen));
    enc.hold_acks = 1'b0;
    enc.wait_statuses(timeout_for(CHAIN_JOBS, 2000));
    wait_acknowledged(1000);

    // Codes and frames
    foreach (jobs[i]) begin
      fth_job_code_e want;
      want = jobs[i].base_code();
      base.check(jobs[i].done && jobs[i].status[13:10] == want &&
                     (jobs[i].frame != null) == (i < CHAIN_FRAMED), $sformatf(
                 "%0s: %0s has no status, or not %0s with%0s a frame", what, jobs[i].describe(),
                 want.name(), (i < CHAIN_FRAMED) ? "" : "out"));
    end
    for (int i = 0; i < CHAIN_FRAMED; i++) check_framed_count(jobs[i], what);

    // Counts of the chain
    framed = jobs[CHAIN_FRAMED-1];
    if (!framed.done || framed.frame == null) return;
    for (int i = CHAIN_FRAMED; i < CHAIN_JOBS; i++) begin
      longint cycles;
      longint bound;
      longint previous;
      fth_job_code_e code;
      job = jobs[i];
      if (!job.done) continue;
      code = fth_job_code_e'(job.status[13:10]);
      cycles = longint'(job.status[95:64]);
      bound = framed.frame.last_accept() + 2 * (i - CHAIN_FRAMED) + OFFER_SLACK -
          job.doorbell_cycle;
      $display("tb_top: %0s: %0s %0s, cycle count %0d, bound %0d, doorbell to status write %0d",
               what, job.describe(), code.name(), cycles, bound,
               job.status_cycle - job.doorbell_cycle);
      base.check(cycles <= bound, $sformatf(
                 "%0s: %0s counts %0d cycles, past the last beat before it plus %0d (%0d)", what,
                 job.describe(), cycles, 2 * (i - CHAIN_FRAMED) + OFFER_SLACK, bound));

      // A failed read is settled when it is accepted, and jobs are accepted in
      // ring order, so its count exceeds the one before it by two at most.
      if (code == JOB_AXI_ERROR && jobs[i-1].done) begin
        previous = longint'(jobs[i-1].status[95:64]);
        base.check(cycles <= previous + 2, $sformatf(
                   "%0s: %0s counts %0d cycles, the job before it %0d", what, job.describe(),
                   cycles, previous));
      end
    end
  endtask

  task t_status_chain();
    bit failed_read[CHAIN_JOBS];
    enc.esr_log = 1;
    enc.edr_log = 5;
    env.cb.ready_percent = 100;
    begin_test();
    wait_scrub();
    chain_pass(failed_read, "enc_status_chain illegal");

    // Failed payload reads in place of some illegal jobs, one at least in
    // the second half of the chain
    for (int i = CHAIN_FRAMED; i < CHAIN_JOBS; i++) failed_read[i] = rng.chance(50);
    failed_read[rng.range(CHAIN_JOBS / 2, CHAIN_JOBS - 1)] = 1'b1;
    chain_pass(failed_read, "enc_status_chain failed reads");
    end_test(timeout_for(1, 1000), "enc_status_chain");
    enc.edr_log = 3;
  endtask

  // ENC_EN CLEARED WITH JOBS QUEUED
  localparam bit [31:0] CTRL_SEARCH_ONLY = 32'h1;
  localparam int STATUS_ENC_IDLE = 2;
  localparam int QUIET_CYCLES = 3000;

  bit watching;
  int descriptor_reads;  // read addresses on the encode descriptor ring while watching

  task watch_descriptor_reads();
    descriptor_reads = 0;
    while (watching) begin
      @(posedge env.ctl.clk);
      if (env.mem.vif.arvalid && env.mem.vif.arready &&
          env.mem.vif.araddr >= fth_enc_host::EDR_BASE &&
          env.mem.vif.araddr < fth_enc_host::EDR_BASE + 40'(fth_enc_host::ENC_DESC_BYTES * 256))
        descriptor_reads++;
    end
  endtask

  // Waits until no beat or status has moved for QUIET_CYCLES
  task wait_quiet(longint timeout);
    longint limit;
    limit = env.ctl.cycle + timeout;
    if (enc.last_progress < env.ctl.cycle) enc.last_progress = env.ctl.cycle;
    while (env.ctl.cycle - enc.last_progress < QUIET_CYCLES && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
  endtask

  function void check_all_ok(fth_enc_job jobs[$], string what);
    foreach (jobs[i]) begin
      base.check(jobs[i].done && jobs[i].status[13:10] == JOB_OK && jobs[i].frame != null,
                 $sformatf("%0s: %0s not JOB_OK with a frame", what, jobs[i].describe()));
    end
  endfunction

  // ENC_EN is cleared with a frame in flight and the rest queued, two more
  // doorbells are rung while it is clear, and then it is set again. A
  // descriptor read already issued may still land after the clear, so the
  // ring position is taken once the block has gone quiet.
  task disable_pass(int count, int pass);
    fth_enc_job jobs[$];
    fth_enc_job job;
    fth_enc_job running;
    bit [31:0] cons;
    bit [31:0] cons_later;
    bit [31:0] status;
    longint enable_cycle;
    int first;
    int cut_at;
    int consumed;
    int ran;
    int late_reads;
    string what;
    what = $sformatf("enc_disable pass %0d", pass);

    // Jobs queued behind a long frame under TREADY stalls
    first = enc.submitted;
    env.cb.ready_percent = rng.range(20, 40);
    submit_legal(rng.range(20, 300), rng.range(4096, 8192), job);
    jobs.push_back(job);
    for (int i = 1; i < count; i++) begin
      submit_random(job);
      jobs.push_back(job);
    end
    wait_beats(rng.range(2, 20), 100000);
    base.check(enc.current != null, {what, ": no frame in flight"});
    running = null;
    cut_at  = (enc.current != null) ? enc.current.beats.size() : 0;
    foreach (jobs[i]) if (enc.current != null && jobs[i].tag == enc.current.tag) running = jobs[i];

    // Clear ENC_EN, then watch the descriptor ring from a few cycles later
    env.apb.write(REG_CTRL, CTRL_SEARCH_ONLY);
    repeat (ABORT_SLACK) @(posedge env.ctl.clk);
    watching = 1'b1;
    fork
      watch_descriptor_reads();
    join_none

    // Doorbells while the ring is disabled
    for (int i = 0; i < 2; i++) begin
      submit_random(job);
      jobs.push_back(job);
    end
    wait_quiet(200000);
    env.apb.read(fth_enc_host::EDR_CONS, cons);
    env.apb.read(REG_STATUS, status);
    repeat (QUIET_CYCLES) @(posedge env.ctl.clk);
    env.apb.read(fth_enc_host::EDR_CONS, cons_later);
    watching = 1'b0;
    @(posedge env.ctl.clk);
    late_reads = descriptor_reads;
    consumed = (int'(cons[7:0]) - jobs[0].ring_idx + enc.edr_entries()) % enc.edr_entries();
    ran = 0;
    foreach (jobs[i]) if (jobs[i].done) ran++;
    $display(
        "tb_top: %0s: ENC_EN cleared after beat %0d of %0s, %0d of %0d jobs consumed, %0d statuses while clear, ENC_IDLE %0d",
        what, cut_at, (running != null) ? running.describe() : "no job", consumed, jobs.size(),
        ran, status[STATUS_ENC_IDLE]);

    // No fetch after the clear, and the frame in flight runs whole
    base.check(late_reads == 0 && cons_later == cons, $sformatf(
               "%0s: %0d descriptor reads after the clear, EDR_CONS moved from %0d to %0d", what,
               late_reads, cons[7:0], cons_later[7:0]));
    base.check(running != null && running.done && running.status[13:10] == JOB_OK &&
                   running.frame != null, $sformatf(
               "%0s: job in flight did not finish whole while ENC_EN was clear", what));
    foreach (jobs[i]) begin
      if (jobs[i].number - first < consumed) continue;
      base.check(!jobs[i].done && (enc.current == null || enc.current.tag != jobs[i].tag),
                 $sformatf("%0s: %0s ran while ENC_EN was clear", what, jobs[i].describe()));
    end

    // Descriptors read before the clear run to their status, then no job is held
    foreach (jobs[i]) begin
      if (jobs[i].number - first >= consumed) continue;
      base.check(jobs[i].done && jobs[i].status[13:10] == JOB_OK && jobs[i].frame != null,
                 $sformatf("%0s: %0s was read before the clear and has no JOB_OK status with the block quiet",
                           what, jobs[i].describe()));
    end
    base.check(status[STATUS_ENC_IDLE] == 1'b1, $sformatf(
               "%0s: ENC_IDLE reads 0 with ENC_EN clear and the block quiet, %0d of %0d read jobs with a status",
               what, ran, consumed));

    // Set it again: the queue resumes, one status each
    env.apb.write(REG_CTRL, fth_enc_host::CTRL_BOTH);
    enable_cycle = env.ctl.cycle;
    enc.wait_statuses(timeout_for(jobs.size(), 8192 * jobs.size()));
    check_all_ok(jobs, what);
    foreach (jobs[i]) begin
      if (jobs[i].number - first < consumed || jobs[i].frame == null) continue;
      base.check(jobs[i].frame.first_offer() > enable_cycle, $sformatf(
                 "%0s: %0s offered its first beat %0d cycles before ENC_EN was set", what,
                 jobs[i].describe(), enable_cycle - jobs[i].frame.first_offer()));
    end
  endtask

  // ENC_EN cleared and set again a few cycles later, at a random point of a
  // short job list, so that the clear can meet a descriptor read
  task toggle_pass(int pass);
    fth_enc_job jobs[$];
    fth_enc_job job;
    string what;
    what = $sformatf("enc_disable toggle %0d", pass);
    env.cb.ready_percent = rng.range(20, 100);
    for (int i = rng.range(2, 6); i > 0; i--) begin
      submit_random(job);
      jobs.push_back(job);
    end
    repeat (rng.range(0, 300)) @(posedge env.ctl.clk);
    env.apb.write(REG_CTRL, CTRL_SEARCH_ONLY);
    repeat (rng.range(0, 20)) @(posedge env.ctl.clk);
    env.apb.write(REG_CTRL, fth_enc_host::CTRL_BOTH);
    enc.wait_statuses(timeout_for(jobs.size(), 8192 * jobs.size()));
    check_all_ok(jobs, what);
  endtask

  task t_disable();
    enc.edr_log = 4;
    begin_test();
    for (int pass = 0; pass < 3; pass++) disable_pass(rng.range(5, 10), pass);
    for (int pass = 0; pass < 10; pass++) toggle_pass(pass);
    end_test(timeout_for(1, 8192), "enc_disable");
    enc.edr_log = 3;
  endtask

  // RANDOM SWEEP AGAINST THE MODEL
  task t_sweep();
    longint bits;
    enc.keep_finished = 1'b0;
    begin_test();
    for (int i = 0; i < sweep_jobs; i++) begin
      fth_enc_job job;
      if (i % 100 == 0) shake();
      submit_random(job);
      bits += job.e;
      if (i % 500 == 499) $display("tb_top: enc_sweep: %0d jobs submitted", i + 1);
    end
    end_test(timeout_for(sweep_jobs, bits), "enc_sweep");
    $display(
        "tb_top: enc_sweep: %0d random legal jobs, %0d frames compared with the model (%0d bits), %0d failures",
        sweep_jobs, enc.frames_compared, enc.bits_compared, enc.failures);
  endtask

  `include "tb_top_enc_settle_tests.svh"
endclass
