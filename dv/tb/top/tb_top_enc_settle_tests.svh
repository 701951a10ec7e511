  // ABORT AND MEMORY ERROR BEHIND A WAITING STATUS
  // A two-entry status ring holds one status, so the next job's status waits
  // for space while later jobs queue behind it. The offer of a job without a
  // frame is not seen at the ports. Its count is bounded from the later of
  // the cycle its outcome was settled and the offer bound of the job before
  // it, plus SETTLE_SLACK: ENC_ABORT acts in the cycle after the access phase
  // of its CMD write (1), the offer follows two cycles later (2), and the
  // count includes the cycle of the offer (1). Acceptance follows the
  // doorbell, so a bound taken from the doorbell can only excuse the block.
  // The queued jobs have waited WAIT_BEFORE_ABORT cycles, far longer than
  // one encode, so the encoder is taken to be done with them by the abort.
  localparam int SETTLE_SLACK = 4;
  localparam int WAIT_BEFORE_ABORT = 3000;
  localparam int WAIT_AFTER_ABORT = 4000;
  localparam int WAIT_AFTER_ERROR = 6000;
  localparam int QUEUED_JOBS = 16;
  localparam int QUEUED_ILLEGAL = 5;
  localparam int READ_AHEAD = 2;  // descriptors read ahead of the encoder
  localparam int ERROR_LIMIT = 2000;  // error to status posting with nothing to wait for
  localparam int ERROR_ATTEMPTS = 8;
  localparam int ERROR_DELAY[ERROR_ATTEMPTS] = '{12, 13, 14, 11, 15, 10, 16, 9};
  localparam bit [11:0] REG_CNT_ECC_UNCORR = 12'h104;

  // Pairs outside the legal set
  localparam int ILLEGAL_PAIRS = 6;
  localparam int ILLEGAL_A[ILLEGAL_PAIRS] = '{11, 1013, 20, 12, 360, 500};
  localparam int ILLEGAL_E[ILLEGAL_PAIRS] = '{100, 1087, 8193, 20, 1088, 510};

  task submit_illegal(output fth_enc_job job);
    int pick;
    pick = rng.range(0, ILLEGAL_PAIRS - 1);
    job  = enc.new_job(ILLEGAL_A[pick], ILLEGAL_E[pick]);
    base.check(!job.legal, $sformatf("enc_abort_wait: model takes A %0d E %0d as legal",
                                     ILLEGAL_A[pick], ILLEGAL_E[pick]));
    enc.submit(job);
  endtask

  task wait_status_count(int count, longint timeout);
    longint limit;
    limit = env.ctl.cycle + timeout;
    while (enc.statuses_seen < count && env.ctl.cycle < limit) @(posedge env.ctl.clk);
  endtask

  task wait_frame_count(int count, longint timeout);
    longint limit;
    limit = env.ctl.cycle + timeout;
    while (enc.frames_seen < count && env.ctl.cycle < limit) @(posedge env.ctl.clk);
  endtask

  // The first job's status fills the ring, and the second job's frame is
  // sent while its status waits for space
  task fill_ring(output fth_enc_job first, output fth_enc_job waiting, input string what);
    int statuses;
    int frames;
    statuses = enc.statuses_seen;
    frames = enc.frames_seen;
    enc.hold_acks = 1'b1;
    submit_random(first);
    wait_status_count(statuses + 1, 30000);
    submit_random(waiting);
    wait_frame_count(frames + 2, 30000);
    repeat (2 * enc.poll_interval) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == statuses + 1 && enc.frames_seen == frames + 2, $sformatf(
               "%0s: %0d statuses and %0d frames after two jobs into a two-entry ring, expected 1 and 2",
               what, enc.statuses_seen - statuses, enc.frames_seen - frames));
  endtask

  task release_ring(int jobs);
    enc.hold_acks = 1'b0;
    enc.wait_statuses(timeout_for(jobs, 8192 * jobs));
    wait_acknowledged(2000);
  endtask

  function int ring_offset(int index, int base_index);
    return (index - base_index + enc.edr_entries()) % enc.edr_entries();
  endfunction

  function longint later(longint first, longint second);
    return (first > second) ? first : second;
  endfunction

  // A job with a frame is offered after its last beat, and a job without one
  // two cycles after the later of the bound before it and its settle bound
  function void check_frameless_count(fth_enc_job job, longint settled, longint previous,
                                      string what, output longint bound);
    fth_job_code_e code;
    longint cycles;
    longint limit;
    code   = fth_job_code_e'(job.status[13:10]);
    cycles = longint'(job.status[95:64]);
    bound  = later(settled, previous) + SETTLE_SLACK;
    limit  = bound - job.doorbell_cycle;
    $display(
        "tb_top: %0s: %0s %0s without a frame, cycle count %0d, bound %0d, doorbell to status write %0d",
        what, job.describe(), code.name(), cycles, limit, job.status_cycle - job.doorbell_cycle);
    base.check(cycles <= limit, $sformatf(
               "%0s: %0s (%0s) counts %0d cycles, %0d over its bound of %0d",
               what, job.describe(), code.name(), cycles, cycles - limit, limit));
  endfunction

  function void check_abort_codes(fth_enc_job jobs[$], longint abort_cycle, int read_before,
                                  int read_after, string what);
    int phase;  // 0 done before the abort, 1 aborted, 2 run as new jobs after it
    int counts[3];
    phase = 0;
    foreach (jobs[i]) begin
      fth_enc_job job;
      fth_job_code_e code;
      int position;
      job = jobs[i];
      if (!job.done) continue;
      code = fth_job_code_e'(job.status[13:10]);
      position = ring_offset(job.ring_idx, jobs[0].ring_idx);
      if (!job.legal) begin
        base.check(code == JOB_ILLEGAL && job.frame == null, $sformatf(
                   "%0s: %0s ended with %0s, expected JOB_ILLEGAL without a frame", what,
                   job.describe(), code.name()));
        continue;
      end
      if (i < 2) begin
        base.check(code == JOB_OK && job.frame != null && job.frame.last_offer() <= abort_cycle,
                   $sformatf("%0s: %0s, sent before the abort, ended with %0s", what,
                             job.describe(), code.name()));
        continue;
      end
      if (code == JOB_OK && job.frame != null && job.frame.last_offer() <= abort_cycle) begin
        base.check(phase == 0, $sformatf("%0s: %0s completed before the abort after an aborted job",
                                         what, job.describe()));
        counts[0]++;
      end else if (code == JOB_OK && job.frame != null) begin
        base.check(job.frame.first_offer() > abort_cycle + ABORT_SLACK, $sformatf(
                   "%0s: %0s ran on across the abort uncut (beats offered %0d to %0d, abort %0d)",
                   what, job.describe(), job.frame.first_offer(), job.frame.last_offer(),
                   abort_cycle));
        base.check(position >= read_before - READ_AHEAD, $sformatf(
                   "%0s: %0s ran after the abort, but %0d descriptors were read before it and at most %0d are read ahead",
                   what, job.describe(), read_before - position, READ_AHEAD));
        phase = 2;
        counts[2]++;
      end else if (code == JOB_ABORTED && job.frame != null) begin
        base.check(job.frame.abort && job.frame.first_offer() <= abort_cycle + ABORT_SLACK,
                   $sformatf("%0s: %0s cut with abort flag %0d, first beat %0d, abort %0d",
                             what, job.describe(), job.frame.abort, job.frame.first_offer(),
                             abort_cycle));
        base.check(phase < 2, $sformatf("%0s: %0s cut after a job that ran after the abort", what,
                                        job.describe()));
        phase = 1;
        counts[1]++;
      end else if (code == JOB_ABORTED) begin
        base.check(position < read_after, $sformatf(
                   "%0s: %0s aborted, but its descriptor was not read by the abort (EDR_CONS %0d jobs on)",
                   what, job.describe(), read_after));
        base.check(phase < 2, $sformatf(
                   "%0s: %0s aborted after a job that ran after the abort", what, job.describe()));
        phase = 1;
        counts[1]++;
      end else begin
        base.check(1'b0, $sformatf("%0s: %0s ended with %0s%0s", what, job.describe(),
                                   code.name(), (job.frame != null) ? " and a frame" : ""));
      end
    end
    $display(
        "tb_top: %0s: %0d descriptors read before the abort, %0d after it, legal queued jobs: %0d done before, %0d aborted, %0d run after",
        what, read_before, read_after, counts[0], counts[1], counts[2]);
  endfunction

  function void check_abort_counts(fth_enc_job jobs[$], longint abort_cycle, string what);
    longint previous;
    longint bound;
    previous = 0;
    foreach (jobs[i]) begin
      if (!jobs[i].done) continue;
      if (jobs[i].frame != null) begin
        check_framed_count(jobs[i], what);
        previous = jobs[i].frame.last_accept() + OFFER_SLACK;
      end else begin
        check_frameless_count(jobs[i], abort_cycle, previous, what, bound);
        previous = bound;
      end
    end
  endfunction

  // Illegal and legal jobs queue behind the waiting status, and ENC_ABORT
  // is written while it still waits. The ring is released only after the
  // aborted statuses have waited WAIT_AFTER_ABORT cycles more.
  task abort_pass();
    fth_enc_job jobs[$];
    fth_enc_job first;
    fth_enc_job waiting;
    bit [31:0] cons_before;
    bit [31:0] cons_after;
    longint abort_cycle;
    int kinds[$];
    int statuses;
    string what;
    what = "enc_abort_wait abort";
    fill_ring(first, waiting, what);
    jobs = '{first, waiting};
    statuses = enc.statuses_seen;

    // Illegal and legal jobs in random order, more than the block takes in
    for (int i = 0; i < QUEUED_JOBS; i++) kinds.push_back(i < QUEUED_ILLEGAL);
    rng.shuffle(kinds);
    foreach (kinds[i]) begin
      fth_enc_job job;
      if (kinds[i] == 1) begin
        submit_illegal(job);
      end else begin
        submit_random(job);
        job.may_abort = 1'b1;
      end
      jobs.push_back(job);
    end
    repeat (WAIT_BEFORE_ABORT) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == statuses, $sformatf(
               "%0s: %0d statuses written to a full ring before the abort", what,
               enc.statuses_seen - statuses));

    // Abort, with the ring position on either side
    env.apb.read(fth_enc_host::EDR_CONS, cons_before);
    abort_now(abort_cycle);
    env.apb.read(fth_enc_host::EDR_CONS, cons_after);
    repeat (WAIT_AFTER_ABORT) @(posedge env.ctl.clk);
    base.check(enc.statuses_seen == statuses, $sformatf(
               "%0s: %0d statuses written to a full ring after the abort", what,
               enc.statuses_seen - statuses));
    $display("tb_top: %0s: ENC_ABORT at cycle %0d, %0d frames sent, ring released at %0d", what,
             abort_cycle, enc.frames_seen, env.ctl.cycle);

    release_ring(jobs.size());
    check_abort_codes(jobs, abort_cycle, ring_offset(int'(cons_before[7:0]), first.ring_idx),
                      ring_offset(int'(cons_after[7:0]), first.ring_idx), what);
    check_abort_counts(jobs, abort_cycle, what);
  endtask

  // PAYLOAD MEMORY ERROR BEHIND A WAITING STATUS
`ifndef TB_TOP_PORTS_ONLY
  // Flips both payload slots a set number of cycles after the last beat of
  // the job's payload read
  task flip_payload(fth_enc_job job, int delay, output bit flipped);
    bit [39:0] low;
    bit [2:0] id;
    longint limit;
    low = fth_enc_host::PAYLOAD_BASE + 40'(8192 * (job.number % fth_enc_host::PAYLOAD_SLOTS));
    limit = env.ctl.cycle + 20000;
    flipped = 1'b0;
    while (!(env.mem.vif.arvalid && env.mem.vif.arready && env.mem.vif.araddr >= low &&
             env.mem.vif.araddr < low + 40'd8192) && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
    id = env.mem.vif.arid;
    while (!(env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast &&
             env.mem.vif.rid == id) && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
    if (env.ctl.cycle >= limit) return;
    repeat (delay) @(posedge env.ctl.clk);
    base.ras_tests.door.enc_payload(2);
    flipped = 1'b1;
  endtask

  // Waits for the last beat of a read that failed
  task wait_read_error(output longint cycle);
    longint limit;
    limit = env.ctl.cycle + 20000;
    while (!(env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast &&
             env.mem.vif.rresp != RESP_OKAY) && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
    cycle = env.ctl.cycle;
  endtask
`endif

  // The victim's count may take in the ring wait only through the job
  // before it, whose frame would then have been held back. A failed job's
  // settle is bounded by the cycle its error is seen at the ports plus the
  // 2,000 cycles in which its status must be posted when nothing waits. For
  // the payload flip that is the first CNT_ECC_UNCORR read that shows it.
  // With behind_failed set, a job whose payload read fails sits between
  // the waiting status and the victim.
  task error_pass(bit behind_failed);
    string what;
    what = behind_failed ? "enc_abort_wait memory error behind a failed read" :
        "enc_abort_wait memory error";
`ifdef TB_TOP_PORTS_ONLY
    base.check(1'b0, {what, ": this build has no memory backdoor"});
`else
    begin
      bit landed;
      landed = 1'b0;
      for (int attempt = 0; attempt < ERROR_ATTEMPTS && !landed; attempt++) begin
        fth_enc_job jobs[$];
        fth_enc_job first;
        fth_enc_job waiting;
        fth_enc_job failed;
        fth_enc_job victim;
        fth_enc_job next;
        fth_job_code_e code;
        bit [31:0] errors_before;
        bit [31:0] errors_after;
        longint failed_cycle;
        longint seen_cycle;
        longint previous;
        int failures;
        int excused;
        int statuses;
        bit flipped;

        fill_ring(first, waiting, what);
        jobs = '{first, waiting};
        statuses = enc.statuses_seen;
        if (behind_failed) begin
          int a;
          int e;
          enc.random_legal(a, e);
          failed = enc.new_job(a, e);
          failed.payload_resp = RESP_SLVERR;
          enc.submit(failed);
          wait_read_error(failed_cycle);
          jobs.push_back(failed);
        end
        env.read_reg(REG_CNT_ECC_UNCORR, errors_before);

        // The host expects JOB_OK of the victim, so it is kept quiet here and
        // the one failure that JOB_MEM_ERROR explains is taken back below
        failures  = enc.failures;
        enc.quiet = 1'b1;
        submit_legal(1012, 1087, victim);
        jobs.push_back(victim);
        flip_payload(victim, ERROR_DELAY[attempt], flipped);
        base.check(flipped, $sformatf("%0s: payload read of %0s not seen", what,
                                      victim.describe()));
        repeat (200) @(posedge env.ctl.clk);
        env.read_reg(REG_CNT_ECC_UNCORR, errors_after);
        seen_cycle = env.ctl.cycle;
        landed = errors_after != errors_before;
        if (landed) begin
          submit_random(next);
          jobs.push_back(next);
          repeat (WAIT_AFTER_ERROR) @(posedge env.ctl.clk);
          base.check(enc.statuses_seen == statuses, $sformatf(
                     "%0s: %0d statuses written to a full ring", what,
                     enc.statuses_seen - statuses));
        end
        release_ring(jobs.size());
        enc.quiet = 1'b0;
        env.mem.clear_errors();

        code = fth_job_code_e'(victim.status[13:10]);
        excused = (victim.done && code == JOB_MEM_ERROR && victim.frame == null) ? 1 : 0;
        if (enc.failures - failures == excused) enc.failures = failures;
        else
          base.check(1'b0, $sformatf("%0s: encode host raised %0d failures, %0d expected", what,
                                     enc.failures - failures, excused));
        $display(
            "tb_top: %0s: attempt %0d, flip %0d cycles after RLAST, CNT_ECC_UNCORR %0d to %0d, %0s, %0s",
            what, attempt, ERROR_DELAY[attempt], errors_before, errors_after, code.name(),
            (victim.frame != null) ? "frame" : "no frame");
        base.check(victim.done, $sformatf("%0s: no status for %0s", what, victim.describe()));
        if (!landed) begin
          base.check(code == JOB_OK && victim.frame != null, $sformatf(
                     "%0s: %0s ended with %0s after a flip that CNT_ECC_UNCORR did not see", what,
                     victim.describe(), code.name()));
          continue;
        end

        // Codes, then counts in job order
        base.check(code == JOB_MEM_ERROR && victim.frame == null, $sformatf(
                   "%0s: %0s ended with %0s%0s, expected JOB_MEM_ERROR without a frame", what,
                   victim.describe(), code.name(), (victim.frame != null) ? " and a frame" : ""));
        if (behind_failed) begin
          base.check(failed.done && failed.status[13:10] == JOB_AXI_ERROR && failed.frame == null,
                     $sformatf("%0s: %0s not JOB_AXI_ERROR without a frame", what,
                               failed.describe()));
        end
        previous = 0;
        foreach (jobs[i]) begin
          if (!jobs[i].done) continue;
          if (jobs[i] == victim || jobs[i] == failed) begin
            if (jobs[i].frame != null) continue;
            check_frameless_count(jobs[i], ((jobs[i] == victim) ? seen_cycle : failed_cycle) +
                                  ERROR_LIMIT, previous, what, previous);
            continue;
          end
          base.check(jobs[i].status[13:10] == JOB_OK && jobs[i].frame != null, $sformatf(
                     "%0s: %0s not JOB_OK with a frame", what, jobs[i].describe()));
          if (jobs[i].frame == null) continue;
          check_framed_count(jobs[i], what);
          previous = jobs[i].frame.last_accept() + OFFER_SLACK;
        end
      end
      base.check(landed, $sformatf("%0s: no flip in %0d attempts reached the payload", what,
                                   ERROR_ATTEMPTS));
    end
`endif
  endtask

  task t_abort_wait();
    enc.esr_log = 1;
    enc.edr_log = 5;
    env.cb.ready_percent = rng.range(40, 100);
    begin_test();
    wait_scrub();
    abort_pass();
    error_pass(1'b0);
    error_pass(1'b1);
    end_test(timeout_for(2, 16384), "enc_abort_wait");
    enc.edr_log = 3;
  endtask
