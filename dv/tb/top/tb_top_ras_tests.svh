// RECOVERY TESTS
class fth_top_ras_tests;
  fth_top_tests base;
  fth_top_env env;
  fth_top_enc_tests encode;
  fth_enc_host enc;
  fth_ras_door door;
  fth_ras_probe probe;
  fth_close_probe closer;
  bit probing;
  bit closer_running;

  // REGISTERS
  localparam bit [11:0] REG_ENGINE_EN = 12'h014;
  localparam bit [11:0] REG_ENGINE_STATE = 12'h018;
  localparam bit [11:0] REG_RESTART_CFG = 12'h01C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h0E0;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h0E4;
  localparam bit [11:0] REG_CNT_BASE = 12'h100;
  localparam bit [11:0] REG_ERRLOG_STAT = 12'h140;
  localparam bit [11:0] REG_ERRLOG_DATA0 = 12'h144;
  localparam bit [11:0] REG_ERRLOG_POP = 12'h158;

  // Counter indices from CNT_ECC_CORR
  localparam int CNT_ECC_CORR = 0;
  localparam int CNT_ECC_UNCORR = 1;
  localparam int CNT_AXI_ERR = 2;
  localparam int CNT_WDOG = 3;
  localparam int CNT_LLR_ERR = 5;
  localparam int CNT_RESTART = 6;
  localparam int CNT_UNC_LLR = 8;
  localparam int CNT_UNC_STAGE = 9;
  localparam int CNT_UNC_BITS = 10;
  localparam int CNT_UNC_CRC = 11;
  localparam int CNT_UNC_PROG = 12;
  localparam int CNT_UNC_DMA = 13;
  localparam int CNT_UNC_ENC = 14;
  localparam int CNT_UNC_LOG = 15;
  localparam int NUM_COUNTERS = 16;

  localparam int LOG_ECC = 1;
  localparam int LOG_WDOG = 2;
  localparam int LOG_AXI = 3;
  localparam int LOG_LLR = 4;
  localparam int LOG_STATUS = 5;

  localparam int RECOVERY_LIMIT = 2000;
  localparam int WDOG_BASE = 256;  // WDOG_CFG reset value
  localparam int WDOG_SCALE = 4;
  localparam int SCRUB_CYCLES = 2048;  // deepest RAM wrapper, one word per cycle
  localparam bit [31:0] IRQ_ERROR = 32'h4;

  typedef bit [31:0] counters_t[NUM_COUNTERS];
  typedef bit [159:0] log_entry_t;

  // Worst figure of the running test
  longint worst_recovery;
  int fresh_a;

  function new(fth_top_tests base);
    fth_rng rng;
    this.base = base;
    this.env = base.env;
    encode = base.enc_tests;
    enc = encode.enc;
    rng = new(env.seed, 200);
    door = new(rng);
    probe = new(env.ctl, env.mem.vif);
    closer = new(env.ctl, env.apb.vif, env.llr.vif);
    fresh_a = 70;
  endfunction

  // Runs the named test and reports whether the name belongs to this group
  task run(string name, output bit found);
    int enc_failures;
    found = 1'b1;
    enc_failures = enc.failures;
    if (!probing) begin
      probing = 1'b1;
      fork
        probe.run();
      join_none
    end
    worst_recovery = -1;
    case (name)
      "ras_mem_flips": t_mem_flips();
      "ras_winner_bits": t_winner_bits();
      "ras_watchdog": t_watchdog();
      "ras_axi_errors": t_axi_errors();
      "ras_quarantine": t_quarantine();
      "ras_reset": t_ras_reset();
      "ras_soak": t_soak();
      "ras_enc_flips": t_enc_flips();
      "ras_crc_flips": t_crc_flips();
      "ras_llr_reads": t_llr_reads();
      "ras_close_walk": t_close_walk();
      "ras_long_batch": t_long_batch();
      "ras_engine_off": t_engine_off();
      "ras_wdog_result": t_wdog_result();
      default: found = 1'b0;
    endcase
    if (found) base.test_failures += enc.failures - enc_failures;
    if (found && worst_recovery >= 0) begin
      $display("tb_top: %0s: worst recovery %0d cycles (limit %0d)", name, worst_recovery,
               RECOVERY_LIMIT);
    end
  endtask

  function void check(bit ok, string what);
    base.check(ok, what);
  endfunction

  // REGISTER HELPERS
  task read_counters(output counters_t values);
    for (int i = 0; i < NUM_COUNTERS; i++) env.read_reg(REG_CNT_BASE + 12'(4 * i), values[i]);
  endtask

  function int delta(counters_t prior, counters_t later, int index);
    return int'(later[index] - prior[index]);
  endfunction

  // Reads and pops every entry held in the error log
  task drain_log(output log_entry_t entries[$]);
    bit [31:0] stat;
    entries = {};
    for (int guard = 0; guard < 64; guard++) begin
      log_entry_t entry;
      env.read_reg(REG_ERRLOG_STAT, stat);
      if (stat[4:0] == 0) break;
      for (int w = 0; w < 5; w++) begin
        bit [31:0] word;
        env.read_reg(REG_ERRLOG_DATA0 + 12'(4 * w), word);
        entry[32*w+:32] = word;
      end
      entries.push_back(entry);
      env.apb.write(REG_ERRLOG_POP, 32'h1);
    end
  endtask

  task arm_irq();
    env.apb.write(REG_IRQ_ENABLE, IRQ_ERROR);
    env.apb.write(REG_IRQ_STATUS, 32'h7);
  endtask

  function void recovery(string what, longint injected, longint posted);
    longint cycles;
    cycles = posted - injected;
    if (posted < 0) begin
      check(1'b0, $sformatf("%0s: error never posted", what));
      return;
    end
    $display("tb_top: %0s: posted %0d cycles after the injection (limit %0d)", what, cycles,
             RECOVERY_LIMIT);
    check(cycles >= 0 && cycles <= RECOVERY_LIMIT, $sformatf(
          "%0s: error posted %0d cycles after the injection", what, cycles));
    if (cycles > worst_recovery) worst_recovery = cycles;
  endfunction

  function longint record_cycle(fth_job job, int h);
    return probe.written_at(job.batch.desc.result_addr + 40'(RECORD_BYTES * h));
  endfunction

  // A failed hypothesis is posted by the later of its record's B response and
  // the interrupt. With several failed, the first record counts.
  function longint posted_after(fth_job job, int failed[$], longint injected);
    longint posted;
    posted = -1;
    foreach (failed[i]) begin
      longint cycle;
      cycle = record_cycle(job, failed[i]);
      if (cycle >= 0 && (posted < 0 || cycle < posted)) posted = cycle;
    end
    if (probe.irq_after(injected) > posted) posted = probe.irq_after(injected);
    return posted;
  endfunction

  function int watchdog_limit(int a, int al_code);
    return WDOG_BASE + WDOG_SCALE * fth_srch_batch::code_of(a, e_of_code(al_code)).n;
  endfunction

  // BATCHES
  // Two sizes on two RNTIs; sizes not used before force a fresh compile.
  function fth_batch_plan batch_of(int cands, int al_code, int a0, int a1, bit [31:0] deadline = 0);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'(a0);
    desc.a[1] = 8'(a1);
    desc.rnti_mask[0] = 8'b01;
    desc.rnti_mask[1] = 8'b10;
    desc.deadline = deadline;
    for (int c = 0; c < cands; c++) desc.add_candidate(3'(al_code), c, 4'b0011);
    plan = new(desc);
    plan.tx = new[cands];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, c % 2, c % 2);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  function fth_batch_plan single(int al_code, int a);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 1);
    desc.size_valid = 4'b0001;
    desc.a[0] = 8'(a);
    desc.rnti_mask[0] = 8'b1;
    desc.add_candidate(3'(al_code), 0, 4'b0001);
    plan = new(desc);
    plan.tx = new[1];
    plan.tx[0] = env.traffic.make_tx(desc, 0, 0);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  function int next_fresh_a();
    fresh_a = (fresh_a >= 100) ? 70 : fresh_a + 1;
    return fresh_a;
  endfunction

  // The next job after a fault must match the model, with no reset
  task next_job(string what);
    fth_job job;
    int a;
    a = next_fresh_a();
    env.submit(batch_of(2, AL_4, a, a + 30), job);
    env.wait_done(base.timeout_for(4), {what, " next job"});
    check(job.done && job.status[13:10] == JOB_OK, $sformatf(
          "%0s: next job not OK (%0s)", what, job_code(job)));
    if (job.done) base.check_sent(job);
  endtask

  function string enc_code(fth_enc_job job);
    fth_job_code_e code;
    if (!job.done) return "no status";
    code = fth_job_code_e'(job.status[13:10]);
    return code.name();
  endfunction

  function string job_code(fth_job job);
    fth_job_code_e code;
    if (!job.done) return "no status";
    code = fth_job_code_e'(job.status[13:10]);
    return code.name();
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge env.ctl.clk);
  endtask

  // Waits for a frame of engine 0 that rose after the given cycle, -1 on time-out
  task wait_frame(longint later, int limit, output int frame);
    longint stop;
    stop  = env.ctl.cycle + limit;
    frame = -1;
    while (frame < 0 && env.ctl.cycle < stop) begin
      @(posedge env.ctl.clk);
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (frame < 0 && probe.busy[0][f] && probe.rise_cycle[0][f] > later) frame = f;
      end
    end
  endtask

  // MEMORY FLIPS
  function string kind_name(fth_ras_mem_e kind);
    case (kind)
      RAS_MEM_LLR_BANK: return "LLR bank";
      RAS_MEM_LLR_STAGE: return "LLR staging accumulator";
      RAS_MEM_PE_FLOPS: return "engine stage flops";
      RAS_MEM_PE_WIDE: return "engine stage 7 and 8 macros";
      RAS_MEM_PE_BITS: return "engine bit memory";
      RAS_MEM_PROG: return "program store";
      RAS_MEM_FRZ_FLOPS: return "compiler flop arrays";
      RAS_MEM_DMA: return "DMA landing buffer";
      default: return "error log RAM";
    endcase
  endfunction

  function int kind_counter(fth_ras_mem_e kind);
    case (kind)
      RAS_MEM_LLR_BANK, RAS_MEM_LLR_STAGE: return CNT_UNC_LLR;
      RAS_MEM_PE_FLOPS, RAS_MEM_PE_WIDE: return CNT_UNC_STAGE;
      RAS_MEM_PE_BITS: return CNT_UNC_BITS;
      RAS_MEM_PROG, RAS_MEM_FRZ_FLOPS: return CNT_UNC_PROG;
      RAS_MEM_DMA: return CNT_UNC_DMA;
      default: return CNT_UNC_LOG;
    endcase
  endfunction

  function bit parity_kind(fth_ras_mem_e kind);
    return kind == RAS_MEM_PE_FLOPS || kind == RAS_MEM_FRZ_FLOPS;
  endfunction

  function bit frame_kind(fth_ras_mem_e kind);
    return kind inside {RAS_MEM_PE_FLOPS, RAS_MEM_PE_WIDE, RAS_MEM_PE_BITS};
  endfunction

  // Flips at a point where the kind holds live data, returns the cycle
  task inject(fth_ras_mem_e kind, int count, fth_job job, int attempt, output longint cycle,
              output int victim);
    int frame;
    victim = -1;
    cycle  = -1;
    case (kind)
      RAS_MEM_LLR_BANK: begin
        while (!env.llr.idle()) @(posedge env.ctl.clk);
        wait_cycles(door.rng.range(0, 20));
        door.llr_bank(0, count);
        door.llr_bank(1, count);
      end
      RAS_MEM_LLR_STAGE: begin
        int half;
        half = env.llr.accepted.size() + base.plan_beats(job.plan) / 4 + 5 * attempt;
        while (env.llr.accepted.size() < half && !env.llr.idle()) @(posedge env.ctl.clk);
        door.llr_stage(count);
      end
      RAS_MEM_FRZ_FLOPS: begin
        longint stop;
        stop = env.ctl.cycle + 20000;
        while (!(`FTH_RAS_DUT.u_frz.i_cmp_valid && `FTH_RAS_DUT.u_frz.o_cmp_ready) &&
               env.ctl.cycle < stop)
          @(posedge env.ctl.clk);
        begin
          longint start;
          start = env.ctl.cycle;
          for (int quarter = 0; quarter < 4; quarter++) begin
            wait_cycles(3 + 8 * attempt);
            door.frz_flops(quarter);
          end
          while (!`FTH_RAS_DUT.u_frz.o_cmp_done_valid && env.ctl.cycle < stop)
            @(posedge env.ctl.clk);
          $display("tb_top: ras_mem_flips: compile done %0d cycles after its request, error %0d",
                   env.ctl.cycle - start, `FTH_RAS_DUT.u_frz.o_cmp_err);
        end
      end
      RAS_MEM_DMA: begin
        longint stop;
        bit [39:0] table_addr;
        table_addr = {job.batch.desc.cand_addr[39:4], 4'h0};
        stop = env.ctl.cycle + 20000;
        while (!(env.mem.vif.arvalid && env.mem.vif.arready && env.mem.vif.araddr == table_addr) &&
               env.ctl.cycle < stop)
          @(posedge env.ctl.clk);
        wait_cycles(env.mem.read_latency_min + 1 + attempt);
        door.dma_buffer(count);
      end
      default: begin
        wait_frame(job.submit_cycle, 40000, frame);
        if (frame < 0) return;
        // The bit memory is read back at traceback, so its flips land late
        if (kind == RAS_MEM_PE_BITS) wait_cycles(door.rng.range(250, 350) + 100 * attempt);
        else wait_cycles(door.rng.range(20, 120) + 60 * attempt);
        if (!probe.busy[0][frame]) return;
        victim = probe.running[0][frame];
        case (kind)
          RAS_MEM_PE_FLOPS: door.pe_flops(frame);
          RAS_MEM_PE_WIDE: door.pe_wide(frame, count);
          RAS_MEM_PE_BITS: door.pe_bits(frame, count);
          default: door.prog_store(count);
        endcase
        if (kind == RAS_MEM_PROG) victim = -1;
      end
    endcase
    cycle = env.ctl.cycle;
  endtask

  // CNT_ECC_UNCORR moved, and of the CNT_UNC counters only that of the kind
  function void check_unc_counters(string what, fth_ras_mem_e kind, counters_t prior,
                                   counters_t later);
    check(delta(prior, later, CNT_ECC_UNCORR) > 0, $sformatf("%0s: CNT_ECC_UNCORR unchanged",
                                                                what));
    for (int i = CNT_UNC_LLR; i <= CNT_UNC_LOG; i++) begin
      int want;
      want = (i == kind_counter(kind)) ? delta(prior, later, CNT_ECC_UNCORR) : 0;
      check(delta(prior, later, i) == want, $sformatf(
            "%0s: counter at %h moved by %0d, expected %0d", what, REG_CNT_BASE + 12'(4 * i),
            delta(prior, later, i), want));
    end
  endfunction

  // One fault of one kind, tried again when no read met the flipped data
  task mem_case(fth_ras_mem_e kind, int count);
    bit uncorr;
    bit landed;
    fth_hyp_code_e code;
    string what;
    uncorr = count > 1 || parity_kind(kind);
    code = (kind inside {RAS_MEM_PROG, RAS_MEM_FRZ_FLOPS}) ? HYP_PROG_ERROR : HYP_MEM_ERROR;
    what = $sformatf("%0s, %0s", kind_name(kind), uncorr ? "uncorrectable" : "single flip");
    landed = 1'b0;

    for (int attempt = 0; attempt < 4 && !landed; attempt++) begin
      counters_t prior;
      counters_t later;
      log_entry_t entries[$];
      fth_batch_plan plan;
      fth_job job;
      fth_stream_beat_t beats[$];
      longint injected;
      int victim;
      int failed[$];

      read_counters(prior);
      drain_log(entries);
      arm_irq();

      // Victim batch
      case (kind)
        RAS_MEM_LLR_STAGE: plan = batch_of(2, AL_16, next_fresh_a(), 40);
        RAS_MEM_DMA: plan = batch_of(2, AL_4, 40, 60);
        RAS_MEM_FRZ_FLOPS: plan = batch_of(4, AL_8, next_fresh_a(), next_fresh_a() + 30);
        default: plan = batch_of(4, AL_8, 40, 60);
      endcase
      if (kind == RAS_MEM_DMA) begin
        env.mem.read_latency_min = 20;
        env.mem.read_latency_max = 20;
        env.mem.r_valid_percent  = 100;
      end
      env.host.submit(plan, job);
      if (uncorr) job.batch.injected |= code_bit(code);
      job.batch.corr_possible = 1'b1;
      if (kind == RAS_MEM_DMA && uncorr) job.early_codes = code_bit(JOB_MEM_ERROR);
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);

      inject(kind, count, job, attempt, injected, victim);
      check(injected >= 0, $sformatf("%0s: no point to inject at", what));
      env.wait_done(base.timeout_for(8), what);
      env.mem.read_latency_min = 2;
      env.mem.read_latency_max = 40;
      env.mem.r_valid_percent  = 80;
      read_counters(later);
      drain_log(entries);
      if (!job.done || injected < 0) continue;

      foreach (job.batch.observed[h]) if (job.batch.observed[h] == code) failed.push_back(h);
      if (!uncorr) landed = delta(prior, later, CNT_ECC_CORR) > 0;
      else if (kind == RAS_MEM_DMA) landed = job.status[13:10] == JOB_MEM_ERROR;
      else if (kind == RAS_MEM_FRZ_FLOPS) landed = delta(prior, later, CNT_UNC_PROG) > 0;
      else landed = failed.size() != 0;
      $display("tb_top: ras_mem_flips: %0s, attempt %0d: %0d flips, %0d failed hypotheses, %0s",
               what, attempt, door.flips, failed.size(),
               job_code(job));
      door.flips = 0;
      if (!landed) begin
        check(!uncorr || kind == RAS_MEM_DMA || delta(prior, later, CNT_ECC_UNCORR) == 0, $sformatf(
              "%0s: %0d uncorrectable errors counted and no hypothesis failed", what,
              delta(prior, later, CNT_ECC_UNCORR)));
        continue;
      end

      if (!uncorr) begin
        check(delta(prior, later, CNT_ECC_UNCORR) == 0, $sformatf(
              "%0s: CNT_ECC_UNCORR moved by %0d", what, delta(prior, later, CNT_ECC_UNCORR)));
        check(entries.size() == 0, $sformatf("%0s: %0d error log entries", what, entries.size()));
        continue;
      end

      check_unc_counters(what, kind, prior, later);

      // A compile that read a bad word is retried, so no hypothesis fails
      if (kind == RAS_MEM_FRZ_FLOPS) begin
        check(failed.size() == 0, $sformatf("%0s: hypotheses %p failed after a retried compile",
                                            what, failed));
        check(entries.size() == 0, $sformatf("%0s: %0d error log entries", what, entries.size()));
        continue;
      end

      // The failed hypothesis, its log entry and the interrupt
      if (kind == RAS_MEM_DMA) begin
        check(entries.size() == 1 && entries[0][3:0] == LOG_ECC &&
                  entries[0][31:16] == 16'(job.batch.seq), $sformatf(
              "%0s: %0d log entries, first %h", what, entries.size(),
              (entries.size() != 0) ? entries[0] : '0));
        recovery(what, injected, job.status_cycle);
        continue;
      end
      if (frame_kind(kind)) begin
        check(failed.size() == 1 && victim % 64 == failed[0], $sformatf(
              "%0s: hypotheses %p failed, frame ran hypothesis %0d", what, failed, victim % 64));
      end
      check(entries.size() == failed.size(), $sformatf(
            "%0s: %0d log entries for %0d failed hypotheses", what, entries.size(), failed.size()));
      foreach (entries[i]) begin
        bit named;
        named = 1'b0;
        foreach (failed[j]) if (int'(entries[i][11:6]) == failed[j]) named = 1'b1;
        check(entries[i][3:0] == LOG_ECC && entries[i][31:16] == 16'(job.batch.seq) && named,
              $sformatf("%0s: log entry %h", what, entries[i]));
        if (kind != RAS_MEM_LLR_BANK && kind != RAS_MEM_LLR_STAGE && kind != RAS_MEM_FRZ_FLOPS)
          check(entries[i][5:4] == 0, $sformatf("%0s: log entry names engine %0d", what,
                                                entries[i][5:4]));
      end
      check(probe.irq_after(injected) >= 0, $sformatf("%0s: no interrupt", what));
      recovery(what, injected, posted_after(job, failed, injected));
    end
    check(landed, $sformatf("%0s: no attempt in 4 showed the error", what));
    next_job(what);
  endtask

  // Error log RAM: entries held while their words are flipped, then read
  task log_case();
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_job jobs[3];
    drain_log(entries);
    foreach (jobs[i]) begin
      fth_batch_plan plan;
      plan = batch_of(2, AL_4, 40, 60);
      plan.desc_resp = RESP_SLVERR;
      env.submit(plan, jobs[i]);
    end
    env.wait_done(base.timeout_for(6), "error log RAM");
    env.mem.clear_errors();
    read_counters(prior);
    door.error_log(2);
    door.flips = 0;
    drain_log(entries);
    read_counters(later);
    $display("tb_top: ras_mem_flips: error log RAM: %0d entries read after the flips",
             entries.size());
    check(delta(prior, later, CNT_UNC_LOG) > 0 && delta(prior, later, CNT_ECC_UNCORR) ==
              delta(prior, later, CNT_UNC_LOG), $sformatf(
          "error log RAM: CNT_UNC_LOG moved by %0d, CNT_ECC_UNCORR by %0d",
          delta(prior, later, CNT_UNC_LOG), delta(prior, later, CNT_ECC_UNCORR)));
    next_job("error log RAM");
  endtask

  task t_mem_flips();
    env.begin_test();
    env.apb.write(REG_ENGINE_EN, 32'h1);
    mem_case(RAS_MEM_LLR_BANK, 2);
    mem_case(RAS_MEM_LLR_BANK, 1);
    mem_case(RAS_MEM_LLR_STAGE, 2);
    mem_case(RAS_MEM_LLR_STAGE, 1);
    mem_case(RAS_MEM_PE_FLOPS, 1);
    mem_case(RAS_MEM_PE_WIDE, 2);
    mem_case(RAS_MEM_PE_WIDE, 1);
    mem_case(RAS_MEM_PE_BITS, 2);
    mem_case(RAS_MEM_PE_BITS, 1);
    mem_case(RAS_MEM_PROG, 2);
    mem_case(RAS_MEM_PROG, 1);
    mem_case(RAS_MEM_FRZ_FLOPS, 1);
    mem_case(RAS_MEM_DMA, 2);
    mem_case(RAS_MEM_DMA, 1);
    log_case();
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // ONE BAD LLR WORD LOADED BY SIBLINGS
  // Four sizes on one AL 1 or AL 2 candidate, so four sibling loads read the
  // flipped word, and a second candidate of the same sizes that must not
  // fail. The engines stay disabled until the word is flipped, so every load
  // comes after the flip.
  function fth_batch_plan sibling_batch(int al_code);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    int sizes[MAX_SIZES] = '{20, 36, 52, 68};
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = '1;
    foreach (sizes[s]) begin
      desc.a[s] = 8'(sizes[s]);
      desc.rnti_mask[s] = 8'b11;
    end
    for (int c = 0; c < 2; c++) desc.add_candidate(3'(al_code), c << al_code, '1);
    plan = new(desc);
    plan.tx = new[2];
    plan.tx[0] = env.traffic.make_tx(desc, 2, 0);
    plan.tx[1] = env.traffic.make_tx(desc, 1, 1);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  task llr_reads_case(int al_code);
    localparam int LAND_CYCLES = 200;
    localparam int VICTIM_WORD = 2;
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_batch_plan plan;
    fth_job job;
    fth_stream_beat_t beats[$];
    longint enabled;
    longint limit;
    int loads = 0;
    int siblings[$];
    int count;
    string what;

    what = $sformatf("LLR word %0d of candidate 0 at N = %0d", VICTIM_WORD,
                     (al_code == AL_1) ? 128 : 256);
    read_counters(prior);
    drain_log(entries);
    arm_irq();

    // Land the batch with the engines off
    env.apb.write(REG_ENGINE_EN, 32'h0);
    plan = sibling_batch(al_code);
    env.host.submit(plan, job);
    job.batch.injected |= code_bit(HYP_MEM_ERROR);
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);
    limit = env.ctl.cycle + base.timeout_for(8);
    while (!env.llr.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    wait_cycles(LAND_CYCLES);

    // Flip, then start the loads
    door.llr_word(0, VICTIM_WORD, 2);
    door.llr_word(1, VICTIM_WORD, 2);
    door.flips = 0;
    probe.clear();
    enabled = env.ctl.cycle;
    env.apb.write(REG_ENGINE_EN, 32'hF);
    env.wait_done(base.timeout_for(8), what);
    read_counters(later);
    drain_log(entries);
    if (!job.done) return;

    foreach (probe.dispatches[e]) loads += probe.dispatches[e];
    foreach (job.batch.hyps[h]) begin
      if (job.batch.hyps[h].cand == 0) begin
        check(job.batch.observed[h] == HYP_MEM_ERROR, $sformatf(
              "%0s: hyp %0d is %0s", what, h, job.batch.observed[h].name()));
        siblings.push_back(h);
      end else begin
        check(job.batch.observed[h] != HYP_MEM_ERROR, $sformatf(
              "%0s: hyp %0d of the clean candidate is HYP_MEM_ERROR", what, h));
      end
    end
    count = delta(prior, later, CNT_UNC_LLR);
    $display("tb_top: ras_llr_reads: %0s: %0d loads, CNT_UNC_LLR +%0d for %0d sibling loads of the word, %0s",
             what, loads, count, siblings.size(), job_code(job));

    // The interface counts every read and says that some words are read
    // twice, but not which ones, so only the bounds are checked.
    check(count >= siblings.size() && count <= 2 * siblings.size(), $sformatf(
          "%0s: CNT_UNC_LLR moved by %0d for %0d loads, expected %0d to %0d", what, count,
          siblings.size(), siblings.size(), 2 * siblings.size()));
    check(delta(prior, later, CNT_ECC_UNCORR) == count, $sformatf(
          "%0s: CNT_ECC_UNCORR moved by %0d, CNT_UNC_LLR by %0d", what,
          delta(prior, later, CNT_ECC_UNCORR), count));
    for (int i = CNT_UNC_STAGE; i <= CNT_UNC_LOG; i++) begin
      check(delta(prior, later, i) == 0, $sformatf("%0s: counter at %h moved by %0d", what,
                                                   REG_CNT_BASE + 12'(4 * i), delta(prior, later, i)));
    end
    check(job.status[13:10] == JOB_HYP_ERRORS, $sformatf("%0s: status %0s", what, job_code(job)));

    // One log entry per sibling
    check(entries.size() == siblings.size(), $sformatf(
          "%0s: %0d log entries for %0d failed hypotheses", what, entries.size(), siblings.size()));
    foreach (siblings[j]) begin
      int named;
      named = 0;
      foreach (entries[i]) begin
        if (entries[i][3:0] == LOG_ECC && entries[i][31:16] == 16'(job.batch.seq) &&
            int'(entries[i][11:6]) == siblings[j])
          named++;
      end
      check(named == 1, $sformatf("%0s: hyp %0d named by %0d log entries", what, siblings[j], named));
    end

    check(probe.irq_after(enabled) >= 0, $sformatf("%0s: no interrupt", what));
    recovery(what, enabled, posted_after(job, siblings, enabled));
    next_job(what);
  endtask

  task t_llr_reads();
    env.begin_test();
    llr_reads_case(AL_1);
    llr_reads_case(AL_2);
  endtask

  // CLOSE IN THE CYCLE THAT ENDS INGEST
  // Batch X has 12 AL 1 candidates: 0, 2 and 3 good, 1 one beat short, 4
  // cut off after three beats and 5 to 11 never sent. The first beat of the
  // illegal batch behind it ends X's ingest, so 4 to 11 fail in the end walk
  // unless X closes first. SRCH_ABORT or the deadline is moved across that
  // beat one cycle at a time.
  localparam int WALK_CANDS = 12;
  localparam int WALK_DEADLINE = 300;
  localparam int WALK_SETTLE = 60;

  function fth_batch_plan walk_batch(bit [31:0] deadline);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    env.traffic.fill_rntis(desc, 2);
    desc.size_valid = 4'b0011;
    desc.a[0] = 8'd30;
    desc.a[1] = 8'd50;
    desc.rnti_mask[0] = 8'b01;
    desc.rnti_mask[1] = 8'b10;
    desc.deadline = deadline;
    for (int c = 0; c < WALK_CANDS; c++) desc.add_candidate(AL_1, c, 4'b0011);
    plan = new(desc);
    plan.tx = new[WALK_CANDS];
    foreach (plan.tx[c]) if (c inside {0, 2, 3}) plan.tx[c] = env.traffic.make_tx(desc, c % 2, c % 2);
    env.traffic.in_order(plan);
    env.traffic.make_all_llrs(plan);
    return plan;
  endfunction

  // Every beat of X but its last, which goes out with the ending beat
  function void walk_beats(fth_batch_plan plan, int seq, ref fth_stream_beat_t body[$],
                           output fth_stream_beat_t tail);
    fth_stream_beat_t cut[$];
    env.traffic.cand_beats(seq, 0, plan.llr[0], body);
    env.traffic.cand_beats(seq, 1, plan.llr[1], body, beats_of_e(E_PER_CCE) - 1);
    env.traffic.cand_beats(seq, 2, plan.llr[2], body);
    env.traffic.cand_beats(seq, 3, plan.llr[3], body);
    env.traffic.cand_beats(seq, 4, plan.llr[4], cut);
    body.push_back(cut[0]);
    body.push_back(cut[1]);
    tail = cut[2];
  endfunction

  // One run. In abort runs skew is the delay of the CMD write after the two
  // last beats are queued (negative: ahead of them). In deadline runs the two
  // beats are queued push_at cycles after X is bound.
  task walk_case(bit deadline, int skew, int push_at, output longint close_at,
                 output longint push_delay);
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_batch_plan plan;
    fth_batch_plan illegal;
    fth_job job;
    fth_job dropped;
    fth_stream_beat_t body[$];
    fth_stream_beat_t tail[$];
    fth_stream_beat_t last;
    longint limit;
    longint pushed;
    bit [31:0] held;
    int walked;
    int reported;
    int after;
    int at;
    int logged;
    string what;

    close_at = -1;
    push_delay = -1;
    what = deadline ? $sformatf("deadline, beats %0d cycles after the bind", push_at) :
        $sformatf("SRCH_ABORT, CMD write %0d cycles after the beats", skew);
    read_counters(prior);
    drain_log(entries);

    // X, then an illegal batch whose beat ends X
    plan = walk_batch(deadline ? WALK_DEADLINE : 0);
    env.host.submit(plan, job);
    job.batch.abort_window = !deadline;
    illegal = base.small_batch();
    illegal.desc.rnti[1] = illegal.desc.rnti[0];
    env.host.submit(illegal, dropped);
    env.traffic.make_all_llrs(illegal);
    env.traffic.cand_beats(dropped.batch.seq, 0, illegal.llr[0], tail);
    closer.watch(job.batch.seq, dropped.batch.seq);

    walk_beats(plan, job.batch.seq, body, last);
    tail.push_front(last);
    tail = tail[0:1];
    env.llr.push(body);
    limit = env.ctl.cycle + 20000;
    while ((closer.bind_cycle < 0 || !env.llr.idle()) && env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
    check(closer.bind_cycle >= 0, $sformatf("%0s: X never bound", what));

    // The two last beats and the close
    env.llr.stall_percent = 0;
    env.apb.idle_percent = 0;
    if (deadline) begin
      while (env.ctl.cycle < closer.bind_cycle + push_at) @(posedge env.ctl.clk);
      pushed = env.ctl.cycle;
      env.llr.push(tail);
    end else begin
      wait_cycles(WALK_SETTLE);
      pushed = env.ctl.cycle;
      fork
        begin
          if (skew < 0) wait_cycles(-skew);
          env.llr.push(tail);
        end
        begin
          if (skew > 0) wait_cycles(skew);
          env.apb.write(REG_CMD, 32'h1);
        end
      join
      if (skew < 0) pushed -= skew;
    end
    env.wait_done(base.timeout_for(2 * WALK_CANDS), what);
    env.llr.stall_percent = 20;
    env.apb.idle_percent = 30;
    env.read_reg(REG_ERRLOG_STAT, held);
    close_at = closer.close_cycle - closer.bind_cycle;
    push_delay = closer.beat_cycle - pushed;
    next_job(what);
    read_counters(later);
    drain_log(entries);
    if (!job.done) return;

    // Outcomes of the walked candidates
    walked = 0;
    for (int c = 4; c < WALK_CANDS; c++) begin
      int bad;
      int aborted;
      bad = 0;
      aborted = 0;
      foreach (job.batch.hyps[h]) begin
        if (job.batch.hyps[h].cand != c) continue;
        if (job.batch.observed[h] == HYP_LLR_ERROR) bad++;
        if (job.batch.observed[h] == HYP_ABORTED) aborted++;
      end
      check(bad == 2 || aborted == 2, $sformatf(
            "%0s: candidate %0d has %0d HYP_LLR_ERROR and %0d HYP_ABORTED of 2", what, c, bad,
            aborted));
      if (bad != 0) walked++;
      foreach (closer.event_cycle[i]) begin
        if (closer.event_cand[i] == c && closer.event_bad[i] && closer.close_cycle >= 0 &&
            closer.event_cycle[i] > closer.close_cycle) begin
          check(bad == 0, $sformatf(
                "%0s: candidate %0d took HYP_LLR_ERROR from an event %0d cycles after the close",
                what, c, closer.event_cycle[i] - closer.close_cycle));
        end
      end
    end

    // A close before the ending beat leaves no walk
    if (closer.close_cycle >= 0 && closer.beat_cycle >= 0 && closer.close_cycle < closer.beat_cycle)
      check(walked == 0, $sformatf("%0s: %0d candidates walked after a close %0d cycles earlier",
                                   what, walked, closer.beat_cycle - closer.close_cycle));

    // Counters and log: candidate 1 is logged, and every walked candidate
    // reported before the close is counted, whatever its outcome
    reported = 0;
    for (int c = 4; c < WALK_CANDS; c++) begin
      bit seen;
      seen = 1'b0;
      foreach (closer.event_cycle[i]) if (closer.event_cand[i] == c && closer.event_bad[i]) seen = 1'b1;
      if (seen) reported++;
    end
    check(walked <= reported, $sformatf(
          "%0s: %0d candidates ended HYP_LLR_ERROR but only %0d were reported", what, walked,
          reported));
    check(closer.bad_after_close(1'b0) == 0, $sformatf(
          "%0s: %0d walk reports after the close", what, closer.bad_after_close(1'b0)));
    check(delta(prior, later, CNT_LLR_ERR) == 1 + reported, $sformatf(
          "%0s: CNT_LLR_ERR moved by %0d, %0d walked candidates reported (%0d ended HYP_LLR_ERROR) and 1 logged",
          what, delta(prior, later, CNT_LLR_ERR), reported, walked));
    logged = 0;
    foreach (entries[i]) begin
      if (entries[i][3:0] == LOG_LLR && entries[i][31:16] == 16'(job.batch.seq) &&
          int'(entries[i][11:6]) == 1)
        logged++;
    end
    check(entries.size() == 1 && logged == 1, $sformatf(
          "%0s: %0d log entries, %0d of them for candidate 1", what, entries.size(), logged));
    check(held[4:0] == 5'(entries.size()), $sformatf(
          "%0s: %0d log entries at the status, %0d after the next batch", what, held[4:0],
          entries.size()));

    after = closer.bad_after_close(1'b0);
    at = closer.bad_after_close(1'b1);
    $display("tb_top: ras_close_walk: %0s: %0s; abort %0s, close %0s after the ending beat; %0d walked candidates reported, %0d of them HYP_LLR_ERROR, bad events %0d in the close cycle and %0d after it; CNT_LLR_ERR +%0d",
             what, job_code(job),
             (closer.abort_cycle < 0) ? "none" : $sformatf("%0d", closer.abort_cycle - closer.beat_cycle),
             (closer.close_cycle < 0) ? "none" : $sformatf("%0d", closer.close_cycle - closer.beat_cycle),
             reported, walked, at, after, delta(prior, later, CNT_LLR_ERR));
    closer.watch(-1, -1);
  endtask

  task t_close_walk();
    longint close_at;
    longint push_delay;
    longint calibrated;
    longint latency;
    env.begin_test();
    if (!closer_running) begin
      closer_running = 1'b1;
      fork
        closer.run();
      join_none
    end
    // Past a skew of 6 the steps widen, to reach closes after the whole walk
    latency = 3;
    for (int skew = -4; skew <= 22; skew += (skew < 6) ? 1 : 4) begin
      walk_case(1'b0, skew, 0, close_at, push_delay);
      if (push_delay > 0) latency = push_delay;
    end

    // The first deadline run finds the close, the others move the beats across it
    walk_case(1'b1, 0, WALK_DEADLINE + 100, calibrated, push_delay);
    check(calibrated > 0, "deadline: no close seen");
    if (calibrated <= 0) return;
    for (int offset = -5; offset <= 5; offset++) begin
      walk_case(1'b1, 0, int'(calibrated - latency - offset), close_at, push_delay);
    end
  endtask

  // WINNING PATH'S BIT MEMORY
  // A clean run of the same code sets the decode length, and the flips land
  // late in the next run, after most leaves are written and before traceback.
  task t_winner_bits();
    fth_job job;
    int length;
    bit landed;
    env.begin_test();
    env.apb.write(REG_ENGINE_EN, 32'h1);

    env.submit(single(AL_8, 100), job);
    env.wait_done(base.timeout_for(1), "winner_bits clean run");
    length = 0;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (probe.rise_cycle[0][f] > job.submit_cycle)
        length = int'(job.first_record_cycle - probe.rise_cycle[0][f]);
    end
    check(job.done && job.batch.observed[0] == HYP_DETECTED, "winner_bits: clean run not detected");
    $display("tb_top: ras_winner_bits: clean decode, %0d cycles from dispatch to record", length);

    landed = 1'b0;
    for (int attempt = 0; attempt < 5 && !landed; attempt++) begin
      counters_t prior;
      counters_t later;
      log_entry_t entries[$];
      fth_stream_beat_t beats[$];
      fth_batch_plan plan;
      longint injected;
      int frame;

      read_counters(prior);
      drain_log(entries);
      arm_irq();
      plan = single(AL_8, 100);
      env.host.submit(plan, job);
      job.batch.injected |= code_bit(HYP_MEM_ERROR);
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);
      wait_frame(job.submit_cycle, 40000, frame);
      if (frame < 0) break;
      wait_cycles(length * (85 - 10 * attempt) / 100);
      injected = env.ctl.cycle;
      if (probe.busy[0][frame]) door.pe_bits(frame, 2);
      door.flips = 0;
      env.wait_done(base.timeout_for(1), "winner_bits");
      read_counters(later);
      drain_log(entries);
      if (!job.done) break;
      $display("tb_top: ras_winner_bits: attempt %0d, flips at %0d%% of the decode, %0s", attempt,
               85 - 10 * attempt, job.batch.observed[0].name());
      landed = job.batch.observed[0] == HYP_MEM_ERROR;
      if (!landed) continue;
      check(job.status[13:10] == JOB_HYP_ERRORS && job.status[22:16] == 0, $sformatf(
            "winner_bits: status %h", job.status));
      check(delta(prior, later, CNT_UNC_BITS) == 1 && delta(prior, later, CNT_ECC_UNCORR) == 1,
            $sformatf("winner_bits: CNT_UNC_BITS moved by %0d, CNT_ECC_UNCORR by %0d", delta(
                      prior, later, CNT_UNC_BITS), delta(prior, later, CNT_ECC_UNCORR)));
      check(entries.size() == 1 && entries[0][3:0] == LOG_ECC && entries[0][11:6] == 0 &&
                entries[0][31:16] == 16'(job.batch.seq), "winner_bits: log entry");
      begin
        int failed[$];
        failed.push_back(0);
        check(probe.irq_after(injected) >= 0, "winner_bits: no interrupt");
        recovery("winner_bits", injected, posted_after(job, failed, injected));
      end
    end
    check(landed, "winner_bits: the flipped bit memory was never read before traceback ended");
    next_job("winner_bits");
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // WATCHDOG WITH BOTH FRAMES BUSY
  // Engine 0 alone is enabled. Its program stream is held, so batch A's
  // hypothesis hangs and batch B's hypothesis waits in the other frame.
  task t_watchdog();
    fth_job first;
    fth_job second;
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_stream_beat_t beats[$];
    fth_batch_plan plans[2];
    int frame;
    longint limit;
    longint expiry;
    int requeues;
    env.begin_test();
    env.apb.write(REG_ENGINE_EN, 32'h1);
    read_counters(prior);
    drain_log(entries);
    arm_irq();
    requeues = probe.requeues[0];

    door.hold_prog(0);
    plans[0] = single(AL_2, 30);
    plans[1] = single(AL_2, 31);
    env.host.submit(plans[0], first);
    first.batch.injected |= code_bit(HYP_ENGINE_ERROR);
    env.host.submit(plans[1], second);
    env.traffic.stream(plans[0], first.batch.seq, beats);
    env.traffic.stream(plans[1], second.batch.seq, beats);
    env.llr.push(beats);

    wait_frame(first.submit_cycle, 40000, frame);
    check(frame >= 0, "watchdog: batch A never dispatched");
    limit  = watchdog_limit(30, AL_2);
    expiry = probe.rise_cycle[0][(frame<0)?0 : frame] + limit;
    while (env.ctl.cycle < expiry - 1) @(posedge env.ctl.clk);
    check(probe.busy[0][0] && probe.busy[0][1], "watchdog: both frames not busy at the expiry");
    $display("tb_top: ras_watchdog: frame %0d of engine 0 starved, limit %0d cycles", frame, limit);
    wait_cycles(4);
    door.free_prog(0);
    env.wait_done(base.timeout_for(4), "watchdog");
    read_counters(later);
    drain_log(entries);

    check(first.done && first.batch.observed[0] == HYP_ENGINE_ERROR, "watchdog: A not failed");
    check(second.done && second.status[13:10] == JOB_OK, "watchdog: B not OK");
    if (second.done) base.check_sent(second);
    check(probe.requeues[0] - requeues == 1, $sformatf(
          "watchdog: %0d requeued results", probe.requeues[0] - requeues));
    check(delta(prior, later, CNT_WDOG) == 1 && delta(prior, later, CNT_RESTART) == 1, $sformatf(
          "watchdog: CNT_WDOG moved by %0d, CNT_RESTART by %0d", delta(prior, later, CNT_WDOG),
          delta(prior, later, CNT_RESTART)));
    check(entries.size() == 1 && entries[0][3:0] == LOG_WDOG && entries[0][5:4] == 0 &&
              entries[0][11:6] == 0 && entries[0][31:16] == 16'(first.batch.seq), $sformatf(
          "watchdog: %0d log entries, first %h", entries.size(),
          (entries.size() != 0) ? entries[0] : '0));
    if (first.done) begin
      int failed[$];
      failed.push_back(0);
      check(record_cycle(first, 0) >= expiry, $sformatf(
            "watchdog: record %0d cycles before the limit", expiry - record_cycle(first, 0)));
      recovery("watchdog", expiry, posted_after(first, failed, expiry));
    end
    next_job("watchdog");
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // AXI ERRORS ON THE SEARCH RING
  typedef enum int {
    AXI_DESC,
    AXI_TABLE,
    AXI_RECORD,
    AXI_SUMMARY,
    AXI_STATUS,
    AXI_KINDS
  } fth_ras_axi_e;

  // The status of a failed status write comes from the error log. The slot
  // still holds the entry of two laps before, with the phase that the next
  // lap expects, so the host writes the logged status back into it as
  // software must.
  task take_lost_status(fth_job job, int slot, longint injected);
    log_entry_t entries[$];
    fth_beat_t entry;
    longint stop;
    longint seen;
    stop = env.ctl.cycle + 20000;
    seen = -1;
    while (entries.size() == 0 && env.ctl.cycle < stop) begin
      seen = env.ctl.cycle;
      drain_log(entries);
      if (entries.size() == 0) wait_cycles(8);
    end
    check(entries.size() == 1 && entries[0][3:0] == LOG_STATUS, $sformatf(
          "status write error: %0d log entries, first %h", entries.size(),
          (entries.size() != 0) ? entries[0] : '0));
    if (entries.size() == 0) return;
    entry = fth_beat_t'(entries[0][159:32]);
    $display("tb_top: ras_axi_errors: status of seq %0d lost in slot %0d, log entry %h seen %0d cycles after the error",
             job.batch.seq, slot, entries[0], seen - injected);
    check(entry[7:0] == 8'(job.batch.ring_index) && entry[47:32] == 16'(job.batch.seq), $sformatf(
          "status write error: logged status %h", entry));
    recovery("failed status write", injected, (probe.irq_after(injected) > seen) ?
             probe.irq_after(injected) : seen);
    env.mem.poke(SSR_BASE + 40'(STATUS_BYTES * slot), entry);
    env.sb.status(entry, slot, env.ctl.cycle);
    env.host.release_buffer(entry);
    env.host.statuses_taken++;
    env.apb.write(REG_SSR_CONS, 32'(env.host.statuses_taken % env.host.ssr_entries()));
  endtask

  task axi_case(fth_ras_axi_e kind, bit [1:0] resp);
    fth_batch_plan plan;
    fth_job job;
    fth_stream_beat_t beats[$];
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    string what;
    longint errored;
    int slot;
    what = $sformatf("%0s on %0s", (resp == RESP_SLVERR) ? "SLVERR" : "DECERR",
                     kind == AXI_DESC ? "descriptor read" : kind == AXI_TABLE ? "table read" :
                     kind == AXI_RECORD ? "record write" : kind == AXI_SUMMARY ?
                     "summary write" : "status write");
    read_counters(prior);
    drain_log(entries);
    arm_irq();

    plan = batch_of(4, AL_4, 40, 60);
    if (kind == AXI_DESC) plan.desc_resp = resp;
    if (kind == AXI_TABLE) plan.table_resp = resp;
    slot = int'(env.host.statuses_taken % env.host.ssr_entries());
    env.host.submit(plan, job);
    case (kind)
      AXI_RECORD: begin
        env.mem.add_error(job.batch.desc.result_addr + 40'(RECORD_BYTES * 3), RECORD_BYTES, 1'b0,
                          1'b1, resp, 1);
        job.batch.write_error = 1'b1;
      end
      AXI_SUMMARY: begin
        env.mem.add_error(job.batch.desc.result_addr + 40'(SUMMARY_OFFSET), 16, 1'b0, 1'b1, resp, 1);
        job.batch.write_error = 1'b1;
      end
      AXI_STATUS: begin
        env.mem.add_error(SSR_BASE + 40'(STATUS_BYTES * slot), STATUS_BYTES, 1'b0, 1'b1, resp, 1);
      end
      default: ;
    endcase
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);

    if (kind == AXI_STATUS) begin
      longint stop;
      stop = env.ctl.cycle + base.timeout_for(8);
      while (probe.error_after(job.submit_cycle) < 0 && env.ctl.cycle < stop)
        @(posedge env.ctl.clk);
      errored = probe.error_after(job.submit_cycle);
      take_lost_status(job, slot, errored);
    end
    env.wait_done(base.timeout_for(8), what);
    check(env.mem.error_hits() > 0, $sformatf("%0s: error response never given", what));
    env.mem.clear_errors();
    read_counters(later);
    drain_log(entries);
    errored = probe.error_after(job.submit_cycle);

    check(delta(prior, later, CNT_AXI_ERR) == 1, $sformatf("%0s: CNT_AXI_ERR moved by %0d", what,
                                                            delta(prior, later, CNT_AXI_ERR)));
    if (kind != AXI_STATUS) begin
      check(job.done && job.status[13:10] == JOB_AXI_ERROR, $sformatf("%0s: status %h", what,
                                                                      job.status));
      check(entries.size() == 1 && entries[0][3:0] == LOG_AXI &&
                entries[0][31:16] == 16'(job.batch.seq), $sformatf(
            "%0s: %0d log entries, first %h", what, entries.size(),
            (entries.size() != 0) ? entries[0] : '0));
      recovery(what, errored, job.status_cycle);
    end
    next_job(what);
  endtask

  // SLVERR on the last hypothesis's record while a deadline aborts the batch
  task deadline_case();
    fth_batch_plan plan;
    fth_job job;
    fth_stream_beat_t beats[$];
    int last;
    plan = batch_of(32, AL_2, 40, 60, 2500);
    env.host.submit(plan, job);
    last = job.batch.hyps.size() - 1;
    env.mem.add_error(job.batch.desc.result_addr + 40'(RECORD_BYTES * last), RECORD_BYTES, 1'b0,
                      1'b1, RESP_SLVERR, 1);
    job.batch.write_error = 1'b1;
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);
    env.wait_done(base.timeout_for(64), "deadline with SLVERR");
    check(env.mem.error_hits() == 1, "deadline with SLVERR: last record never failed");
    env.mem.clear_errors();
    check(job.done && job.status[13:10] == JOB_AXI_ERROR, $sformatf(
          "deadline with SLVERR: status %h", job.status));
    if (job.done) begin
      recovery("deadline with SLVERR", probe.error_after(job.submit_cycle), job.status_cycle);
      $display("tb_top: ras_axi_errors: deadline batch status after %0d cycles",
               job.status[95:64]);
    end
    next_job("deadline with SLVERR");
  endtask

  task t_axi_errors();
    env.begin_test();
    for (int kind = AXI_DESC; kind < AXI_KINDS; kind++) begin
      axi_case(fth_ras_axi_e'(kind), RESP_SLVERR);
      axi_case(fth_ras_axi_e'(kind), RESP_DECERR);
    end
    deadline_case();
  endtask

  // LONG BATCH
  // 64 hypotheses of the worst code (A = 140 at AL 8 and AL 16, N = 512). A
  // memory error or watchdog expiry on hypothesis 0 must post while the other
  // 63 decode, and a failed descriptor read of the next batch must post that
  // batch's status ahead of the long one.
  localparam int LONG_ATTEMPTS = 4;

  function fth_batch_plan long_batch();
    return base.worst_batch(MAX_HYPS, AL_8);
  endfunction

  // Engine 0 alone takes hypothesis 0, then every engine is enabled
  task spread_engines(fth_job job, output int frame);
    wait_frame(job.submit_cycle, 40000, frame);
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // Every hypothesis but the failed one gives the model's outcome, and the
  // batch writes records after the error has posted
  function void check_long(fth_job job, int failed, longint posted, string what);
    int same;
    int after;
    same  = 0;
    after = 0;
    foreach (job.batch.hyps[h]) begin
      if (h == failed) continue;
      if (job.batch.dec[h] != null && job.batch.observed[h] == job.batch.dec[h].code) same++;
      else
        check(1'b0, $sformatf("%0s: hyp %0d is %0s, model %0s", what, h,
                              job.batch.observed[h].name(), (job.batch.dec[h] != null) ?
                              job.batch.dec[h].describe() : "no decode"));
      if (posted >= 0 && record_cycle(job, h) > posted) after++;
    end
    $display("tb_top: ras_long_batch: %0s: %0d of %0d %0shypotheses equal the model, %0d records written after the error posted, batch status %0d cycles after it",
             what, same, job.batch.hyps.size() - ((failed >= 0) ? 1 : 0),
             (failed >= 0) ? "other " : "", after, job.status_cycle - posted);
    check(after > 0, $sformatf("%0s: no record of the long batch written after the error posted",
                               what));
  endfunction

  task long_mem_case();
    string what;
    bit landed;
    what   = "double error in the bit memory of hypothesis 0";
    landed = 1'b0;

    for (int attempt = 0; attempt < LONG_ATTEMPTS && !landed; attempt++) begin
      counters_t prior;
      counters_t later;
      log_entry_t entries[$];
      fth_batch_plan plan;
      fth_job job;
      fth_stream_beat_t beats[$];
      longint injected;
      longint posted;
      int victim;
      int frame;
      int failed[$];

      read_counters(prior);
      drain_log(entries);
      arm_irq();
      env.apb.write(REG_ENGINE_EN, 32'h1);
      plan = long_batch();
      env.host.submit(plan, job);
      job.batch.injected |= code_bit(HYP_MEM_ERROR);
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);
      fork
        inject(RAS_MEM_PE_BITS, 2, job, attempt, injected, victim);
        spread_engines(job, frame);
      join
      check(injected >= 0, $sformatf("%0s: no point to inject at", what));
      env.wait_done(base.timeout_for(MAX_HYPS), what);
      read_counters(later);
      drain_log(entries);
      if (!job.done || injected < 0) continue;

      foreach (job.batch.observed[h]) if (job.batch.observed[h] == HYP_MEM_ERROR) failed.push_back(h);
      landed = failed.size() != 0;
      $display("tb_top: ras_long_batch: %0s, attempt %0d: %0d flips in the frame of hypothesis %0d, %0d failed hypotheses, %0s",
               what, attempt, door.flips, victim % 64, failed.size(), job_code(job));
      door.flips = 0;
      if (!landed) begin
        check(delta(prior, later, CNT_ECC_UNCORR) == 0, $sformatf(
              "%0s: %0d uncorrectable errors counted and no hypothesis failed", what,
              delta(prior, later, CNT_ECC_UNCORR)));
        continue;
      end

      check(victim % 64 == 0 && failed.size() == 1 && failed[0] == 0, $sformatf(
            "%0s: hypotheses %p failed, flipped frame ran hypothesis %0d", what, failed,
            victim % 64));
      check(job.status[13:10] == JOB_HYP_ERRORS && job.status[30:24] == 1, $sformatf(
            "%0s: status %h", what, job.status));
      check_unc_counters(what, RAS_MEM_PE_BITS, prior, later);
      check(entries.size() == 1 && entries[0][3:0] == LOG_ECC && entries[0][5:4] == 0 &&
                entries[0][11:6] == 0 && entries[0][12] == 1'(victim / 64) &&
                entries[0][31:16] == 16'(job.batch.seq), $sformatf(
            "%0s: %0d log entries, first %h", what, entries.size(),
            (entries.size() != 0) ? entries[0] : '0));
      check(probe.irq_after(injected) >= 0, $sformatf("%0s: no interrupt", what));
      posted = posted_after(job, failed, injected);
      recovery(what, injected, posted);
      check_long(job, 0, posted, what);
    end
    check(landed, $sformatf("%0s: no attempt in %0d showed the error", what, LONG_ATTEMPTS));
    next_job(what);
  endtask

  // Engine 0 starves from the start, so hypothesis 0 and whatever its other
  // frame takes hang until the watchdog of hypothesis 0 restarts the engine.
  task long_watchdog_case();
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_batch_plan plan;
    fth_job job;
    fth_stream_beat_t beats[$];
    longint expiry;
    longint posted;
    int limit;
    int frame;
    int victim;
    int requeues;
    bit other_busy;
    int failed[$];
    string what;
    what = "watchdog expiry on hypothesis 0";

    read_counters(prior);
    drain_log(entries);
    arm_irq();
    requeues = probe.requeues[0];
    env.apb.write(REG_ENGINE_EN, 32'h1);
    door.hold_prog(0);
    plan = long_batch();
    env.host.submit(plan, job);
    job.batch.injected |= code_bit(HYP_ENGINE_ERROR);
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);
    spread_engines(job, frame);
    check(frame >= 0, $sformatf("%0s: hypothesis 0 never dispatched", what));
    if (frame < 0) frame = 0;

    victim = probe.running[0][frame];
    limit  = watchdog_limit(DCI_A_MAX, AL_8);
    expiry = probe.rise_cycle[0][frame] + limit;
    while (env.ctl.cycle < expiry - 1) @(posedge env.ctl.clk);
    other_busy = probe.busy[0][1-frame];
    wait_cycles(4);
    door.free_prog(0);
    env.wait_done(base.timeout_for(MAX_HYPS), what);
    read_counters(later);
    drain_log(entries);
    if (!job.done) return;

    foreach (job.batch.observed[h])
      if (job.batch.observed[h] == HYP_ENGINE_ERROR) failed.push_back(h);
    $display("tb_top: ras_long_batch: %0s: frame %0d of engine 0 ran hypothesis %0d, limit %0d cycles, other frame %0s, %0d failed hypotheses, %0s",
             what, frame, victim % 64, limit, other_busy ? "busy" : "idle", failed.size(),
             job_code(job));
    check(victim % 64 == 0 && failed.size() == 1 && failed[0] == 0, $sformatf(
          "%0s: hypotheses %p failed, starved frame ran hypothesis %0d", what, failed,
          victim % 64));
    check(job.status[13:10] == JOB_HYP_ERRORS && job.status[30:24] == 1, $sformatf(
          "%0s: status %h", what, job.status));
    check(probe.requeues[0] - requeues == int'(other_busy), $sformatf(
          "%0s: %0d requeued results, other frame %0s", what, probe.requeues[0] - requeues,
          other_busy ? "busy" : "idle"));
    check(delta(prior, later, CNT_WDOG) == 1 && delta(prior, later, CNT_RESTART) == 1, $sformatf(
          "%0s: CNT_WDOG moved by %0d, CNT_RESTART by %0d", what, delta(prior, later, CNT_WDOG),
          delta(prior, later, CNT_RESTART)));
    check(entries.size() == 1 && entries[0][3:0] == LOG_WDOG && entries[0][5:4] == 0 &&
              entries[0][11:6] == 0 && entries[0][12] == 1'(victim / 64) &&
              entries[0][31:16] == 16'(job.batch.seq), $sformatf(
          "%0s: %0d log entries, first %h", what, entries.size(),
          (entries.size() != 0) ? entries[0] : '0));
    check(record_cycle(job, 0) >= expiry, $sformatf("%0s: record %0d cycles before the limit",
                                                    what, expiry - record_cycle(job, 0)));
    check(probe.irq_after(expiry) >= 0, $sformatf("%0s: no interrupt", what));
    failed.delete();
    failed.push_back(0);
    posted = posted_after(job, failed, expiry);
    recovery(what, expiry, posted);
    check_long(job, 0, posted, what);
    next_job(what);
  endtask

  // The next batch is rung once the long one has written a record, and its
  // descriptor read returns SLVERR
  task long_axi_case();
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    fth_batch_plan plan;
    fth_job job;
    fth_job next;
    longint stop;
    longint errored;
    bit running;
    string what;
    what = "SLVERR on the next batch's descriptor read";

    read_counters(prior);
    drain_log(entries);
    arm_irq();
    env.submit(long_batch(), job);
    stop = env.ctl.cycle + base.timeout_for(MAX_HYPS);
    while (job.first_record_cycle < 0 && !job.done && env.ctl.cycle < stop) @(posedge env.ctl.clk);

    plan = batch_of(4, AL_4, 40, 60);
    plan.desc_resp = RESP_SLVERR;
    env.submit(plan, next);
    while (!next.done && env.ctl.cycle < stop) @(posedge env.ctl.clk);
    running = !job.done;
    check(env.mem.error_hits() > 0, $sformatf("%0s: error response never given", what));
    env.mem.clear_errors();
    errored = probe.error_after(next.submit_cycle);
    check(next.done && next.status[13:10] == JOB_AXI_ERROR, $sformatf(
          "%0s: failed batch %0s", what, job_code(next)));
    check(running, $sformatf("%0s: long batch ended before the failed batch's status", what));
    if (next.done) recovery(what, errored, next.status_cycle);

    // The batch after the failed one runs beside the long one
    next_job(what);
    read_counters(later);
    drain_log(entries);
    check(job.done && job.status[13:10] == JOB_OK, $sformatf("%0s: long batch %0s", what,
                                                             job_code(job)));
    if (job.done) begin
      base.check_sent(job);
      check_long(job, -1, next.status_cycle, what);
    end
    check(delta(prior, later, CNT_AXI_ERR) == 1, $sformatf("%0s: CNT_AXI_ERR moved by %0d", what,
                                                            delta(prior, later, CNT_AXI_ERR)));
    check(entries.size() == 1 && entries[0][3:0] == LOG_AXI &&
              entries[0][31:16] == 16'(next.batch.seq), $sformatf(
          "%0s: %0d log entries, first %h", what, entries.size(),
          (entries.size() != 0) ? entries[0] : '0));
  endtask

  task t_long_batch();
    env.begin_test();
    long_mem_case();
    long_watchdog_case();
    long_axi_case();
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // QUARANTINE
  task engine_state(output bit [31:0] value);
    env.read_reg(REG_ENGINE_STATE, value);
  endtask

  // Single hypotheses until engine e takes one, each checked by the scoreboard
  task hyp_on_engine(int e, bit starve, output bit taken);
    taken = 1'b0;
    for (int attempt = 0; attempt < 12 && !taken; attempt++) begin
      fth_job job;
      fth_stream_beat_t beats[$];
      fth_batch_plan plan;
      int prior;
      prior = probe.dispatches[e];
      if (starve) door.hold_prog(e);
      plan = single(AL_1, 20);
      env.host.submit(plan, job);
      if (starve) job.batch.injected |= code_bit(HYP_ENGINE_ERROR);
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);
      env.wait_done(base.timeout_for(2), "quarantine single");
      if (starve) door.free_prog(e);
      taken = probe.dispatches[e] > prior;
    end
  endtask

  task t_quarantine();
    fth_job job;
    fth_stream_beat_t beats[$];
    fth_batch_plan plan;
    bit [31:0] state;
    bit [3:0] quarantined;
    int survivor;
    int dispatched[MAX_ENGINES];
    longint stop;
    bit taken;
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    env.begin_test();
    read_counters(prior);

    // Every engine starves until three are quarantined
    env.apb.write(REG_RESTART_CFG, 32'h00FF_0001);
    for (int e = 0; e < MAX_ENGINES; e++) door.hold_prog(e);
    plan = batch_of(12, AL_1, 20, 24);
    env.host.submit(plan, job);
    job.batch.injected |= code_bit(HYP_ENGINE_ERROR);
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);
    stop = env.ctl.cycle + 60000;
    quarantined = '0;
    while ($countones(quarantined) < 3 && env.ctl.cycle < stop) begin
      wait_cycles(64);
      engine_state(state);
      quarantined = state[11:8];
    end
    for (int e = 0; e < MAX_ENGINES; e++) door.free_prog(e);
    check($countones(quarantined) == 3, $sformatf("quarantine: ENGINE_STATE %h", state));
    env.wait_done(base.timeout_for(24), "quarantine starved batch");
    engine_state(state);
    check(state[11:8] == quarantined, $sformatf("quarantine: ENGINE_STATE %h after release", state));
    survivor = 0;
    for (int e = 0; e < MAX_ENGINES; e++) if (!quarantined[e]) survivor = e;
    $display("tb_top: ras_quarantine: quarantined %b, engine %0d kept", quarantined, survivor);

    // Search keeps running on the last engine
    foreach (dispatched[e]) dispatched[e] = probe.dispatches[e];
    env.submit(batch_of(8, AL_2, 40, 60), job);
    env.wait_done(base.timeout_for(16), "quarantine last engine");
    check(job.done && job.status[13:10] == JOB_OK, "quarantine: batch on the last engine not OK");
    if (job.done) base.check_sent(job);
    for (int e = 0; e < MAX_ENGINES; e++) begin
      check((probe.dispatches[e] > dispatched[e]) == (e == survivor), $sformatf(
            "quarantine: engine %0d took %0d dispatches", e, probe.dispatches[e] - dispatched[e]));
    end

    // ENGINE_EN cleared and set brings an engine back
    for (int e = 0; e < MAX_ENGINES; e++) begin
      if (!quarantined[e]) continue;
      env.apb.write(REG_ENGINE_EN, 32'hF & ~(32'h1 << e));
      env.apb.write(REG_ENGINE_EN, 32'hF);
    end
    engine_state(state);
    check(state[11:8] == 4'h0, $sformatf("quarantine: ENGINE_STATE %h after re-enable", state));
    foreach (dispatched[e]) dispatched[e] = probe.dispatches[e];
    env.submit(batch_of(16, AL_1, 20, 24), job);
    env.wait_done(base.timeout_for(32), "quarantine re-enabled");
    check(job.done && job.status[13:10] == JOB_OK, "quarantine: batch after re-enable not OK");
    for (int e = 0; e < MAX_ENGINES; e++) begin
      check(probe.dispatches[e] > dispatched[e], $sformatf(
            "quarantine: engine %0d idle after re-enable", e));
    end

    // GOOD_CLEAR of 2: fail, two good decodes, fail (kept), fail (quarantined)
    env.apb.write(REG_RESTART_CFG, 32'h0002_0001);
    hyp_on_engine(0, 1'b1, taken);
    check(taken, "quarantine: engine 0 never took a hypothesis");
    for (int good = 0; good < 2; good++) begin
      hyp_on_engine(0, 1'b0, taken);
      check(taken, "quarantine: engine 0 never took a hypothesis");
    end
    hyp_on_engine(0, 1'b1, taken);
    engine_state(state);
    check(!state[8], $sformatf("quarantine: engine 0 quarantined after GOOD_CLEAR (%h)", state));
    hyp_on_engine(0, 1'b1, taken);
    engine_state(state);
    check(state[8], $sformatf("quarantine: engine 0 kept after two restarts in a row (%h)", state));
    env.apb.write(REG_ENGINE_EN, 32'hE);
    env.apb.write(REG_ENGINE_EN, 32'hF);

    read_counters(later);
    drain_log(entries);
    check(delta(prior, later, CNT_WDOG) == delta(prior, later, CNT_RESTART) &&
              delta(prior, later, CNT_RESTART) >= 9, $sformatf(
          "quarantine: CNT_WDOG moved by %0d, CNT_RESTART by %0d", delta(prior, later, CNT_WDOG),
          delta(prior, later, CNT_RESTART)));
    env.apb.write(REG_RESTART_CFG, 32'h0010_0004);
    next_job("quarantine");
  endtask

  // ENGINE_EN CLEARED MID-BATCH
  // Two engines that show busy are disabled while the batch still has
  // hypotheses to dispatch. ENGINE_STATE is polled until the batch ends, so
  // a dispatch to a disabled engine shows as its busy bit rising again. With
  // wdog set, engine 0 has its program stream held from the start, and its
  // expiry comes after its enable bit is cleared.
  task engine_off_case(bit wdog);
    fth_job job;
    fth_batch_plan plan;
    counters_t prior;
    counters_t later;
    log_entry_t entries[$];
    bit [31:0] state;
    bit [3:0] victims;
    bit [3:0] seen;
    bit [3:0] still_busy;
    longint fell[MAX_ENGINES];
    longint rose[MAX_ENGINES];
    longint stop;
    longint cleared;
    int after_fall;
    int engine_errors;
    string what;
    what = wdog ? "engine_off with a watchdog expiry" : "engine_off";
    env.apb.write(REG_ENGINE_EN, 32'hF);
    read_counters(prior);
    drain_log(entries);
    if (wdog) door.hold_prog(0);

    plan = batch_of(16, AL_4, next_fresh_a(), 40);
    env.submit(plan, job);
    if (wdog) job.batch.injected |= code_bit(HYP_ENGINE_ERROR);

    // Two busy engines, engine 0 among them for the watchdog case
    env.apb.idle_percent = 0;
    victims = '0;
    stop = env.ctl.cycle + 40000;
    while ($countones(victims) < 2 && !job.done && env.ctl.cycle < stop) begin
      engine_state(state);
      if ($countones(state[3:0]) >= 2 && job.beat_writes.num() != 0 && (!wdog || state[0])) begin
        int picks[$];
        for (int e = 0; e < MAX_ENGINES; e++) if (state[e] && !(wdog && e == 0)) picks.push_back(e);
        door.rng.shuffle(picks);
        if (wdog) victims[0] = 1'b1;
        foreach (picks[i]) if ($countones(victims) < 2) victims[picks[i]] = 1'b1;
      end
    end
    check($countones(victims) == 2, $sformatf("%0s: two busy engines never seen", what));
    env.apb.write(REG_ENGINE_EN, 32'hF & ~32'(victims));
    cleared = env.ctl.cycle;
    engine_state(state);
    still_busy = state[3:0] & victims;

    // Busy bits of the disabled engines fall and stay low
    foreach (fell[e]) begin
      fell[e] = -1;
      rose[e] = -1;
    end
    after_fall = 0;
    while (!job.done && env.ctl.cycle < cleared + base.timeout_for(32)) begin
      longint at;
      at = env.ctl.cycle;
      engine_state(state);
      for (int e = 0; e < MAX_ENGINES; e++) begin
        if (!victims[e]) continue;
        if (!state[e] && fell[e] < 0) fell[e] = at;
        if (state[e] && fell[e] >= 0 && rose[e] < 0) rose[e] = at;
      end
      if (wdog && fell[0] >= 0) door.free_prog(0);
    end
    if (wdog) door.free_prog(0);
    env.apb.idle_percent = 30;
    env.wait_done(base.timeout_for(32), what);
    read_counters(later);
    drain_log(entries);
    foreach (job.record_cycle[h]) begin
      bit late;
      late = 1'b1;
      for (int e = 0; e < MAX_ENGINES; e++)
        if (victims[e] && (fell[e] < 0 || job.record_cycle[h] <= fell[e])) late = 1'b0;
      if (late) after_fall++;
    end
    engine_errors = 0;
    foreach (job.batch.observed[h]) if (job.batch.observed[h] == HYP_ENGINE_ERROR) engine_errors++;
    $display("tb_top: ras_engine_off: %0s: engines %b cleared, %b still busy after the write, %0d of %0d records after both fell",
             what, victims, still_busy, after_fall, job.batch.hyps.size());

    for (int e = 0; e < MAX_ENGINES; e++) begin
      if (!victims[e]) continue;
      check(fell[e] >= 0, $sformatf("%0s: engine %0d still busy at the end of the batch", what, e));
      check(rose[e] < 0, $sformatf("%0s: engine %0d busy again %0d cycles after the write", what,
                                   e, rose[e] - cleared));
    end
    check(after_fall > 0, $sformatf("%0s: no record written after the disabled engines fell idle",
                                    what));
    foreach (job.batch.observed[h]) begin
      check(job.batch.observed[h] != HYP_ABORTED, $sformatf("%0s: hypothesis %0d aborted", what, h));
    end
    if (wdog) begin
      check(job.done && job.status[13:10] == JOB_HYP_ERRORS && engine_errors == 1, $sformatf(
            "%0s: %0s with %0d engine errors", what, job_code(job), engine_errors));
      check(delta(prior, later, CNT_WDOG) == 1 && delta(prior, later, CNT_RESTART) == 1, $sformatf(
            "%0s: CNT_WDOG moved by %0d, CNT_RESTART by %0d", what, delta(prior, later, CNT_WDOG),
            delta(prior, later, CNT_RESTART)));
      check(entries.size() == 1 && entries[0][3:0] == LOG_WDOG && entries[0][5:4] == 0 &&
                entries[0][31:16] == 16'(job.batch.seq), $sformatf(
            "%0s: %0d log entries, first %h", what, entries.size(),
            (entries.size() != 0) ? entries[0] : '0));
      engine_state(state);
      check(state[8] == 1'b0, $sformatf("%0s: ENGINE_STATE %h, engine 0 quarantined", what, state));
    end else begin
      check(job.done && job.status[13:10] == JOB_OK && engine_errors == 0, $sformatf(
            "%0s: %0s with %0d engine errors", what, job_code(job), engine_errors));
      check(delta(prior, later, CNT_WDOG) == 0 && delta(prior, later, CNT_RESTART) == 0 &&
                entries.size() == 0, $sformatf(
            "%0s: CNT_WDOG moved by %0d, CNT_RESTART by %0d, %0d log entries", what,
            delta(prior, later, CNT_WDOG), delta(prior, later, CNT_RESTART), entries.size()));
    end
    if (job.done) base.check_sent(job);

    // Re-enabled engines take work in the next batch
    env.apb.write(REG_ENGINE_EN, 32'hF);
    env.submit(batch_of(16, AL_4, next_fresh_a(), 40), job);
    env.apb.idle_percent = 0;
    seen = '0;
    stop = env.ctl.cycle + base.timeout_for(32);
    while (!job.done && env.ctl.cycle < stop) begin
      engine_state(state);
      seen |= state[3:0];
    end
    env.apb.idle_percent = 30;
    env.wait_done(base.timeout_for(32), {what, " re-enabled"});
    check((seen & victims) == victims, $sformatf("%0s: engines %b never busy after re-enable",
                                                 what, victims & ~seen));
    check(job.done && job.status[13:10] == JOB_OK, $sformatf("%0s: batch after re-enable %0s",
                                                             what, job_code(job)));
    if (job.done) base.check_sent(job);
  endtask

  task t_engine_off();
    env.begin_test();
    engine_off_case(1'b0);
    engine_off_case(1'b1);
  endtask

  // WATCHDOG EXPIRY AGAINST THE TAKEN RESULT
  // WDOG_BASE with a WDOG_SCALE of 0 is stepped one cycle at a time across
  // the decode time of A = 140 at AL 16, so that at one value the expiry
  // falls in the cycle in which the search unit takes the result. Each frame
  // must then fail whole or stand whole.
  localparam bit [11:0] REG_WDOG_CFG = 12'h020;
  localparam bit [31:0] WDOG_CFG_RESET = 32'h0004_0100;
  localparam bit [31:0] RESTART_CFG_RESET = 32'h0010_0004;
  localparam int SWEEP_FIRST = 866;
  localparam int SWEEP_LAST = 884;
  localparam real SWEEP_SIGMA = 0.25;  // 9 dB Es/N0 on BPSK

  // Frames of one sweep that failed, stood or broke the rule
  typedef struct {
    int failed;
    int stood;
    int broken;
    string broken_values;
  } sweep_tally_t;

  function fth_batch_plan sweep_plan(int cands);
    fth_srch_desc  desc;
    fth_batch_plan plan;
    desc = new();
    desc.rnti_valid = 8'b1;
    desc.rnti[0] = '0;
    desc.size_valid = 4'b0001;
    desc.a[0] = 8'(DCI_A_MAX);
    desc.rnti_mask[0] = 8'b1;
    for (int c = 0; c < cands; c++) desc.add_candidate(AL_16, 16 * c, 4'b0001);
    plan = new(desc);
    plan.sigma = SWEEP_SIGMA;
    plan.tx = new[cands];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, 0, 0);
    env.traffic.in_order(plan);
    return plan;
  endfunction

  // The model must detect what was sent, or the sweep proves nothing
  function bit model_detects(fth_job job, int h);
    fth_dec_result dec;
    fth_tx tx;
    dec = job.batch.dec[h];
    tx  = job.plan.tx[job.batch.hyps[h].cand];
    if (dec == null || dec.code != HYP_DETECTED || dec.rnti_idx != tx.rnti) return 1'b0;
    foreach (tx.payload[j]) if (dec.payload[j] != tx.payload[j]) return 1'b0;
    return 1'b1;
  endfunction

  task watchdog_counts(output int wdog, output int restarts);
    bit [31:0] value;
    env.read_reg(REG_CNT_BASE + 12'(4 * CNT_WDOG), value);
    wdog = int'(value);
    env.read_reg(REG_CNT_BASE + 12'(4 * CNT_RESTART), value);
    restarts = int'(value);
  endtask

  task sweep_batch(string form, int cands, bit [3:0] enabled, bit quarantine, int wdog_base,
                   inout sweep_tally_t tally);
    fth_job job;
    fth_batch_plan plan;
    fth_stream_beat_t beats[$];
    log_entry_t entries[$];
    bit [31:0] state;
    bit [3:0] logged;
    int wdog_before;
    int restarts_before;
    int wdog;
    int restarts;
    int failed;
    int wdog_entries;
    int errors;
    string what;
    string outcomes;
    what = $sformatf("wdog_result: %0s, %0s, WDOG_BASE %0d", form, hyp_count(cands), wdog_base);
    errors = base.test_failures + env.sb.failures;

    watchdog_counts(wdog_before, restarts_before);
    env.apb.write(REG_WDOG_CFG, 32'(wdog_base));
    plan = sweep_plan(cands);
    env.host.submit(plan, job);
    job.batch.injected |= code_bit(HYP_ENGINE_ERROR);
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);
    env.wait_done(base.timeout_for(cands), what);
    watchdog_counts(wdog, restarts);
    wdog -= wdog_before;
    restarts -= restarts_before;
    drain_log(entries);
    engine_state(state);
    if (!job.done) begin
      tally.broken++;
      return;
    end

    // Records
    failed = 0;
    outcomes = "";
    foreach (job.batch.observed[h]) begin
      outcomes = {outcomes, (h == 0) ? "" : " ", job.batch.observed[h].name()};
      check(model_detects(job, h), $sformatf("%0s: model misses the DCI of hyp %0d", what, h));
      if (job.batch.observed[h] == HYP_ENGINE_ERROR) failed++;
    end

    // One watchdog entry for each failed frame, none for a result that stands
    logged = '0;
    wdog_entries = 0;
    foreach (entries[i]) begin
      int hyp;
      hyp = int'(entries[i][11:6]);
      if (entries[i][3:0] == LOG_WDOG) wdog_entries++;
      check(entries[i][3:0] == LOG_WDOG && entries[i][31:16] == 16'(job.batch.seq) &&
                hyp < cands && enabled[entries[i][5:4]], $sformatf(
            "%0s: log entry %h", what, entries[i][31:0]));
      if (hyp < cands) begin
        check(job.batch.observed[hyp] == HYP_ENGINE_ERROR, $sformatf(
              "%0s: watchdog entry for hyp %0d, whose record is %0s", what, hyp,
              job.batch.observed[hyp].name()));
      end
      for (int j = 0; j < i; j++) begin
        check(entries[j][11:6] != entries[i][11:6], $sformatf(
              "%0s: two log entries for hyp %0d", what, hyp));
      end
      logged[entries[i][5:4]] = 1'b1;
    end
    check(wdog_entries == failed, $sformatf(
          "%0s: %0d HYP_ENGINE_ERROR records, %0d watchdog entries", what, failed, wdog_entries));

    // Counters and engine state
    check(wdog == failed && restarts == failed, $sformatf(
          "%0s: %0d frames failed, CNT_WDOG moved by %0d, CNT_RESTART by %0d", what, failed, wdog,
          restarts));
    check(state[3:0] == 4'h0, $sformatf("%0s: ENGINE_STATE %h after the batch", what, state));
    if (quarantine) begin
      check((state[11:8] & ~logged) == 4'h0, $sformatf(
            "%0s: engines %b quarantined with no watchdog entry", what, state[11:8] & ~logged));
      check($countones(state[11:8]) == int'(logged != 0), $sformatf(
            "%0s: engines %b quarantined, watchdog entries for engines %b", what, state[11:8],
            logged));
    end else begin
      check(state[11:8] == 4'h0, $sformatf("%0s: engines %b quarantined", what, state[11:8]));
    end

    errors = base.test_failures + env.sb.failures - errors;
    $display("tb_top: ras_wdog_result: %0s, %0s, WDOG_BASE %0d: %0s, %0d watchdog entries (engines %b), CNT_WDOG +%0d, CNT_RESTART +%0d, quarantined %b, status after %0d cycles%0s",
             form, hyp_count(cands), wdog_base, outcomes, wdog_entries, logged, wdog, restarts,
             state[11:8], job.status_cycle - job.submit_cycle,
             (errors != 0) ? ", breaks the rule" : string'(""));
    if (errors != 0) begin
      tally.broken++;
      tally.broken_values = {tally.broken_values, $sformatf(" %0d", wdog_base)};
    end
    tally.failed += failed;
    tally.stood += cands - failed;

    // Clearing and setting ENGINE_EN clears the restart counts, so no value carries over
    if (quarantine && (restarts != 0 || state[11:8] != 0)) begin
      env.apb.write(REG_ENGINE_EN, 32'h0);
      env.apb.write(REG_ENGINE_EN, 32'(enabled));
    end
  endtask

  function string hyp_count(int cands);
    return (cands == 1) ? "one hypothesis" : $sformatf("%0d hypotheses", cands);
  endfunction

  task wdog_sweep(string form, bit [3:0] enabled, bit quarantine, int cands);
    sweep_tally_t tally;
    longint start;
    start = env.ctl.cycle;
    tally.failed = 0;
    tally.stood = 0;
    tally.broken = 0;
    tally.broken_values = "";
    env.apb.write(REG_ENGINE_EN, 32'(enabled));
    for (int value = SWEEP_FIRST; value <= SWEEP_LAST; value++) begin
      sweep_batch(form, cands, enabled, quarantine, value, tally);
    end
    $display("tb_top: ras_wdog_result: %0s, %0s: %0d frames failed, %0d stood, %0d values broke the rule%0s, %0d cycles",
             form, hyp_count(cands), tally.failed, tally.stood, tally.broken,
             (tally.broken != 0) ? {" (WDOG_BASE", tally.broken_values, ")"} : string'(""),
             env.ctl.cycle - start);
    env.apb.write(REG_WDOG_CFG, WDOG_CFG_RESET);
    next_job({"wdog_result: ", form});
  endtask

  task t_wdog_result();
    bit [31:0] value;
    longint stop;
    env.begin_test();
    stop = env.ctl.cycle + 2 * SCRUB_CYCLES;
    do env.read_reg(REG_STATUS, value); while (value[0] && env.ctl.cycle < stop);
    check(!value[0], "wdog_result: scrub never ended");

    // Quiet ports and a short poll keep each batch close to its decode time
    env.llr.stall_percent = 0;
    env.apb.idle_percent = 0;
    env.host.poll_interval = 4;
    env.mem.ar_ready_percent = 100;
    env.mem.r_valid_percent = 100;
    env.mem.aw_ready_percent = 100;
    env.mem.w_ready_percent = 100;
    env.mem.b_valid_percent = 100;
    env.mem.read_latency_max = 8;
    env.mem.write_latency_max = 8;

    env.apb.write(REG_RESTART_CFG, 32'h0010_00C8);
    for (int cands = 1; cands <= 2; cands++) wdog_sweep("four engines", 4'hF, 1'b0, cands);
    for (int cands = 1; cands <= 2; cands++) wdog_sweep("engine 0 alone", 4'h1, 1'b0, cands);

    // RESTART_LIMIT 0 quarantines an engine at its first restart while the other is in service
    env.apb.write(REG_RESTART_CFG, 32'h0001_0000);
    for (int cands = 1; cands <= 2; cands++) begin
      wdog_sweep("two engines at RESTART_LIMIT 0", 4'h3, 1'b1, cands);
    end
    env.apb.write(REG_RESTART_CFG, RESTART_CFG_RESET);
    env.apb.write(REG_ENGINE_EN, 32'hF);

    env.llr.stall_percent = 20;
    env.apb.idle_percent = 30;
    env.host.poll_interval = 16;
    env.mem.ar_ready_percent = 60;
    env.mem.r_valid_percent = 80;
    env.mem.aw_ready_percent = 60;
    env.mem.w_ready_percent = 70;
    env.mem.b_valid_percent = 80;
    env.mem.read_latency_max = 40;
    env.mem.write_latency_max = 20;
  endtask

  // CRC ENTRY BUFFERS
  localparam int CRC_ENTRY_BITS = DCI_CRC_LEN + 2;  // value, check flag and parity
  localparam int CRC_ENTRY_DEPTH = 36;

  // A noiseless hypothesis of the sent size never stops early, so every
  // entry queued for it is read by a leaf update.
  function bit sent_hyp(fth_job job, int h);
    fth_srch_hyp hyp;
    fth_tx tx;
    if (h >= job.batch.hyps.size()) return 1'b0;
    hyp = job.batch.hyps[h];
    tx  = job.plan.tx[hyp.cand];
    return tx != null && job.plan.sigma == 0.0 && tx.size == hyp.size;
  endfunction

  // Flips one bit of an unread entry of a frame that runs a sent hypothesis
  // of the job, and one bit of a free slot of every other started frame.
  // Flips are made on the falling edge, clear of the buffer's own updates.
  // A batch slot of -1 stands for any slot.
  task crc_inject(fth_job job, int slot, output longint cycle, output int engine,
                  output int frame, output int victim, output int spare_flips);
    longint stop;
    int choices[$];
    cycle = -1;
    engine = -1;
    frame = -1;
    victim = -1;
    spare_flips = 0;
    stop = env.ctl.cycle + 40000;
    wait_cycles(door.rng.range(0, 1500));
    while (victim < 0 && !job.done && env.ctl.cycle < stop) begin
      @(negedge env.ctl.clk);
      choices = {};
      for (int e = 0; e < MAX_ENGINES; e++) begin
        for (int f = 0; f < NUM_FRAMES; f++) begin
          bit started;
          int count;
          int take;
          if (!probe.busy[e][f] || probe.running[e][f] < 0) continue;
          door.crc_buffer(e, f, started, count, take);
          if (slot >= 0 && probe.running[e][f] / 64 != slot) continue;
          if (started && count > take && sent_hyp(job, probe.running[e][f] % 64))
            choices.push_back(NUM_FRAMES * e + f);
        end
      end
      if (choices.size() == 0 || !door.rng.chance(5)) continue;

      // Victim entry
      begin
        bit started;
        int count;
        int take;
        int pick;
        pick   = choices[door.rng.range(0, choices.size() - 1)];
        engine = pick / NUM_FRAMES;
        frame  = pick % NUM_FRAMES;
        door.crc_buffer(engine, frame, started, count, take);
        door.crc_entry(engine, frame, door.rng.range(take, count - 1),
                       door.rng.range(0, CRC_ENTRY_BITS - 1));
        victim = probe.running[engine][frame];
        cycle  = env.ctl.cycle;
      end

      // Free slots, which must do no harm
      for (int e = 0; e < MAX_ENGINES; e++) begin
        for (int f = 0; f < NUM_FRAMES; f++) begin
          bit started;
          int count;
          int take;
          if ((e == engine && f == frame) || !probe.busy[e][f]) continue;
          door.crc_buffer(e, f, started, count, take);
          if (!started || count >= CRC_ENTRY_DEPTH) continue;
          door.crc_entry(e, f, door.rng.range(count, CRC_ENTRY_DEPTH - 1),
                         door.rng.range(0, CRC_ENTRY_BITS - 1));
          spare_flips++;
        end
      end
    end
  endtask

  // Batch slot of the first frame that rises after the cycle, -1 on time-out
  task first_slot(longint later, output int slot);
    longint stop;
    stop = env.ctl.cycle + 40000;
    slot = -1;
    while (slot < 0 && env.ctl.cycle < stop) begin
      @(posedge env.ctl.clk);
      foreach (probe.busy[e, f]) begin
        if (slot < 0 && probe.busy[e][f] && probe.rise_cycle[e][f] > later)
          slot = probe.running[e][f] / 64;
      end
    end
  endtask

  // With behind set, the victim batch waits behind a longer one, which holds
  // the other batch slot and must finish clean.
  task crc_case(bit [3:0] engines, bit behind);
    bit landed;
    string what;
    what = $sformatf("CRC entry, engines %b", engines);
    if (behind) what = {what, ", second batch"};
    env.apb.write(REG_ENGINE_EN, 32'(engines));
    landed = 1'b0;

    for (int attempt = 0; attempt < 4 && !landed; attempt++) begin
      counters_t prior;
      counters_t later;
      log_entry_t entries[$];
      fth_job job;
      fth_job filler;
      fth_stream_beat_t beats[$];
      fth_batch_plan plan;
      int pulses[MAX_ENGINES][PE_ERR_KINDS];
      int slot;
      int requeues;
      longint injected;
      int engine;
      int frame;
      int victim;
      int spare_flips;
      int failed[$];
      int al_code;
      bit companion;

      read_counters(prior);
      drain_log(entries);
      arm_irq();
      pulses = probe.uncorr_pulses;
      requeues = 0;
      foreach (probe.requeues[e]) requeues += probe.requeues[e];

      filler = null;
      if (behind) begin
        plan = batch_of(12, AL_8, 40, 60);
        env.host.submit(plan, filler);
        env.traffic.stream(plan, filler.batch.seq, beats);
      end
      al_code = door.rng.range(AL_2, AL_16);
      plan = batch_of(door.rng.range(4, 8), al_code, next_fresh_a(), 40);
      env.host.submit(plan, job);
      job.batch.injected |= code_bit(HYP_MEM_ERROR);
      env.traffic.stream(plan, job.batch.seq, beats);
      env.llr.push(beats);

      // Two batch slots, so the victim's is the one that the longer batch left
      slot = -1;
      if (behind) begin
        first_slot(filler.submit_cycle, slot);
        check(slot >= 0, $sformatf("%0s: longer batch never dispatched", what));
        if (slot >= 0) slot = 1 - slot;
      end
      crc_inject(job, slot, injected, engine, frame, victim, spare_flips);
      companion = victim >= 0 && probe.busy[engine][1-frame];
      env.wait_done(base.timeout_for(48), what);
      if (filler != null) begin
        check(filler.done && filler.status[13:10] == JOB_OK, $sformatf(
              "%0s: longer batch not OK (%0s)", what, job_code(filler)));
        if (filler.done) base.check_sent(filler);
      end
      read_counters(later);
      drain_log(entries);
      door.flips = 0;
      if (!job.done) break;
      if (victim < 0) begin
        $display("tb_top: ras_crc_flips: %0s, attempt %0d: no frame with unread entries",
                 what, attempt);
        check(delta(prior, later, CNT_ECC_UNCORR) == 0 && entries.size() == 0, $sformatf(
              "%0s: %0d uncorrectable errors and %0d log entries with no flip", what,
              delta(prior, later, CNT_ECC_UNCORR), entries.size()));
        continue;
      end
      landed = 1'b1;

      foreach (job.batch.observed[h]) if (job.batch.observed[h] == HYP_MEM_ERROR) failed.push_back(h);
      $display(
          "tb_top: ras_crc_flips: %0s, AL code %0d: slot %0d hypothesis %0d of %0d in frame %0d of engine %0d, other frame %0s, %0d free slots flipped, %0d hypotheses failed, %0s",
          what, al_code, victim / 64, victim % 64, job.batch.hyps.size(), frame, engine,
          companion ? "busy" : "idle", spare_flips, failed.size(), job_code(job));

      // Only the victim fails
      check(failed.size() == 1 && failed[0] == victim % 64, $sformatf(
            "%0s: hypotheses %p failed, flipped frame ran hypothesis %0d", what, failed,
            victim % 64));
      check(job.status[13:10] == JOB_HYP_ERRORS && job.status[30:24] == 1, $sformatf(
            "%0s: status %h", what, job.status));
      base.check_sent(job);

      // Counters and error pulses
      check(delta(prior, later, CNT_ECC_UNCORR) == 1 && delta(prior, later, CNT_UNC_CRC) == 1,
            $sformatf("%0s: CNT_ECC_UNCORR moved by %0d, CNT_UNC_CRC by %0d", what,
                      delta(prior, later, CNT_ECC_UNCORR), delta(prior, later, CNT_UNC_CRC)));
      for (int i = CNT_UNC_LLR; i <= CNT_UNC_LOG; i++) begin
        if (i == CNT_UNC_CRC) continue;
        check(delta(prior, later, i) == 0, $sformatf("%0s: counter at %h moved by %0d", what,
                                                     REG_CNT_BASE + 12'(4 * i),
                                                     delta(prior, later, i)));
      end
      check(delta(prior, later, CNT_ECC_CORR) == 0 && delta(prior, later, CNT_WDOG) == 0 &&
                delta(prior, later, CNT_RESTART) == 0, $sformatf(
            "%0s: CNT_ECC_CORR moved by %0d, CNT_WDOG by %0d, CNT_RESTART by %0d", what,
            delta(prior, later, CNT_ECC_CORR), delta(prior, later, CNT_WDOG),
            delta(prior, later, CNT_RESTART)));
      begin
        int now;
        now = 0;
        foreach (probe.requeues[e]) now += probe.requeues[e];
        check(now == requeues, $sformatf("%0s: %0d results requeued", what, now - requeues));
      end
      foreach (pulses[e, k]) begin
        int want;
        want = (e == engine && k == PE_ERR_CRC) ? 1 : 0;
        check(probe.uncorr_pulses[e][k] - pulses[e][k] == want, $sformatf(
              "%0s: engine %0d gave %0d o_err_uncorr pulses of kind %0d, expected %0d", what, e,
              probe.uncorr_pulses[e][k] - pulses[e][k], k, want));
      end

      // Log entry, interrupt and posting time
      check(entries.size() == 1 && entries[0][3:0] == LOG_ECC && entries[0][5:4] == 2'(engine) &&
                entries[0][11:6] == 6'(victim % 64) && entries[0][12] == 1'(victim / 64) &&
                entries[0][31:16] == 16'(job.batch.seq), $sformatf(
            "%0s: %0d log entries, first %h, expected engine %0d slot %0d hypothesis %0d", what,
            entries.size(), (entries.size() != 0) ? entries[0] : '0, engine, victim / 64,
            victim % 64));
      begin
        int victims[$];
        victims.push_back(victim % 64);
        check(probe.irq_after(injected) >= 0, $sformatf("%0s: no interrupt", what));
        recovery(what, injected, posted_after(job, victims, injected));
      end
    end
    check(landed, $sformatf("%0s: no attempt in 4 found a frame with unread entries", what));
    next_job(what);
  endtask

  // Every engine first, then one engine at a time, so that the flipped frame
  // shares its engine with a busy frame. Every other case queues the victim
  // batch behind a longer one, so that it takes the other batch slot.
  task t_crc_flips();
    env.begin_test();
    for (int round = 0; round < 6; round++) crc_case(4'hF, round % 2 == 1);
    for (int e = 0; e < MAX_ENGINES; e++) crc_case(4'(1 << e), e % 2 == 1);
    env.apb.write(REG_ENGINE_EN, 32'hF);
  endtask

  // ENCODER AND RATE MATCHER FLIPS
  typedef enum int {
    ENC_MEM_PAYLOAD,
    ENC_MEM_FRAME
  } fth_ras_enc_e;

  // The payload is held in its slot only from its last beat, which reaches
  // the encoder some cycles after RLAST, until the mask answer is read, so
  // the payload attempts step through the first cycles after RLAST.
  localparam int ENC_ATTEMPTS = 6;
  localparam int PAYLOAD_DELAY[ENC_ATTEMPTS] = '{8, 10, 12, 14, 16, 18};

  task enc_inject(fth_ras_enc_e kind, int count, int attempt, output longint cycle);
    longint stop;
    bit [39:0] payload_base;
    payload_base = fth_enc_host::PAYLOAD_BASE;
    cycle = -1;
    stop = env.ctl.cycle + 20000;
    if (kind == ENC_MEM_PAYLOAD) begin
      while (!(env.mem.vif.arvalid && env.mem.vif.arready &&
               env.mem.vif.araddr[39:32] == payload_base[39:32]) && env.ctl.cycle < stop)
        @(posedge env.ctl.clk);
      while (!(env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast) &&
             env.ctl.cycle < stop)
        @(posedge env.ctl.clk);
      if (env.ctl.cycle >= stop) return;
      wait_cycles(PAYLOAD_DELAY[attempt]);
      door.enc_payload(count);
    end else begin
      while ((enc.current == null || enc.current.beats.size() < 2 + 6 * attempt) &&
             env.ctl.cycle < stop)
        @(posedge env.ctl.clk);
      if (enc.current == null) return;
      door.rm_frame(count);
    end
    cycle = env.ctl.cycle;
  endtask

  task enc_next(string what);
    fth_enc_job job;
    encode.submit_random(job);
    enc.wait_statuses(encode.timeout_for(1, job.e));
    check(job.done && job.status[13:10] == JOB_OK && job.frame != null, $sformatf(
          "%0s: next %0s not OK with a frame (%0s)", what, job.describe(), enc_code(job)));
  endtask

  task enc_case(fth_ras_enc_e kind, int count);
    bit uncorr;
    bit landed;
    string what;
    uncorr = count > 1;
    what = $sformatf("%0s, %0s", (kind == ENC_MEM_PAYLOAD) ? "encoder payload buffer" :
                     "rate matcher frame buffer", uncorr ? "uncorrectable" : "single flip");
    landed = 1'b0;

    for (int attempt = 0; attempt < ENC_ATTEMPTS && !landed; attempt++) begin
      counters_t prior;
      counters_t later;
      log_entry_t entries[$];
      fth_enc_job job;
      fth_job_code_e code;
      longint injected;
      int failures;
      int excused;
      string sent;

      read_counters(prior);
      drain_log(entries);
      env.cb.ready_percent = (kind == ENC_MEM_FRAME) ? 30 : 70;

      // The host expects JOB_OK of a legal job, so its checks are kept quiet
      // over the victim, which runs alone, and the failures that the victim's
      // code explains are taken back below.
      failures  = enc.failures;
      enc.quiet = 1'b1;
      if (kind == ENC_MEM_PAYLOAD) encode.submit_legal(1012, 1087, job);
      else encode.submit_legal(200, 8192, job);
      enc_inject(kind, count, attempt, injected);
      check(injected >= 0, $sformatf("%0s: no point to inject at", what));
      enc.wait_statuses(encode.timeout_for(1, job.e));
      wait_cycles(4 * enc.poll_interval);
      enc.quiet = 1'b0;
      env.cb.ready_percent = 70;
      read_counters(later);
      drain_log(entries);
      check(job.done, $sformatf("%0s: no status for %0s", what, job.describe()));
      if (!job.done || injected < 0) continue;

      code = fth_job_code_e'(job.status[13:10]);
      excused = (code == JOB_MEM_ERROR) ? 1 + (job.frame != null) : 0;
      if (enc.failures - failures == excused) enc.failures = failures;
      else check(1'b0, $sformatf("%0s: encode host raised %0d failures on %0s (%0s), %0d expected",
                                 what, enc.failures - failures, job.describe(), code.name(),
                                 excused));

      landed = uncorr ? code == JOB_MEM_ERROR : delta(prior, later, CNT_ECC_CORR) > 0;
      sent = "no frame";
      if (job.frame != null) begin
        sent = $sformatf("frame of %0d bits%0s", job.frame.bits.size(),
                         job.frame.abort ? " with abort" : "");
      end
      $display("tb_top: ras_enc_flips: %0s, attempt %0d: %0d flips, %0s, %0s", what, attempt,
               door.flips, code.name(), sent);
      door.flips = 0;
      check(entries.size() == 0, $sformatf("%0s: %0d error log entries", what, entries.size()));
      if (!landed || !uncorr) begin
        check(code == JOB_OK, $sformatf("%0s: %0s ended with %0s", what, job.describe(),
                                        code.name()));
        check(delta(prior, later, CNT_ECC_UNCORR) == 0, $sformatf(
              "%0s: CNT_ECC_UNCORR moved by %0d", what, delta(prior, later, CNT_ECC_UNCORR)));
        continue;
      end

      // No good-looking frame
      if (kind == ENC_MEM_PAYLOAD) begin
        check(job.frame == null, $sformatf("%0s: frame of %0d bits sent", what,
                                           (job.frame != null) ? job.frame.bits.size() : 0));
      end else if (job.frame != null) begin
        check(job.frame.abort && job.frame.bits.size() < job.e, $sformatf(
              "%0s: frame of %0d bits, abort flag %0d", what, job.frame.bits.size(),
              job.frame.abort));
        for (int i = 0; i + 64 < job.frame.bits.size(); i++) begin
          if (job.frame.bits[i] != job.expected[i]) begin
            check(1'b0, $sformatf("%0s: cut frame differs from the model at bit %0d", what, i));
            break;
          end
        end
      end

      // Counters and the posting time
      check(delta(prior, later, CNT_ECC_UNCORR) > 0, $sformatf("%0s: CNT_ECC_UNCORR unchanged",
                                                                  what));
      for (int i = CNT_UNC_LLR; i <= CNT_UNC_LOG; i++) begin
        int want;
        want = (i == CNT_UNC_ENC) ? delta(prior, later, CNT_ECC_UNCORR) : 0;
        check(delta(prior, later, i) == want, $sformatf(
              "%0s: counter at %h moved by %0d, expected %0d", what, REG_CNT_BASE + 12'(4 * i),
              delta(prior, later, i), want));
      end
      recovery(what, injected, job.status_cycle);
    end
    check(landed, $sformatf("%0s: no attempt in %0d showed the error", what, ENC_ATTEMPTS));
    enc_next(what);
  endtask

  task t_enc_flips();
    encode.begin_test();
    enc_case(ENC_MEM_PAYLOAD, 2);
    enc_case(ENC_MEM_PAYLOAD, 1);
    enc_case(ENC_MEM_FRAME, 2);
    enc_case(ENC_MEM_FRAME, 1);
    encode.end_test(encode.timeout_for(1, ENC_E_MAX), "ras_enc_flips");
    encode.restore_defaults();
  endtask

  // RESET IN MID-TRAFFIC
  // An APB read is set up on the release edge and an LLR beat is presented
  // from the first cycle after it. TREADY and the AXI read channel are
  // watched for the whole scrub.
  task t_ras_reset();
    fth_job job;
    fth_enc_job encode_job;
    fth_batch_plan plan;
    fth_stream_beat_t beats[$];
    bit [31:0] value;
    bit ready;
    longint release_cycle;
    longint last_busy;
    longint first_clear;
    longint first_tready;
    longint limit;
    int cut_beats;

    // Long encode frames under TREADY stalls keep the coded-bit stream busy
    encode.begin_test();
    env.cb.ready_percent = 30;
    for (int i = 0; i < 4; i++) encode.submit_legal(200, 8192, encode_job);
    env.submit(batch_of(16, AL_4, 40, 60), job);
    limit = env.ctl.cycle + 50000;
    while (job.beat_writes.num() == 0 && !job.done && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    check(!job.done, "ras_reset: batch finished before the reset");
    while ((enc.current == null || enc.current.beats.size() < 2) && enc.open.size() != 0 &&
           env.ctl.cycle < limit)
      @(posedge env.ctl.clk);
    check(enc.current != null, "ras_reset: no encode frame streaming at the reset");
    cut_beats = (enc.current != null) ? enc.current.beats.size() : 0;
    $display("tb_top: ras_reset: %0d encode jobs open, frame cut after %0d beats",
             enc.open.size(), cut_beats);

    // The host must not write ESR_CONS into the scrubbing block
    enc.running = 1'b0;
    env.assert_reset();
    wait_cycles(5);
    env.sb.reset();
    env.host.reset_state();
    env.mem.first_read_cycle = -1;
    plan = batch_of(4, AL_2, 40, 60);
    env.traffic.stream(plan, 0, beats);
    env.llr.push(beats);
    env.llr.stall_percent = 0;
    env.llr.vif.tvalid <= 1'b1;
    env.llr.vif.tdata <= beats[0].data;
    env.llr.vif.tkeep <= beats[0].keep;
    env.llr.vif.tlast <= beats[0].last;
    env.llr.vif.tuser <= beats[0].user;
    env.ctl.rst_n <= 1'b1;
    release_cycle = env.ctl.cycle;
    first_tready = -1;
    fork
      begin
        while (first_tready < 0 && env.ctl.cycle < release_cycle + 20000) begin
          @(posedge env.ctl.clk);
          if (env.llr.vif.tready && env.llr.vif.tvalid) first_tready = env.ctl.cycle;
        end
      end
    join_none
    env.apb.read_at_release(REG_ID, value, ready);
    env.llr.stall_percent = 20;
    check(ready && value == ID_VALUE, $sformatf("ras_reset: first access ready %0d ID %h", ready,
                                                value));

    // Rings and a doorbell during the scrub, then SCRUB_BUSY until it clears
    env.apb.idle_percent = 0;
    env.host.start();
    env.host.submit(plan, job);
    env.read_reg(REG_STATUS, value);
    check(value[0], "ras_reset: scrub ended before the doorbell");
    last_busy = env.ctl.cycle;
    first_clear = -1;
    while (first_clear < 0 && env.ctl.cycle < release_cycle + 20000) begin
      longint at;
      at = env.ctl.cycle;
      env.read_reg(REG_STATUS, value);
      if (value[0]) last_busy = at;
      else first_clear = at;
    end
    env.apb.idle_percent = 30;
    $display("tb_top: ras_reset: SCRUB_BUSY last read 1 at %0d and first read 0 at %0d (stated %0d)",
             last_busy - release_cycle, first_clear - release_cycle, SCRUB_CYCLES);
    check(first_clear > 0 && last_busy - release_cycle < SCRUB_CYCLES + 2 &&
              first_clear - release_cycle >= SCRUB_CYCLES - 2, $sformatf(
          "ras_reset: SCRUB_BUSY cleared between cycles %0d and %0d after reset, stated %0d",
          last_busy - release_cycle, first_clear - release_cycle, SCRUB_CYCLES));

    // The abandoned jobs leave no status, and the next encode job must be whole
    enc.start();
    env.cb.ready_percent = 70;
    encode.submit_random(encode_job);
    env.wait_done(base.timeout_for(8), "ras_reset");
    encode.end_test(encode.timeout_for(1, encode_job.e), "ras_reset");
    check(encode_job.done && encode_job.status[13:10] == JOB_OK && encode_job.frame != null,
          $sformatf("ras_reset: %0s after the scrub not OK with a frame (%0s)",
                    encode_job.describe(), enc_code(encode_job)));
    encode.restore_defaults();
    check(env.mem.first_read_cycle < 0 || env.mem.first_read_cycle > last_busy, $sformatf(
          "ras_reset: descriptor fetched %0d cycles after reset, during the scrub",
          env.mem.first_read_cycle - release_cycle));
    check(first_tready < 0 || first_tready > last_busy, $sformatf(
          "ras_reset: LLR beat taken %0d cycles after reset, during the scrub",
          first_tready - release_cycle));
    check(job.done && job.status[13:10] == JOB_OK, "ras_reset: batch rung during the scrub not OK");
    if (job.done) base.check_sent(job);
  endtask

  // CONSTRAINED-RANDOM SOAK
  typedef enum int {
    SOAK_NONE,
    SOAK_READ,
    SOAK_WRITE,
    SOAK_ABORT,
    SOAK_DEADLINE,
    SOAK_BANK,
    SOAK_ENGINE,
    SOAK_SINGLE,
    SOAK_FAULTS
  } fth_soak_e;

  // Encode jobs of one round, spread over the search fault. Jobs rung before
  // an ENC_ABORT may end as JOB_ABORTED.
  fth_enc_job soak_jobs[$];
  bit soak_aborted;
  bit soak_ringing;  // soak_encode still has jobs to ring

  localparam int OPEN_BEATS = 32;

  task soak_encode(int count);
    soak_ringing = 1'b1;
    for (int i = 0; i < count; i++) begin
      fth_enc_job job;
      wait_cycles(door.rng.range(0, 600));
      encode.submit_random(job);
      job.may_abort = !soak_aborted;
      soak_jobs.push_back(job);
    end
    soak_ringing = 1'b0;
  endtask

  // Waits until a frame of the round has taken its first beat and still has
  // OPEN_BEATS to send, so that ENC_ABORT finds its job open. The margin
  // covers the APB accesses that the CMD write may queue behind. When every
  // job of the round ends without such a frame, one long job is rung.
  function fth_enc_job open_frame();
    if (enc.current == null) return null;
    foreach (soak_jobs[i]) begin
      if (!soak_jobs[i].done && soak_jobs[i].tag == enc.current.tag &&
          soak_jobs[i].beats() - enc.current.beats.size() >= OPEN_BEATS)
        return soak_jobs[i];
    end
    return null;
  endfunction

  task wait_open_frame(output fth_enc_job open_job);
    longint stop;
    stop = env.ctl.cycle + 200000;
    open_job = open_frame();
    while (open_job == null && env.ctl.cycle < stop) begin
      @(posedge env.ctl.clk);
      open_job = open_frame();
      if (open_job == null && !soak_ringing && enc.open.size() == 0) begin
        fth_enc_job job;
        encode.submit_legal(door.rng.range(20, 300), door.rng.range(4096, ENC_E_MAX), job);
        job.may_abort = 1'b1;
        soak_jobs.push_back(job);
      end
    end
  endtask

  task t_soak();
    int rounds;
    int faults[SOAK_FAULTS];
    int order[$];
    int enc_aborts;
    int enc_aborted_jobs;
    rounds = 16;
    void'($value$plusargs("RAS_ROUNDS=%d", rounds));
    for (int f = 0; f < SOAK_FAULTS; f++) order.push_back(f);
    env.rng.shuffle(order);
    encode.begin_test();
    for (int round = 0; round < rounds; round++) begin
      fth_job jobs[2];
      fth_soak_e fault;
      fth_stream_beat_t beats[$];
      int frame;
      bit enc_abort;
      fth_enc_job open_job;
      longint abort_cycle;

      // Every fault once, then random ones
      if (round < SOAK_FAULTS) fault = fth_soak_e'(order[round]);
      else fault = fth_soak_e'(env.rng.range(0, SOAK_FAULTS - 1));
      faults[fault]++;
      env.llr.stall_percent = env.rng.range(0, 50);
      env.cb.ready_percent = env.rng.range(20, 100);
      env.mem.ar_ready_percent = env.rng.range(20, 100);
      env.mem.r_valid_percent = env.rng.range(20, 100);
      env.mem.w_ready_percent = env.rng.range(20, 100);
      env.mem.b_valid_percent = env.rng.range(20, 100);
      enc_abort = fault == SOAK_ABORT && (round < SOAK_FAULTS || door.rng.chance(50));
      soak_aborted = !enc_abort;
      soak_jobs = {};
      open_job = null;

      // Two batches in flight, the first takes the fault
      foreach (jobs[i]) begin
        fth_batch_plan plan;
        plan = env.traffic.random_batch(env.rng.range(1, 24), MAX_SIZES, MAX_RNTIS, 50,
                                        real'(env.rng.range(0, 6)) / 10.0);
        if (i == 0 && fault == SOAK_READ) begin
          if (env.rng.chance(50)) plan.table_resp = env.rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
          else plan.desc_resp = env.rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
        end
        if (i == 0 && fault == SOAK_DEADLINE) plan.desc.deadline = env.rng.range(800, 6000);
        env.host.submit(plan, jobs[i]);
        jobs[i].batch.corr_possible = 1'b1;
        if (fault inside {SOAK_BANK, SOAK_ENGINE}) jobs[i].batch.injected |= code_bit(HYP_MEM_ERROR);
        if (fault == SOAK_ABORT) jobs[i].batch.abort_window = 1'b1;
        env.traffic.stream(plan, jobs[i].batch.seq, beats);
      end
      if (fault == SOAK_WRITE && jobs[0].batch.accepted()) begin
        int h;
        h = env.rng.range(0, jobs[0].batch.hyps.size() - 1);
        env.mem.add_error(jobs[0].batch.desc.result_addr + 40'(RECORD_BYTES * h), RECORD_BYTES,
                          1'b0, 1'b1, env.rng.chance(50) ? RESP_SLVERR : RESP_DECERR, 1);
        jobs[0].batch.write_error = 1'b1;
      end
      env.llr.push(beats);

      fork
        soak_encode(door.rng.range(1, 4));
        case (fault)
          SOAK_ABORT: begin
            wait_cycles(env.rng.range(100, 4000));
            if (enc_abort) open_job = open_frame();

            // SRCH_ABORT keeps its drawn time when ENC_ABORT has to wait for a frame
            if (enc_abort && open_job == null) begin
              env.apb.write(REG_CMD, 32'h1);
              wait_open_frame(open_job);
              check(open_job != null, $sformatf("soak round %0d: no encode frame open for ENC_ABORT",
                                                round));
              env.apb.write(REG_CMD, fth_enc_host::CMD_ENC_ABORT);
            end else begin
              env.apb.write(REG_CMD, enc_abort ? 32'h3 : 32'h1);
            end
            abort_cycle  = env.ctl.cycle;
            soak_aborted = 1'b1;
            enc_aborts += enc_abort;
          end
          SOAK_BANK: begin
            while (!env.llr.idle()) @(posedge env.ctl.clk);
            door.llr_bank(env.rng.range(0, 1), 2);
          end
          SOAK_ENGINE, SOAK_SINGLE: begin
            wait_frame(jobs[0].submit_cycle, 20000, frame);
            if (frame >= 0) begin
              wait_cycles(env.rng.range(10, 200));
              if (env.rng.chance(50)) door.pe_bits(frame, (fault == SOAK_SINGLE) ? 1 : 2);
              else door.pe_wide(frame, (fault == SOAK_SINGLE) ? 1 : 2);
            end
          end
          default: ;
        endcase
      join
      door.flips = 0;
      env.wait_done(base.timeout_for(48), $sformatf("soak round %0d", round));
      enc.wait_statuses(encode.timeout_for(4, 4 * ENC_E_MAX));
      env.mem.clear_errors();
      foreach (jobs[i]) begin
        $display("tb_top: ras_soak: round %0d %0s, %0s: %0s", round, fault.name(),
                 jobs[i].batch.describe(), job_code(jobs[i]));
      end
      foreach (soak_jobs[i]) begin
        $display("tb_top: ras_soak: round %0d %0s%0s, %0s: %0s", round, fault.name(),
                 enc_abort ? " with ENC_ABORT" : "", soak_jobs[i].describe(),
                 enc_code(soak_jobs[i]));
      end

      // The job seen open at the pulse must end aborted, with its frame cut
      if (enc_abort && open_job != null) begin
        int aborted;
        bit open_at_pulse;
        aborted = 0;
        foreach (soak_jobs[i]) begin
          if (soak_jobs[i].done && soak_jobs[i].status[13:10] == JOB_ABORTED) aborted++;
        end
        enc_aborted_jobs += aborted;
        open_at_pulse = !(open_job.done && open_job.status[13:10] == JOB_OK &&
                          open_job.frame != null &&
                          open_job.frame.last_offer() <= abort_cycle + fth_top_enc_tests::ABORT_SLACK);
        $display("tb_top: ras_soak: round %0d: ENC_ABORT during the frame of %0s, %0d jobs aborted",
                 round, open_job.describe(), aborted);
        encode.check_abort(soak_jobs, abort_cycle, $sformatf("ras_soak round %0d", round));
        check(open_at_pulse, $sformatf("soak round %0d: frame of %0s ended before ENC_ABORT", round,
                                       open_job.describe()));
        if (open_at_pulse) begin
          check(open_job.done && open_job.status[13:10] == JOB_ABORTED && open_job.frame != null &&
                    open_job.frame.abort, $sformatf(
                "soak round %0d: %0s open at ENC_ABORT ended %0s%0s", round, open_job.describe(),
                enc_code(open_job), (open_job.frame != null) ? " with a frame" : " without a frame"));
        end
      end
    end
    env.llr.stall_percent = 20;
    env.cb.ready_percent = 70;
    env.mem.ar_ready_percent = 60;
    env.mem.r_valid_percent = 80;
    env.mem.w_ready_percent = 70;
    env.mem.b_valid_percent = 80;
    foreach (faults[f]) begin
      fth_soak_e fault;
      fault = fth_soak_e'(f);
      $display("tb_top: ras_soak: %0s in %0d rounds", fault.name(), faults[f]);
    end
    $display("tb_top: ras_soak: ENC_ABORT in %0d rounds, %0d encode jobs aborted, %0s", enc_aborts,
             enc_aborted_jobs, enc.counts());
    check(enc_aborts == 0 || enc_aborted_jobs != 0, "soak: ENC_ABORT never met an open encode job");
    next_job("soak");
    encode.end_test(encode.timeout_for(1, ENC_E_MAX), "ras_soak");
    encode.restore_defaults();
  endtask
endclass
