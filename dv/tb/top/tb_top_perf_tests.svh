// THROUGHPUT AND LATENCY TESTS

// Hierarchical probes into fth_top, read only
`define FTH_PERF_PROG(e, f) tb_top.dut.g_engine[e].u_pe.g_frame[f].u_frame.u_prog
`define FTH_PERF_SAMPLE(e, f) \
  begin \
    start = `FTH_PERF_PROG(e, f).i_start; \
    stop = `FTH_PERF_PROG(e, f).i_stop; \
    pop = `FTH_PERF_PROG(e, f).i_instr_pop[0]; \
    streaming = `FTH_PERF_PROG(e, f).o_streaming; \
    head = `FTH_PERF_PROG(e, f).o_instr_valid[0]; \
  end

// One dispatch at an engine port and its result
class fth_perf_decode;
  int engine;
  int slot;
  int hyp;
  bit idle_engine;  // no frame of the engine busy at dispatch
  longint dispatch_cycle;
  longint result_cycle;  // -1 until the result is taken
  longint first_instr_cycle;  // -1 until the frame takes its first instruction
  longint load_cycle;  // -1 until the engine's load request is taken
  longint loaded_cycle;  // -1 until the last load beat
  int cand;
  int prog;
  fth_hyp_code_e code;

  function int latency();
    return int'(result_cycle - dispatch_cycle);
  endfunction
endclass

class fth_top_perf_tests;
  localparam bit [11:0] REG_ENGINE_EN = 12'h014;
  localparam int THROUGHPUT_LIMIT = 16000;
  localparam int LATENCY_LIMIT = 900;
  localparam int STREAMS = MAX_ENGINES * NUM_FRAMES;

  fth_top_tests base;
  fth_top_env env;

  // Engine port probe
  bit probing;
  fth_perf_decode decodes[$];

  // Program queue probe, per engine frame
  bit requested[STREAMS];  // program requested, no instruction taken yet
  bit executing[STREAMS];  // first instruction taken, words still to come
  longint request_cycle[STREAMS];
  int empty_run[STREAMS];  // empty-queue cycles since the last instruction
  longint supply_cycles;  // executing frame cycles, summed over frames
  longint empty_cycles;  // executing frame cycles with an empty queue
  longint stall_cycles;  // empty cycles of runs ended by an immediate pop
  longint first_wait_sum;  // request to first instruction
  int first_wait_max;
  int first_waits;

  // Candidate events and compiles, for the perf_mixed trace
  longint cand_cycle[int];
  longint compiled_cycle[int];

  function new(fth_top_tests base);
    this.base = base;
    this.env  = base.env;
  endfunction

  // Runs the named test and reports whether the name belongs to this group
  task run(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_engine_bound": t_engine_bound();
      "perf_mixed": t_mixed();
      "perf_latency": t_latency();
      "perf_load_contention": t_load_contention();
      "perf_supply": t_supply();
      default: found = 1'b0;
    endcase
  endtask

  // PROBES
  function void clear_probes();
    decodes = {};
    foreach (requested[s]) begin
      requested[s] = 1'b0;
      executing[s] = 1'b0;
      empty_run[s] = 0;
    end
    supply_cycles = 0;
    empty_cycles = 0;
    stall_cycles = 0;
    first_wait_sum = 0;
    first_wait_max = 0;
    first_waits = 0;
    cand_cycle.delete();
    compiled_cycle.delete();
  endfunction

  task start_probes();
    if (probing) return;
    probing = 1'b1;
    fork
      probe();
    join_none
  endtask

  // Samples at the falling edge, so a handshake seen here completes at the
  // next rising edge and every cycle is counted on the same footing.
  task probe();
    forever begin
      @(negedge env.ctl.clk);
      if (!env.ctl.rst_n) begin
        foreach (requested[s]) begin
          requested[s] = 1'b0;
          executing[s] = 1'b0;
        end
        continue;
      end
      probe_engines();
      probe_search();
      for (int s = 0; s < STREAMS; s++) probe_queue(s);
    end
  endtask

  function void probe_engines();
    for (int e = 0; e < MAX_ENGINES; e++) begin
      if (tb_top.dut.disp_valid[e] && tb_top.dut.disp_ready[e]) begin
        fth_perf_decode decode;
        decode = new();
        decode.engine = e;
        decode.slot = int'(tb_top.dut.disp.slot);
        decode.hyp = int'(tb_top.dut.disp.hyp);
        decode.idle_engine = tb_top.dut.frame_busy[e] == '0;
        decode.dispatch_cycle = env.ctl.cycle;
        decode.result_cycle = -1;
        decode.first_instr_cycle = -1;
        decode.load_cycle = -1;
        decode.loaded_cycle = -1;
        decode.cand = int'(tb_top.dut.disp.cand);
        decode.prog = int'(tb_top.dut.disp.prog);
        decodes.push_back(decode);
      end
      if (tb_top.dut.load_req_valid[e] && tb_top.dut.load_req_ready[e]) mark_load(e, 1'b0);
      if (tb_top.dut.load_valid[e] && tb_top.dut.load_last[e]) mark_load(e, 1'b1);
      if (tb_top.dut.res_valid[e] && tb_top.dut.res_ready[e]) begin
        bit matched;
        foreach (decodes[i]) begin
          if (matched || decodes[i].result_cycle >= 0 || decodes[i].engine != e) continue;
          if (decodes[i].slot != int'(tb_top.dut.res[e].slot) ||
              decodes[i].hyp != int'(tb_top.dut.res[e].hyp))
            continue;
          decodes[i].result_cycle = env.ctl.cycle;
          decodes[i].code = tb_top.dut.res[e].code;
          matched = 1'b1;
        end
        base.check(matched, $sformatf(
                   "engine %0d result for slot %0d hyp %0d with no dispatch",
                   e,
                   tb_top.dut.res[e].slot,
                   tb_top.dut.res[e].hyp
                   ));
      end
    end
  endfunction

  // An engine loads its frames in dispatch order, one at a time.
  function void mark_load(int engine, bit done);
    foreach (decodes[i]) begin
      if (decodes[i].engine != engine) continue;
      if (!done && decodes[i].load_cycle < 0) begin
        decodes[i].load_cycle = env.ctl.cycle;
        return;
      end
      if (done && decodes[i].load_cycle >= 0 && decodes[i].loaded_cycle < 0) begin
        decodes[i].loaded_cycle = env.ctl.cycle;
        return;
      end
    end
  endfunction

  function void probe_search();
    int cand;
    int slot;
    cand = int'(tb_top.dut.llr_cand.cand);
    slot = int'(tb_top.dut.cmp_slot);
    if (tb_top.dut.llr_cand_valid && !cand_cycle.exists(cand)) cand_cycle[cand] = env.ctl.cycle;
    if (tb_top.dut.cmp_done_valid && !compiled_cycle.exists(slot))
      compiled_cycle[slot] = env.ctl.cycle;
  endfunction

  function void sample_queue(int s, output bit start, output bit stop, output bit pop,
                             output bit streaming, output bit head);
    case (s)
      0: `FTH_PERF_SAMPLE(0, 0)
      1: `FTH_PERF_SAMPLE(0, 1)
      2: `FTH_PERF_SAMPLE(1, 0)
      3: `FTH_PERF_SAMPLE(1, 1)
      4: `FTH_PERF_SAMPLE(2, 0)
      5: `FTH_PERF_SAMPLE(2, 1)
      6: `FTH_PERF_SAMPLE(3, 0)
      default: `FTH_PERF_SAMPLE(3, 1)
    endcase
  endfunction

  // A frame counts from its first instruction until its last word has
  // arrived. Before the first instruction it also waits for its LLR load,
  // so that wait is reported apart. An empty queue is a stall for certain
  // only when the frame takes the next instruction in the cycle it arrives,
  // so such runs are counted apart from all empty cycles.
  function void probe_queue(int s);
    bit start;
    bit stop;
    bit pop;
    bit streaming;
    bit head;
    sample_queue(s, start, stop, pop, streaming, head);
    if (start) begin
      requested[s] = 1'b1;
      executing[s] = 1'b0;
      request_cycle[s] = env.ctl.cycle;
      empty_run[s] = 0;
      return;
    end
    if (stop) begin
      requested[s] = 1'b0;
      executing[s] = 1'b0;
      return;
    end

    if (executing[s]) begin
      if (head && pop) stall_cycles += empty_run[s];
      if (head) empty_run[s] = 0;
    end
    if (executing[s] && streaming) begin
      supply_cycles++;
      if (!head) begin
        empty_cycles++;
        empty_run[s]++;
      end
    end else begin
      executing[s] = 1'b0;
    end

    if (requested[s] && pop) begin
      int wait_cycles;
      wait_cycles = int'(env.ctl.cycle - request_cycle[s]);
      first_wait_sum += wait_cycles;
      if (wait_cycles > first_wait_max) first_wait_max = wait_cycles;
      first_waits++;
      mark_first_instr(s / NUM_FRAMES);
      requested[s] = 1'b0;
      executing[s] = streaming;
      empty_run[s] = 0;
    end
  endfunction

  // The probe does not tell which dispatch a frame serves, so the first
  // instruction goes to the oldest dispatch of the engine still without one.
  function void mark_first_instr(int engine);
    foreach (decodes[i]) begin
      if (decodes[i].engine == engine && decodes[i].first_instr_cycle < 0) begin
        decodes[i].first_instr_cycle = env.ctl.cycle;
        return;
      end
    end
  endfunction

  // HELPERS
  function int first_instr(fth_perf_decode decode);
    if (decode.first_instr_cycle < 0) return -1;
    return int'(decode.first_instr_cycle - decode.dispatch_cycle);
  endfunction

  function int dispatches_between(longint first, longint last);
    int count;
    count = 0;
    foreach (decodes[i]) begin
      if (decodes[i].dispatch_cycle >= first && decodes[i].dispatch_cycle <= last) count++;
    end
    return count;
  endfunction

  // Dispatches made while a hypothesis of the other batch slot was still in
  // an engine, and the first of them. Only hypotheses whose result was taken
  // count, because a frame that returns none has no known end.
  function int cross_slot_dispatches(output string first);
    int count;
    count = 0;
    first = "";
    foreach (decodes[i]) begin
      int older;
      older = -1;
      foreach (decodes[j]) begin
        if (older >= 0 || decodes[j].slot == decodes[i].slot ||
            decodes[j].dispatch_cycle >= decodes[i].dispatch_cycle)
          continue;
        if (decodes[j].result_cycle > decodes[i].dispatch_cycle) older = j;
      end
      if (older < 0) continue;
      if (count == 0) begin
        first = $sformatf(
            "slot %0d hyp %0d at cycle %0d on engine %0d, while slot %0d hyp %0d ran on engine %0d",
            decodes[i].slot, decodes[i].hyp, decodes[i].dispatch_cycle, decodes[i].engine,
            decodes[older].slot, decodes[older].hyp, decodes[older].engine);
      end
      count++;
    end
    return count;
  endfunction

  function int worst_latency(output int count);
    int worst;
    worst = 0;
    count = 0;
    foreach (decodes[i]) begin
      if (decodes[i].result_cycle < 0) continue;
      count++;
      if (decodes[i].latency() > worst) worst = decodes[i].latency();
    end
    return worst;
  endfunction

  // 64 worst codes whose LLRs all land while every engine is disabled
  task engine_bound_run(string name, output fth_job job, output longint last,
                        output longint enable_cycle);
    longint first;
    longint limit;
    fth_batch_plan plan;
    env.llr.stall_percent = 0;
    env.begin_test();
    start_probes();
    env.apb.write(REG_ENGINE_EN, 32'h0);
    clear_probes();
    plan = base.worst_batch(64, AL_8);
    env.submit(plan, job);

    limit = env.ctl.cycle + base.timeout_for(64);
    while (!env.llr.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
    enable_cycle = env.ctl.cycle;
    env.apb.write(REG_ENGINE_EN, 32'((1 << MAX_ENGINES) - 1));
    env.wait_done(base.timeout_for(64), name);
    env.llr.stall_percent = 20;

    base.check(base.beats_of_seq(job.batch.seq, first, last) == base.plan_beats(plan), $sformatf(
               "%0s: LLR beats missing before the engines were enabled", name));
    base.check(decodes.size() == 64, $sformatf(
               "%0s: %0d dispatches, 64 expected", name, decodes.size()));
    foreach (decodes[i]) begin
      base.check(decodes[i].dispatch_cycle > last, $sformatf(
                 "%0s: hyp %0d dispatched at cycle %0d, before the last LLR at %0d",
                 name,
                 decodes[i].hyp,
                 decodes[i].dispatch_cycle,
                 last
                 ));
    end
  endtask

  // ENGINE-BOUND THROUGHPUT
  task t_engine_bound();
    fth_job job;
    longint last;
    longint enable_cycle;
    int worst;
    int results;
    engine_bound_run("perf_engine_bound", job, last, enable_cycle);
    if (!job.done) return;
    worst = worst_latency(results);
    $display(
        "tb_top: perf_engine_bound: 64 hypotheses, last LLR to last record %0d cycles (limit %0d), engines enabled %0d cycles after the last LLR, first dispatch %0d cycles after it",
        job.last_record_cycle - last, THROUGHPUT_LIMIT, enable_cycle - last,
        (decodes.size() > 0) ? decodes[0].dispatch_cycle - last : -1);
    $display(
        "tb_top: perf_engine_bound: loaded dispatch-to-result latency up to %0d cycles over %0d results",
        worst, results);
    base.check(job.last_record_cycle > last && job.last_record_cycle - last <= THROUGHPUT_LIMIT,
               "perf_engine_bound: throughput target missed");
  endtask

  // WORST MIXED BATCH
  // The four largest sizes that AL 1 carries, on candidates of every level,
  // make 16 distinct programs. The batch follows reset, so every program is
  // compiled while the batch runs.
  task t_mixed();
    fth_srch_desc desc;
    fth_batch_plan plan;
    fth_job job;
    longint first;
    longint last;
    int cand;
    int levels[5] = '{AL_1, AL_2, AL_4, AL_8, AL_16};
    int counts[5] = '{2, 2, 4, 4, 4};

    env.llr.stall_percent = 0;
    env.begin_test();
    start_probes();
    clear_probes();
    desc = new();
    env.traffic.fill_rntis(desc, 4);
    desc.size_valid = 4'b1111;
    for (int s = 0; s < MAX_SIZES; s++) begin
      desc.a[s] = 8'(E_PER_CCE - DCI_CRC_LEN - s);
      desc.rnti_mask[s] = 8'(1 << s) | 8'b0001;
    end
    cand = 0;
    foreach (levels[l]) begin
      for (int i = 0; i < counts[l]; i++) begin
        desc.add_candidate(3'(levels[l]), (cand * al_of_code(levels[l])) % 128, 4'b1111);
        cand++;
      end
    end
    plan = new(desc);
    plan.tx = new[cand];
    foreach (plan.tx[c]) plan.tx[c] = env.traffic.make_tx(desc, c % MAX_SIZES, c % MAX_SIZES);
    env.traffic.in_order(plan);
    base.check(desc.violations() == '0 && desc.hypothesis_count() == 64, $sformatf(
               "perf_mixed: batch illegal (%b) or not 64 hypotheses", desc.violations()));

    env.submit(plan, job);
    env.wait_done(base.timeout_for(64), "perf_mixed");
    env.llr.stall_percent = 20;
    if (!job.done) return;
    base.check_sent(job);
    void'(base.beats_of_seq(job.batch.seq, first, last));
    if ($test$plusargs("PERF_TRACE")) trace_mixed(job, last);
    $display(
        "tb_top: perf_mixed: 64 hypotheses, 16 programs, last LLR to last record %0d cycles (limit %0d), %0d dispatches",
        job.last_record_cycle - last, THROUGHPUT_LIMIT, decodes.size());
    base.check(job.last_record_cycle > last && job.last_record_cycle - last <= THROUGHPUT_LIMIT,
               "perf_mixed: throughput target missed");
  endtask

  // Cycles from the last LLR, a dash for an event not seen
  function void trace_mixed(fth_job job, longint last);
    foreach (cand_cycle[c]) begin
      $display("tb_top: perf_mixed: candidate %0d event %0d", c, cand_cycle[c] - last);
    end
    foreach (compiled_cycle[p]) begin
      $display("tb_top: perf_mixed: program %0d compiled %0d", p, compiled_cycle[p] - last);
    end
    foreach (decodes[i]) begin
      fth_perf_decode decode;
      string load;
      string first;
      string result;
      string record;
      decode = decodes[i];
      load   = {since(decode.load_cycle, last), " to ", since(decode.loaded_cycle, last)};
      first  = since(decode.first_instr_cycle, last);
      result = since(decode.result_cycle, last);
      record = "-";
      if (job.record_cycle.exists(decode.hyp)) record = since(job.record_cycle[decode.hyp], last);
      $display(
          "tb_top: perf_mixed: hyp %0d cand %0d prog %0d engine %0d %0s dispatch %0d load %0s first instruction %0s result %0s record %0s %0s",
          decode.hyp, decode.cand, decode.prog, decode.engine, decode.idle_engine ? "idle" : "busy",
          decode.dispatch_cycle - last, load, first, result, record, decode.code.name());
    end
  endfunction

  function string since(longint cycle, longint last);
    return (cycle < 0) ? "-" : $sformatf("%0d", cycle - last);
  endfunction

  // DISPATCH-TO-RESULT LATENCY ON AN IDLE ENGINE
  task t_latency();
    int worst;
    env.llr.stall_percent = 0;
    env.begin_test();
    start_probes();
    worst = 0;
    for (int al = AL_8; al <= AL_16; al++) begin
      fth_job job;
      clear_probes();
      env.submit(base.worst_batch(1, al), job);
      env.wait_done(base.timeout_for(1), "perf_latency");
      base.check(decodes.size() == 1 && decodes[0].result_cycle >= 0, $sformatf(
                 "perf_latency: AL %0d gave %0d dispatches", al_of_code(al), decodes.size()));
      if (decodes.size() != 1 || decodes[0].result_cycle < 0) continue;
      base.check(decodes[0].idle_engine, "perf_latency: dispatch went to a busy engine");
      base.check(
          decodes[0].code == HYP_DETECTED, $sformatf(
          "perf_latency: AL %0d result %0s, not a detection", al_of_code(al), decodes[0].code.name()
          ));
      $display(
          "tb_top: perf_latency: A 140 at AL %0d, dispatch to result %0d cycles on engine %0d, first instruction %0d cycles after dispatch",
          al_of_code(al), decodes[0].latency(), decodes[0].engine, first_instr(decodes[0]));
      if (decodes[0].latency() > worst) worst = decodes[0].latency();
    end
    env.llr.stall_percent = 20;
    $display("tb_top: perf_latency: worst %0d cycles (limit %0d)", worst, LATENCY_LIMIT);
    base.check(worst > 0 && worst <= LATENCY_LIMIT, "perf_latency: latency target missed");
  endtask

  // FOUR LOADS FROM ONE BANK ON IDLE ENGINES
  // The first four hypotheses are A = 140 codes of different AL 8 and AL 16
  // candidates of one batch, so their loads read one bank. In the landed run
  // the engines are enabled only after every LLR is in, so the four loads
  // start together. In the streaming runs the batch is bound before its beats
  // go out, and the loads meet the bank being filled by the candidates behind
  // them. After a reset the program is compiled while the batch streams, so
  // the four dispatches come together. A batch of the same code ahead of it
  // leaves the program compiled, so each hypothesis goes out as its TLAST
  // lands.
  task t_load_contention();
    int worst;
    env.llr.stall_percent = 0;
    worst = 0;
    contention_run("landed", 4, 1'b1, 1'b0, worst);
    contention_run("streaming", 8, 1'b0, 1'b0, worst);
    contention_run("streaming, program compiled", 8, 1'b0, 1'b1, worst);
    env.llr.stall_percent = 20;
    $display("tb_top: perf_load_contention: worst %0d cycles (limit %0d)", worst, LATENCY_LIMIT);
    base.check(worst > 0 && worst <= LATENCY_LIMIT, "perf_load_contention: latency target missed");
  endtask

  task contention_run(string variant, int cands, bit landed, bit compiled, inout int worst);
    localparam int LAND_CYCLES = 200;  // drain of the last candidate's staging half
    fth_batch_plan plan;
    fth_job job;
    fth_stream_beat_t beats[$];
    longint first;
    longint last;
    longint limit;
    longint enable_cycle;
    string name;
    name = {"perf_load_contention ", variant};
    env.begin_test();
    start_probes();
    if (compiled) begin
      env.submit(base.worst_batch(2, AL_8), job);
      env.wait_done(base.timeout_for(2), name);
    end
    if (landed) env.apb.write(REG_ENGINE_EN, 32'h0);
    plan = base.worst_batch(cands, AL_8);
    env.host.submit(plan, job);
    base.wait_accepted(1, name);
    clear_probes();
    env.traffic.stream(plan, job.batch.seq, beats);
    env.llr.push(beats);

    enable_cycle = -1;
    if (landed) begin
      limit = env.ctl.cycle + base.timeout_for(cands);
      while (!env.llr.idle() && env.ctl.cycle < limit) @(posedge env.ctl.clk);
      repeat (LAND_CYCLES) @(posedge env.ctl.clk);
      enable_cycle = env.ctl.cycle;
      env.apb.write(REG_ENGINE_EN, 32'((1 << MAX_ENGINES) - 1));
    end
    env.wait_done(base.timeout_for(cands), name);
    if (!job.done) return;
    base.check_sent(job);
    void'(base.beats_of_seq(job.batch.seq, first, last));
    $display(
        "tb_top: perf_load_contention: %0s, %0d instruction-supply stall cycles and %0d empty-queue cycles in %0d frame cycles of the batch",
        variant, stall_cycles, empty_cycles, supply_cycles);

    for (int h = 0; h < MAX_ENGINES; h++) begin
      fth_perf_decode decode;
      longint tlast;
      longint dummy;
      int al;
      string where;
      decode = null;
      foreach (decodes[i]) if (decodes[i].hyp == h && decode == null) decode = decodes[i];
      base.check(decode != null && decode.result_cycle >= 0, $sformatf(
                 "%0s: hyp %0d never dispatched or no result", name, h));
      if (decode == null || decode.result_cycle < 0) continue;
      al = al_of_code(plan.desc.entry_al_code(job.batch.hyps[h].cand));
      void'(cand_beats(job.batch.seq, job.batch.hyps[h].cand, dummy, tlast));
      if (landed) begin
        where = $sformatf("%0d cycles after the engines were enabled",
                          decode.dispatch_cycle - enable_cycle);
      end else begin
        where = $sformatf(
            "%0d cycles after its TLAST and %0d before the last LLR",
            decode.dispatch_cycle - tlast,
            last - decode.dispatch_cycle
        );
      end
      $display(
          "tb_top: perf_load_contention: %0s, hyp %0d (AL %0d) on engine %0d, dispatched %0s, first instruction %0d cycles after dispatch, dispatch to result %0d cycles, dispatch to record write %0s",
          variant, h, al, decode.engine, where, first_instr(decode), decode.latency(),
          record_delay(job, h, decode));
      base.check(decode.idle_engine, $sformatf("%0s: hyp %0d went to a busy engine", name, h));
      base.check(decode.code == HYP_DETECTED, $sformatf(
                 "%0s: hyp %0d result %0s, not a detection", name, h, decode.code.name()));
      if (landed) begin
        base.check(decode.dispatch_cycle > enable_cycle, $sformatf(
                   "%0s: hyp %0d dispatched before the engines were enabled", name, h));
      end else begin
        base.check(decode.dispatch_cycle < last, $sformatf(
                   "%0s: hyp %0d dispatched after the bank was filled", name, h));
      end
      base.check(decode.latency() <= LATENCY_LIMIT, $sformatf(
                 "%0s: hyp %0d took %0d cycles from dispatch to result, limit %0d",
                 name,
                 h,
                 decode.latency(),
                 LATENCY_LIMIT
                 ));
      if (decode.latency() > worst) worst = decode.latency();
    end
  endtask

  // Dispatch to the address handshake of the record's latest write. This is
  // reported only, the latency target is on the result.
  function string record_delay(fth_job job, int h, fth_perf_decode decode);
    bit [39:0] addr;
    addr = job.batch.desc.result_addr + 40'(RECORD_BYTES * h);
    if (!env.mem.commit_cycle.exists(addr[39:4])) return "not seen";
    return $sformatf("%0d cycles", env.mem.commit_cycle[addr[39:4]] - decode.dispatch_cycle);
  endfunction

  // First and last accepted beat of one candidate
  function int cand_beats(int seq, int cand, output longint first, output longint last);
    int count;
    count = 0;
    first = -1;
    last  = -1;
    foreach (env.llr.accepted[i]) begin
      if (fth_srch_ingest::user_seq(
              env.llr.accepted[i]
          ) != seq || fth_srch_ingest::user_cand(
              env.llr.accepted[i]
          ) != cand)
        continue;
      if (first < 0) first = env.llr.accept_cycle[i];
      last = env.llr.accept_cycle[i];
      count++;
    end
    return count;
  endfunction

  // INSTRUCTION SUPPLY IN THE THROUGHPUT RUN
  task t_supply();
    fth_job job;
    longint last;
    longint enable_cycle;
    base.check(STREAMS == 8, "perf_supply: the queue probe covers four engines of two frames");
    engine_bound_run("perf_supply", job, last, enable_cycle);
    base.check(first_waits == 64 && supply_cycles > 0, $sformatf(
               "perf_supply: probe saw %0d program starts and %0d supply cycles",
               first_waits,
               supply_cycles
               ));
    if (supply_cycles == 0 || first_waits == 0) return;
    $display(
        "tb_top: perf_supply: %0d stall cycles in %0d frame cycles with words to come (%0.2f %%), %0d cycles (%0.2f %%) with an empty queue",
        stall_cycles, supply_cycles, 100.0 * real'(stall_cycles) / real'(supply_cycles),
        empty_cycles, 100.0 * real'(empty_cycles) / real'(supply_cycles));
    $display(
        "tb_top: perf_supply: program request to first instruction %0d cycles on average, %0d at most",
        first_wait_sum / first_waits, first_wait_max);
  endtask
endclass

`undef FTH_PERF_SAMPLE
`undef FTH_PERF_PROG
