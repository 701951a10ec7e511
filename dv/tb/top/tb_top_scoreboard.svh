// ONE SEARCH JOB IN FLIGHT
class fth_job;
  fth_srch_batch batch;
  fth_batch_plan plan;
  int            buffer;
  longint        submit_cycle;

  // Writes seen in its result buffer
  int            beat_writes[int];  // by beat offset from RESULT_ADDR
  longint        last_resp_cycle;
  longint        first_record_cycle;  // first record write address handshake
  longint        last_record_cycle;  // last record write data beat
  longint        record_cycle[int];  // last data beat of each record, by hypothesis

  // Status
  bit            done;
  fth_beat_t     status;
  longint        status_cycle;

  // Job codes that a test made possible for a batch failing before acceptance
  fth_code_set_t early_codes;

  // Data of result beats whose write got an error response, by beat offset
  fth_beat_t     failed_writes[int];

  function new(fth_srch_batch batch, fth_batch_plan plan, int buffer);
    this.batch = batch;
    this.plan = plan;
    this.buffer = buffer;
    first_record_cycle = -1;
    last_record_cycle = -1;
  endfunction

  function bit in_region(bit [39:0] addr);
    return addr >= batch.desc.result_addr && addr < batch.desc.result_addr + 40'(RESULT_SPAN);
  endfunction
endclass

// SCOREBOARD
class fth_scoreboard;
  fth_axi_mem            mem;
  fth_llr_driver         llr;
  fth_srch_ingest        ingest;
  fth_dec_model          model;
  bit             [39:0] ssr_base;
  int                    ssr_entries;

  fth_job                jobs[int];  // open jobs by batch sequence number
  longint                status_writes;
  fth_job                finished                                         [$];

  // Counts
  int                    statuses;
  int                    records;
  int                    detections;
  int                    failures;
  int                    job_codes[int];
  int                    outcome_counts[int];

  function new(fth_axi_mem mem, fth_llr_driver llr);
    this.mem = mem;
    this.llr = llr;
    model = new();
    ingest = new();
  endfunction

  function void fail(string text);
    failures++;
    $display("scoreboard: FAIL %0s", text);
  endfunction

  // A reset abandons every open job and the ingest state
  function void reset();
    jobs.delete();
    status_writes = 0;
    ingest = new();
    mem.writes_done = {};
    llr.taken = llr.accepted.size();
    llr.presented_taken = llr.presented.size();
  endfunction

  function void add_job(fth_job job);
    jobs[job.batch.seq] = job;
    ingest.add_batch(job.batch);
  endfunction

  function int open_jobs();
    return jobs.num();
  endfunction

  // INPUT MONITORS
  // A beat ahead of the batch being filled ends that batch's ingest as soon as
  // it appears at the port, before it is accepted. The demodulator sends in
  // sequence order, so every beat of the earlier batch is in by then.
  function void drain_llr();
    while (llr.taken < llr.accepted.size()) begin
      ingest.beat(llr.accepted[llr.taken]);
      llr.taken++;
    end
    while (llr.presented_taken < llr.presented.size()) begin
      ingest.present(llr.presented[llr.presented_taken]);
      llr.presented_taken++;
    end
  endfunction

  function void drain_writes();
    while (mem.writes_done.size() != 0) begin
      fth_axi_burst burst;
      burst = mem.writes_done.pop_front();
      classify_write(burst);
    end
  endfunction

  function void classify_write(fth_axi_burst burst);
    for (int b = 0; b < burst.beats; b++) begin
      bit [39:0] addr;
      bit owned;
      addr = burst.beat_addr(b);
      if (addr >= ssr_base && addr < ssr_base + 40'(STATUS_BYTES * ssr_entries)) begin
        check_status_write(addr, burst.data[b]);
        continue;
      end
      owned = 1'b0;
      foreach (jobs[seq]) begin
        fth_job job;
        int offset;
        int hyp;
        job = jobs[seq];
        if (!job.in_region(addr)) continue;
        owned  = 1'b1;
        offset = int'(addr - job.batch.desc.result_addr) / 16;
        if (job.beat_writes.exists(offset)) job.beat_writes[offset]++;
        else job.beat_writes[offset] = 1;
        if (burst.resp.size() != 0 && burst.resp[0] != RESP_OKAY)
          job.failed_writes[offset] = burst.data[b];
        if (burst.resp_cycle > job.last_resp_cycle) job.last_resp_cycle = burst.resp_cycle;
        hyp = offset / 2;
        if (offset < 2 * job.batch.hyps.size()) begin
          if (job.first_record_cycle < 0 || burst.addr_cycle < job.first_record_cycle) begin
            job.first_record_cycle = burst.addr_cycle;
          end
          if (burst.data_cycle > job.last_record_cycle) job.last_record_cycle = burst.data_cycle;
          if (!job.record_cycle.exists(hyp) || burst.data_cycle > job.record_cycle[hyp])
            job.record_cycle[hyp] = burst.data_cycle;
        end
      end
      if (!owned)
        fail($sformatf("write to %h outside every open result buffer and the status ring", addr));
    end
  endfunction

  // The n-th status goes to slot n of the ring with the phase of its lap
  function void check_status_write(bit [39:0] addr, word_t entry);
    int slot;
    bit phase;
    slot  = int'(status_writes % ssr_entries);
    phase = ((status_writes / ssr_entries) % 2) == 0;
    if (addr != ssr_base + 40'(STATUS_BYTES * slot) || entry[8] != phase) begin
      fail($sformatf(
           "status %0d written at %h with phase %0d, expected %h with phase %0d",
           status_writes,
           addr,
           entry[8],
           ssr_base + 40'(STATUS_BYTES * slot),
           phase
           ));
    end
    status_writes++;
  endfunction

  // STATUS
  // Called by the host for each new status entry, in ring order.
  function void status(fth_beat_t entry, int slot, longint cycle);
    fth_job job;
    fth_srch_batch batch;
    int seq;
    string text;

    drain_llr();
    drain_writes();
    statuses++;
    if (entry[9] != JOB_SEARCH) begin
      fail($sformatf("encode status %h with no encode job", entry));
      return;
    end
    seq = int'(entry[47:32]);
    if (!jobs.exists(seq)) begin
      fail($sformatf("status %h for sequence %0d, which has no open job", entry, seq));
      return;
    end
    job = jobs[seq];
    batch = job.batch;
    job.done = 1'b1;
    job.status = entry;
    job.status_cycle = cycle;
    jobs.delete(seq);
    finished.push_back(job);

    // Records and summary
    if (job.early_codes[entry[13:10]]) batch.read_error = 1'b1;
    if (batch.accepted()) check_results(job);

    // Status fields
    if (job.early_codes[entry[13:10]]) begin
      fth_beat_t read_failed;
      read_failed = entry;
      read_failed[13:10] = JOB_AXI_ERROR;
      text = batch.check_status(read_failed);
    end else begin
      text = batch.check_status(entry);
    end
    if (text != "") fail($sformatf("seq %0d: %0s", seq, text));
    if (job_codes.exists(int'(entry[13:10]))) job_codes[int'(entry[13:10])]++;
    else job_codes[int'(entry[13:10])] = 1;

    // Writes of the job, and their order against the status write
    check_writes(job, slot);
  endfunction

  // A beat whose write failed is checked as the block sent it
  function fth_beat_t result_beat(fth_job job, int offset);
    if (job.failed_writes.exists(offset)) return job.failed_writes[offset];
    return mem.peek(job.batch.desc.result_addr + 40'(16 * offset));
  endfunction

  function void check_results(fth_job job);
    fth_srch_batch batch;
    fth_beat_t summary[$];
    string text;
    int beats;

    batch = job.batch;
    batch.decode(model);
    foreach (batch.hyps[h]) begin
      fth_beat_t beat0;
      fth_beat_t beat1;
      beat0 = result_beat(job, RECORD_BYTES / 16 * h);
      beat1 = result_beat(job, RECORD_BYTES / 16 * h + 1);
      text  = batch.check_record(h, beat0, beat1);
      if (text != "") fail($sformatf("seq %0d: %0s", batch.seq, text));
      records++;
      if (outcome_counts.exists(int'(batch.observed[h]))) outcome_counts[int'(batch.observed[h])]++;
      else outcome_counts[int'(batch.observed[h])] = 1;
    end
    text = batch.check_skips();
    if (text != "") fail($sformatf("seq %0d: %0s", batch.seq, text));
    detections += batch.detections();

    beats = 1 + (batch.detections() + SUMMARY_ENTRIES_PER_BEAT - 1) / SUMMARY_ENTRIES_PER_BEAT;
    for (int b = 0; b < beats; b++) begin
      summary.push_back(result_beat(job, SUMMARY_OFFSET / 16 + b));
    end
    text = batch.check_summary(summary);
    if (text != "") fail($sformatf("seq %0d: %0s", batch.seq, text));
  endfunction

  // Each record and summary beat written once, nothing else, all before the status
  function void check_writes(fth_job job, int slot);
    fth_srch_batch batch;
    int want[int];
    bit [39:0] status_addr;
    batch = job.batch;

    if (batch.accepted()) begin
      int beats;
      for (int b = 0; b < 2 * batch.hyps.size(); b++) want[b] = 1;
      beats = 1 + (batch.detections() + SUMMARY_ENTRIES_PER_BEAT - 1) / SUMMARY_ENTRIES_PER_BEAT;
      for (int b = 0; b < beats; b++) want[SUMMARY_OFFSET/16+b] = 1;
    end
    foreach (job.beat_writes[b]) begin
      if (!want.exists(b))
        fail($sformatf(
             "seq %0d: result beat %0d written %0d times, expected none",
             batch.seq,
             b,
             job.beat_writes[b]
             ));
    end
    foreach (want[b]) begin
      int count;
      count = job.beat_writes.exists(b) ? job.beat_writes[b] : 0;
      if (count != 1)
        fail($sformatf("seq %0d: result beat %0d written %0d times", batch.seq, b, count));
    end

    // Writes still open in the memory model at the status
    foreach (mem.aw_queue[i]) pending_write(job, mem.aw_queue[i]);
    foreach (mem.b_queue[i]) pending_write(job, mem.b_queue[i]);
    if (mem.b_current != null) pending_write(job, mem.b_current);
    status_addr = ssr_base + 40'(STATUS_BYTES * slot);
    if (mem.commit_cycle.exists(
            status_addr[39:4]
        ) && job.beat_writes.num() != 0 &&
            mem.commit_cycle[status_addr[39:4]] <= job.last_resp_cycle) begin
      fail($sformatf(
           "seq %0d: status address at cycle %0d, last result B at %0d",
           batch.seq,
           mem.commit_cycle[status_addr[39:4]],
           job.last_resp_cycle
           ));
    end
  endfunction

  function void pending_write(fth_job job, fth_axi_burst burst);
    if (job.in_region(burst.addr)) begin
      fail($sformatf(
           "seq %0d: status written before the B response of %0s", job.batch.seq, burst.describe()
           ));
    end
  endfunction

  function string counts();
    string text;
    text = $sformatf("%0d statuses, %0d records, %0d detections", statuses, records, detections);
    foreach (job_codes[c]) begin
      fth_job_code_e code;
      code = fth_job_code_e'(c);
      text = {text, $sformatf(", %0s %0d", code.name(), job_codes[c])};
    end
    foreach (outcome_counts[c]) begin
      fth_hyp_code_e code;
      code = fth_hyp_code_e'(c);
      text = {text, $sformatf(", %0s %0d", code.name(), outcome_counts[c])};
    end
    return text;
  endfunction

  function void clear_counts();
    statuses = 0;
    records = 0;
    detections = 0;
    job_codes.delete();
    outcome_counts.delete();
    finished = {};
  endfunction
endclass
