// WRITE IN FLIGHT
class tb_write;
  fth_wr_req_t req;
  tb_batch batch;
  int hyp;  // -1 for the summary
  tb_beat_t data[$];
  bit [1:0] resp;
endclass

// FTH_LLR EVENT
class tb_llr_event;
  longint due;
  int bank;
  int cand;
  tb_event_e kind;
endclass

// ENGINE FRAME
class tb_frame;
  bit busy;
  tb_batch batch;
  tb_hyp hyp;
  longint due;
  longint age;
  fth_hyp_code_e code;
  bit corr;
  bit load_done;
  bit early;  // a flushed frame that need not wait for its load
  bit requeue;  // answered with a requeue result
endclass

// ENVIRONMENT
// Stand-ins for fth_dma, fth_llr, fth_frz, four engines and the error log.
// Every handshake is decided from the values just before a rising edge:
// inputs are driven at the falling edge and outputs sampled half a period
// later.
class tb_env;
  tb_srch_vif vif;
  tb_rng rng;
  longint cycle;
  int errors;
  int checks;

  // Flow knobs, in percent
  int hdr_pct = 60;
  int beat_pct = 70;
  int wr_req_pct = 70;
  int wr_data_pct = 70;
  int done_delay_max = 24;
  int stat_pct = 70;
  int batch_ready_pct = 80;
  int log_pct = 60;
  int cmp_ready_pct = 90;
  int cmp_err_pct = 0;
  int miss_low = 20;
  int miss_high = 120;
  int load_ready_pct = 70;
  int end_delay_max = 6;
  int load_min = 4;
  int load_max = 40;
  int early_pct = 0;
  int frz_slots = NUM_PROG_SLOTS;

  // fth_dma
  tb_batch hdr_q[$];
  fth_cand_beat_t beat_q[$];
  tb_batch llr_expect[$];
  tb_batch open_batches[int];
  tb_batch finished[$];
  int next_seq;
  int next_id;
  tb_write wr_q[$];
  tb_beat_t data_early[$];
  fth_wr_done_t done_q[$];
  longint done_due[$];
  bit hdr_shown;
  bit beat_shown;

  // fth_llr
  tb_batch bank_batch[NUM_BANKS];
  bit bank_bound[NUM_BANKS];
  bit bank_closed[NUM_BANKS];
  bit bank_walked[NUM_BANKS];
  bit bank_end_sent[NUM_BANKS];
  longint bank_end_due[NUM_BANKS];
  tb_llr_event events[$];

  // fth_frz
  int frz_uses[NUM_PROG_SLOTS];
  bit frz_has[NUM_PROG_SLOTS];
  fth_compile_req_t frz_key[NUM_PROG_SLOTS];
  bit cmp_busy;
  longint cmp_due;
  bit cmp_answer_err;
  int cmp_answer_slot;
  int compiles;
  int refusals;

  // Engines
  tb_frame frames[MAX_ENGINES][NUM_FRAMES];
  int load_q[MAX_ENGINES][$];  // frames waiting to load
  bit load_busy[MAX_ENGINES];
  tb_hyp load_hyp[MAX_ENGINES];
  tb_batch load_batch[MAX_ENGINES];
  longint load_due[MAX_ENGINES];
  int res_frame[MAX_ENGINES];
  bit [MAX_ENGINES-1:0] engine_en;
  bit [MAX_ENGINES-1:0] engine_quar;
  int dispatches;
  int fastest_dispatch = 1000000;  // cycles from a candidate event
  int second_frame_dispatches;
  int flushes;
  int requeues;
  int both_requeued;  // engines whose two frames were requeued together
  int requeue_delay_max = 60;  // a requeue answer comes this early at most
  int record_requests;
  int most_records_ahead;  // other records between a result and its own record
  int results_waited;  // results whose record came after other records

  // Host abort raised in the cycle of a dispatch of the given slot, or of
  // any slot for -2, and the cycles in which that happened
  int abort_on_dispatch = -1;
  longint abort_dispatch_cycles[$];

  // Outcome and status counts over the run
  int outcome_count[16];
  int status_count[16];

  // Error log
  fth_log_word_t logs[$];
  fth_log_word_t logs_expected[$];

  // Host abort in the next cycle, reset cycles left
  bit abort_pending;
  int rst_cycles;
  bit rst_seen;
  int first_takes;
  bit [NUM_AL-1:0][PM_W-1:0] threshold;

  function new(tb_srch_vif vif, int seed);
    this.vif = vif;
    rng = new(64'(seed));
    engine_en = '1;
    engine_quar = '0;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) frames[e][f] = new();
    end
    for (int l = 0; l < NUM_AL; l++) threshold[l] = PM_W'(rng.range(100, PM_MAX));
    clear();
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR cycle %0d: %0s", cycle, text);
  endfunction

  function void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // Model state back to reset
  function void clear();
    hdr_q = {};
    beat_q = {};
    llr_expect = {};
    open_batches.delete();
    wr_q = {};
    data_early = {};
    done_q = {};
    done_due = {};
    events = {};
    next_seq = 0;
    hdr_shown = 1'b0;
    beat_shown = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_batch[b] = null;
      bank_bound[b] = 1'b0;
      bank_closed[b] = 1'b0;
      bank_walked[b] = 1'b0;
      bank_end_sent[b] = 1'b0;
      bank_end_due[b] = -1;
    end
    for (int s = 0; s < NUM_PROG_SLOTS; s++) begin
      frz_uses[s] = 0;
      frz_has[s]  = 1'b0;
    end
    cmp_busy = 1'b0;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) frames[e][f].busy = 1'b0;
      load_q[e] = {};
      load_busy[e] = 1'b0;
      res_frame[e] = -1;
    end
    logs = {};
    logs_expected = {};
    abort_pending = 1'b0;
  endfunction

  // Reset for the given cycles, with the models cleared
  function void reset_for(int count);
    clear();
    rst_cycles = count;
  endfunction

  // SUBMISSION
  function void submit(tb_batch b);
    b.id = next_id++;
    b.seq = next_seq;
    b.ring_idx = next_seq % RING_ENTRIES;
    next_seq = (next_seq + 1) % 65536;
    if (b.hyps.size() == 0 && b.table_count() > 0) b.expand();
    hdr_q.push_back(b);
  endfunction

  function fth_srch_job_t header(tb_batch b);
    fth_srch_job_t job;
    job = '0;
    job.desc.cand_count = b.cand_count;
    job.desc.cand_et = b.cand_et;
    job.desc.size_valid = b.size_valid;
    job.desc.rnti_valid = b.rnti_valid;
    job.desc.deadline = b.deadline;
    for (int s = 0; s < MAX_SIZES; s++) begin
      job.desc.a[s] = b.a[s];
      job.desc.rnti_mask[s] = b.rnti_mask[s];
    end
    for (int r = 0; r < MAX_RNTIS; r++) job.desc.rnti[r] = b.rnti[r];
    job.desc.cand_addr = b.cand_addr;
    job.desc.result_addr = b.result_addr;
    job.ring_idx = 8'(b.ring_idx);
    job.seq = 16'(b.seq);
    job.axi_err = b.axi_err;
    job.cand_beats = '0;
    if (!b.axi_err && b.cand_count >= 1 && b.cand_count <= 64 && b.cand_addr[3:0] == 0) begin
      job.cand_beats = RD_BEAT_W'((int'(b.cand_count) + 7) / 8);
    end
    return job;
  endfunction

  function void queue_beats(tb_batch b, int count);
    for (int i = 0; i < count; i++) begin
      fth_cand_beat_t beat;
      beat = '0;
      for (int k = 0; k < CANDS_PER_BEAT; k++) begin
        int c;
        c = CANDS_PER_BEAT * i + k;
        beat.entry[k] = (c < b.table_entries.size()) ? b.table_entries[c] : 16'(rng.next());
      end
      beat.last = (i == count - 1);
      beat.mem_err = (i == b.mem_err_beat);
      beat_q.push_back(beat);
    end
  endfunction

  // DRIVE
  function void drive();
    vif.rst_n = (rst_cycles == 0);
    if (rst_cycles > 0) begin
      rst_cycles--;
      hdr_shown  = 1'b0;
      beat_shown = 1'b0;
    end
    vif.srch_abort  = abort_pending;
    abort_pending   = 1'b0;
    vif.engine_en   = engine_en;
    vif.engine_quar = engine_quar;
    vif.threshold   = threshold;
    drive_dma();
    drive_llr();
    drive_frz();
    drive_engines();
    vif.log_ready = rng.chance(log_pct);
  endfunction

  function void drive_dma();
    // Headers and candidate beats, held while shown
    if (!hdr_shown && hdr_q.size() != 0 && vif.rst_n && (rng.chance(hdr_pct) || rst_seen)) begin
      hdr_shown = 1'b1;
    end
    vif.sjob_valid = hdr_shown;
    vif.sjob = hdr_shown ? header(hdr_q[0]) : '0;
    if (!beat_shown && beat_q.size() != 0 && vif.rst_n && rng.chance(beat_pct)) beat_shown = 1'b1;
    vif.scand_valid = beat_shown;
    vif.scand = beat_shown ? beat_q[0] : '0;

    vif.swr_req_ready = rng.chance(wr_req_pct);
    vif.swr_data_ready = rng.chance(wr_data_pct);
    vif.sstat_ready = rng.chance(stat_pct);
    vif.swr_done_valid = 1'b0;
    vif.swr_done = '0;
    if (done_q.size() != 0 && done_due[0] <= cycle) begin
      vif.swr_done_valid = 1'b1;
      vif.swr_done = done_q[0];
    end
  endfunction

  function void drive_llr();
    vif.batch_ready = rng.chance(batch_ready_pct);
    vif.cand_valid = 1'b0;
    vif.cand = '0;
    vif.end_valid = 1'b0;
    vif.end_bank = '0;
    if (events.size() != 0 && events[0].due <= cycle) begin
      tb_llr_event ev;
      ev = events[0];
      vif.cand_valid = 1'b1;
      vif.cand.bank = BANK_W'(ev.bank);
      vif.cand.slot = SLOT_W'(ev.bank);
      vif.cand.cand = CAND_W'(ev.cand);
      case (ev.kind)
        EV_OK:   vif.cand.status = CAND_OK;
        EV_MEM:  vif.cand.status = CAND_MEM_ERROR;
        default: vif.cand.status = CAND_LLR_ERROR;
      endcase
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_bound[b] && !bank_end_sent[b] && bank_end_due[b] >= 0 &&
            bank_end_due[b] <= cycle && !bank_has_events(
                b
            ) && !vif.end_valid) begin
          vif.end_valid = 1'b1;
          vif.end_bank  = BANK_W'(b);
        end
      end
    end
    for (int e = 0; e < MAX_ENGINES; e++) begin
      vif.load_req_ready[e] = rng.chance(load_ready_pct);
      vif.load_last[e] = load_busy[e] && load_due[e] <= cycle;
    end
  endfunction

  function void drive_frz();
    vif.cmp_ready = !cmp_busy && rng.chance(cmp_ready_pct);
    vif.cmp_done_valid = 1'b0;
    vif.cmp_err = 1'b0;
    vif.cmp_slot = '0;
    if (cmp_busy && cmp_due <= cycle) begin
      vif.cmp_done_valid = 1'b1;
      vif.cmp_err = cmp_answer_err;
      vif.cmp_slot = cmp_answer_err ? PROG_SLOT_W'(rng.range(0, 15)) :
          PROG_SLOT_W'(cmp_answer_slot);
    end
  endfunction

  function void drive_engines();
    for (int e = 0; e < MAX_ENGINES; e++) begin
      bit free;
      free = 1'b0;
      for (int f = 0; f < NUM_FRAMES; f++) begin
        vif.frame_busy[e][f] = frames[e][f].busy;
        if (!frames[e][f].busy) free = 1'b1;
      end
      vif.disp_ready[e] = free;

      // Loads, one at a time for each engine
      vif.load_req_valid[e] = 1'b0;
      vif.load_req_bank[e] = '0;
      if (!load_busy[e] && load_q[e].size() != 0) begin
        tb_frame frame;
        frame = frames[e][load_q[e][0]];
        vif.load_req_valid[e] = 1'b1;
        vif.load_req_bank[e] = BANK_W'(frame.batch.slot);
      end

      // Results, the older finished frame first, held until taken
      if (res_frame[e] < 0) begin
        longint best;
        best = -1;
        for (int f = 0; f < NUM_FRAMES; f++) begin
          tb_frame frame;
          frame = frames[e][f];
          if (frame.busy && (frame.load_done || frame.early) && frame.due <= cycle &&
              (best < 0 || frame.age < best)) begin
            best = frame.age;
            res_frame[e] = f;
          end
        end
      end
      vif.res_valid[e] = (res_frame[e] >= 0);
      vif.res[e] = '0;
      if (res_frame[e] >= 0) begin
        tb_frame frame;
        frame = frames[e][res_frame[e]];
        vif.res[e].slot = SLOT_W'(frame.batch.slot);
        vif.res[e].hyp = HYP_W'(frame.hyp.index);
        vif.res[e].code = frame.code;
        vif.res[e].k = K_W'(frame.hyp.k);
        vif.res[e].err_corr = frame.corr;
        vif.res[e].requeue = frame.requeue;
        if (has_payload(frame.code) && !frame.requeue) begin
          vif.res[e].rnti_idx = RNTI_IDX_W'(frame.hyp.rnti_idx);
          vif.res[e].metric = PM_W'(frame.hyp.metric);
          vif.res[e].bits = frame.hyp.cbits();
        end
      end
    end
  endfunction

  function bit bank_has_events(int bank);
    foreach (events[i]) if (events[i].bank == bank) return 1'b1;
    return 1'b0;
  endfunction

  function void add_event(longint due, int bank, int cand, tb_event_e kind);
    tb_llr_event ev;
    int pos;
    ev = new();
    ev.due = due;
    ev.bank = bank;
    ev.cand = cand;
    ev.kind = kind;
    pos = events.size();
    while (pos > 0 && events[pos-1].due > due) pos--;
    events.insert(pos, ev);
  endfunction

  // SAMPLE
  function void sample ();
    cycle++;
    if (!vif.rst_n) begin
      check_reset_quiet();
      rst_seen = 1'b1;
      return;
    end

    // First cycle after a reset: a header shown now must be taken now
    if (rst_seen && vif.sjob_valid) begin
      first_takes++;
      check(vif.sjob_ready, "header not taken in the first cycle after reset");
    end
    rst_seen = 1'b0;
    sample_dma();
    sample_llr();
    sample_frz();
    sample_engines();
    if (vif.log_valid && vif.log_ready) logs.push_back(vif.log_word);
    if (vif.srch_abort) begin
      foreach (open_batches[seq]) begin
        tb_batch b;
        b = open_batches[seq];
        if (b.accepted() && !b.status_seen && b.bound) begin
          b.abort_seen  = 1'b1;
          b.abort_cycle = cycle;
        end else if (b.accepted() && !b.status_seen) begin
          b.abort_maybe = 1'b1;
        end
      end
    end
  endfunction

  function void check_reset_quiet();
    if (vif.sjob_ready || vif.scand_ready || vif.swr_req_valid || vif.swr_data_valid ||
        vif.sstat_valid || vif.batch_valid || vif.close_valid || vif.release_valid ||
        vif.cmp_valid || vif.prog_release_valid || vif.disp_valid != '0 || vif.res_ready != '0 ||
        vif.flush_valid || vif.log_valid) begin
      error("a port moves while reset is asserted");
    end
  endfunction

  function void sample_dma();
    // Header taken
    if (vif.sjob_valid && vif.sjob_ready) begin
      tb_batch b;
      fth_srch_job_t job;
      b = hdr_q.pop_front();
      job = header(b);
      b.header_cycle = cycle;
      open_batches[b.seq] = b;
      llr_expect.push_back(b);
      queue_beats(b, int'(job.cand_beats));
      hdr_shown = 1'b0;
    end
    if (vif.scand_valid && vif.scand_ready) begin
      void'(beat_q.pop_front());
      beat_shown = 1'b0;
    end

    // Write requests and data
    if (vif.swr_req_valid && vif.swr_req_ready) write_request(vif.swr_req);
    if (vif.swr_data_valid && vif.swr_data_ready) write_data(vif.swr_data);
    if (vif.swr_done_valid) begin
      tb_batch b;
      void'(done_q.pop_front());
      void'(done_due.pop_front());
      if (open_batches.exists(int'(vif.swr_done.job.seq))) begin
        b = open_batches[int'(vif.swr_done.job.seq)];
        b.writes_open--;
      end
    end

    // Status
    if (vif.sstat_valid && vif.sstat_ready) status(vif.sstat);
  endfunction

  function void write_request(fth_wr_req_t req);
    tb_write w;
    tb_batch b;
    longint  offset;
    w = new();
    w.req = req;
    w.hyp = -2;
    if (!open_batches.exists(int'(req.job.seq))) begin
      error($sformatf("write for sequence %0d, which has no open batch", req.job.seq));
      return;
    end
    b = open_batches[int'(req.job.seq)];
    w.batch = b;
    check(b.accepted(), $sformatf("%0s: write for a batch that failed validation", b.describe()));
    check(int'(req.job.slot) == b.slot, $sformatf(
          "%0s: write tagged with slot %0d", b.describe(), req.job.slot));
    offset = longint'(req.addr) - longint'(b.result_addr);
    if (offset == longint'(SUMMARY_BYTES)) begin
      w.hyp = -1;
      b.summaries++;
      b.summary_after_records = 1'b1;
      foreach (b.hyps[h]) if (b.hyps[h].records == 0) b.summary_after_records = 1'b0;
      check(int'(req.len) == (b.detections() + 3) / 4, $sformatf(
            "%0s: summary of %0d beats for %0d detections",
            b.describe(),
            int'(req.len) + 1,
            b.detections()
            ));
      w.resp = b.sum_err ? AXI_SLVERR : AXI_OKAY;
    end else if (offset >= 0 && offset < 32 * b.hyps.size() && offset % 32 == 0) begin
      w.hyp = int'(offset / 32);
      check(int'(req.len) == 1, $sformatf("%0s: record of %0d beats", b.describe(), req.len + 1));
      check(int'(req.job.hyp) == w.hyp, $sformatf(
            "%0s: record of hyp %0d tagged %0d", b.describe(), w.hyp, req.job.hyp));
      b.hyps[w.hyp].records++;
      b.hyps[w.hyp].req_cycle = cycle;
      if (b.hyps[w.hyp].dispatched && b.hyps[w.hyp].returned) begin
        int ahead;
        ahead = record_requests - b.hyps[w.hyp].ret_records;
        if (ahead > most_records_ahead) most_records_ahead = ahead;
        if (ahead > 0) results_waited++;
        check(ahead <= MAX_ENGINES, $sformatf(
              "%0s: record of hyp %0d after %0d other records", b.describe(), w.hyp, ahead));
      end
      record_requests++;
      check(b.hyps[w.hyp].records == 1, $sformatf(
            "%0s: second record for hyp %0d", b.describe(), w.hyp));
      w.resp = (w.hyp == b.wr_err_hyp) ? AXI_DECERR : AXI_OKAY;
    end else begin
      error($sformatf("%0s: write to offset %0d", b.describe(), offset));
    end
    if (w.resp != AXI_OKAY) b.write_failed = 1'b1;
    b.writes_open++;
    wr_q.push_back(w);
    repeat (data_early.size()) write_data(data_early.pop_front());
  endfunction

  function void write_data(tb_beat_t data);
    tb_write w;
    int index;
    index = -1;
    foreach (wr_q[i]) begin
      if (wr_q[i].data.size() < int'(wr_q[i].req.len) + 1) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      data_early.push_back(data);
      return;
    end
    w = wr_q[index];
    w.data.push_back(data);
    if (w.data.size() == int'(w.req.len) + 1) begin
      fth_wr_done_t done;
      longint due;
      if (w.hyp >= 0) begin
        w.batch.hyps[w.hyp].rec0 = w.data[0];
        w.batch.hyps[w.hyp].rec1 = w.data[1];
      end else if (w.hyp == -1) begin
        w.batch.summary = w.data;
      end
      done.job = w.req.job;
      done.resp = w.resp;
      due = cycle + longint'(rng.range(1, done_delay_max));
      if (done_due.size() != 0 && done_due[$] > due) due = done_due[$];
      done_q.push_back(done);
      done_due.push_back(due);
      wr_q.delete(index);
    end
  endfunction

  // STATUS AND RESULT CHECKS
  function void status(fth_status_t st);
    tb_batch b;
    if (!open_batches.exists(int'(st.seq_tag))) begin
      error($sformatf("status for sequence %0d, which has no open batch", st.seq_tag));
      return;
    end
    b = open_batches[int'(st.seq_tag)];
    b.status_seen = 1'b1;
    b.status = st;
    status_count[int'(st.code)]++;
    foreach (b.hyps[h]) if (b.hyps[h].records != 0) outcome_count[int'(b.hyps[h].rec0[3:0])]++;
    b.status_cycle = cycle;
    checks++;
    check(int'(st.ring_idx) == b.ring_idx, $sformatf(
          "%0s: status ring index %0d", b.describe(), st.ring_idx));
    check(st.job_type == JOB_SEARCH, "status job type");
    check(st.rsvd == 0 && st.rsvd_0 == 0 && st.rsvd_1 == 0 && st.rsvd_2 == 0 && st.rsvd_3 == 0,
          "status reserved bits");
    check(longint'(st.cycles) <= cycle - b.header_cycle, $sformatf(
          "%0s: status claims %0d cycles, %0d since the header",
          b.describe(),
          st.cycles,
          cycle - b.header_cycle
          ));

    if (!b.accepted()) begin
      check(st.code == b.fail_code(), $sformatf(
            "%0s: status %0s, expected %0s", b.describe(), st.code.name(), b.fail_code().name()));
      check(st.detections == 0 && st.hyp_errors == 0, "failed batch with counts");
      check(b.summaries == 0, "failed batch with a summary");
      foreach (b.hyps[h]) check(b.hyps[h].records == 0, "failed batch with a record");
      foreach (b.hyps[h]) check(!b.hyps[h].dispatched, "failed batch with a dispatch");
      check(!b.bound, "failed batch bound to a bank");
      if (b.fail_code() == JOB_MEM_ERROR && !b.axi_err) begin
        fth_log_word_t word;
        word = '0;
        word.kind = LOG_ECC;
        word.seq = 16'(b.seq);
        logs_expected.push_back(word);
      end
    end else begin
      check_accepted(b, st);
    end
    open_batches.delete(b.seq);
    finished.push_back(b);
  endfunction

  function void check_accepted(tb_batch b, fth_status_t st);
    tb_beat_t summary[$];
    bit [15:0] allowed;
    string text;

    check(b.writes_open == 0, $sformatf(
          "%0s: status with %0d writes awaiting B", b.describe(), b.writes_open));
    check(b.summaries == 1, $sformatf("%0s: %0d summaries", b.describe(), b.summaries));
    check(b.summary_after_records, $sformatf("%0s: summary before every record", b.describe()));

    // Records
    foreach (b.hyps[h]) begin
      tb_hyp hyp;
      tb_beat_t want0;
      tb_beat_t want1;
      hyp = b.hyps[h];
      if (hyp.records != 1) begin
        error($sformatf("%0s: %0s has %0d records", b.describe(), hyp.describe(), hyp.records));
        continue;
      end
      if (hyp.rec0[3:0] > HYP_PROG_ERROR) begin
        error($sformatf("%0s: %0s outcome %0d", b.describe(), hyp.describe(), hyp.rec0[3:0]));
        continue;
      end
      text = b.check_outcome(h, fth_hyp_code_e'(hyp.rec0[3:0]));
      check(text == "", {b.describe(), ": ", text});
      b.build_record(h, want0, want1);
      check(want0 == hyp.rec0 && want1 == hyp.rec1, $sformatf(
            "%0s: %0s record %h_%h, expected %h_%h",
            b.describe(),
            hyp.describe(),
            hyp.rec1,
            hyp.rec0,
            want1,
            want0
            ));
      if (fth_hyp_code_e'(hyp.rec0[3:0]) inside {HYP_MEM_ERROR, HYP_ENGINE_ERROR, HYP_PROG_ERROR}) begin
        fth_log_word_t word;
        word = '0;
        word.kind = (hyp.rec0[3:0] == HYP_ENGINE_ERROR) ? LOG_WDOG : LOG_ECC;
        word.engine = hyp.dispatched ? ENGINE_W'(hyp.engine) : '0;
        word.hyp = HYP_W'(h);
        word.slot = SLOT_W'(b.slot);
        word.seq = 16'(b.seq);
        logs_expected.push_back(word);
      end
    end

    // Summary
    b.build_summary(summary);
    check(b.summary.size() == summary.size(), $sformatf(
          "%0s: summary of %0d beats, expected %0d", b.describe(), b.summary.size(), summary.size()
          ));
    foreach (summary[i]) begin
      if (i < b.summary.size()) begin
        check(b.summary[i] == summary[i], $sformatf(
              "%0s: summary beat %0d %h, expected %h", b.describe(), i, b.summary[i], summary[i]));
      end
    end

    // Status
    check(int'(st.detections) == b.detections(), $sformatf(
          "%0s: status detections %0d, records %0d", b.describe(), st.detections, b.detections()));
    check(int'(st.hyp_errors) == b.error_outcomes(), $sformatf(
          "%0s: status errors %0d, records %0d", b.describe(), st.hyp_errors, b.error_outcomes()));
    allowed = '0;
    if (b.write_failed) allowed[int'(JOB_AXI_ERROR)] = 1'b1;
    else begin
      if (!b.any_aborted())
        allowed[(b.error_outcomes()!=0)?int'(JOB_HYP_ERRORS) : int'(JOB_OK)] = 1'b1;
      if (b.abort_seen || b.abort_maybe) allowed[int'(JOB_ABORTED)] = 1'b1;
      if (b.deadline != 0 && st.cycles >= b.deadline) allowed[int'(JOB_DEADLINE)] = 1'b1;
    end
    check(allowed[int'(st.code)], $sformatf(
          "%0s: status %0s, allowed %b", b.describe(), st.code.name(), allowed));
  endfunction

  // FTH_LLR
  function void sample_llr();
    if (vif.batch_valid && vif.batch_ready) llr_outcome(vif.batch);
    if (vif.cand_valid) begin
      tb_batch b;
      tb_llr_event ev;
      ev = events.pop_front();
      b = bank_batch[ev.bank];
      b.event_seen[ev.cand] = 1'b1;
      b.seen_event[ev.cand] = (ev.kind == EV_WALK) ? EV_LLR : ev.kind;
      b.event_cycle[ev.cand] = cycle;
    end
    if (vif.end_valid) bank_end_sent[vif.end_bank] = 1'b1;
    if (vif.close_valid) llr_close(int'(vif.close_bank));
    if (vif.release_valid) llr_release(int'(vif.release_bank));

    // Walk over missing candidates when the batch's ingest ends
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tb_batch b;
      b = bank_batch[bank];
      if (bank_bound[bank] && !bank_closed[bank] && !bank_walked[bank] && b.walk_delay > 0 &&
          cycle >= b.bind_cycle + longint'(b.walk_delay)) begin
        bank_walked[bank] = 1'b1;
        foreach (b.cand_event[c]) begin
          if (b.cand_event[c] == EV_WALK) add_event(cycle + 1 + longint'(c), bank, c, EV_WALK);
        end
        bank_end_due[bank] = cycle + 2 + longint'(b.cand_event.size());
      end
    end
  endfunction

  function void llr_outcome(fth_llr_batch_t out);
    tb_batch b;
    if (llr_expect.size() == 0) begin
      error("batch outcome with no batch pending");
      return;
    end
    b = llr_expect.pop_front();
    check(int'(out.seq) == b.seq, $sformatf("outcome for sequence %0d, expected %0d", out.seq, b.seq
          ));
    check(out.bound == b.accepted(), $sformatf("%0s: outcome bound %0d", b.describe(), out.bound));
    if (!out.bound || !b.accepted()) return;
    check(out.bank == BANK_W'(out.slot), "bank differs from slot");
    check(!bank_bound[out.bank], $sformatf("%0s: bank %0d bound twice", b.describe(), out.bank));
    check(int'(out.cand_count) == int'(b.cand_count), $sformatf(
          "%0s: outcome with %0d candidates", b.describe(), out.cand_count));
    for (int c = 0; c < b.table_count(); c++) begin
      check(int'(out.al[c]) == b.entry_al(c), $sformatf(
            "%0s: level of candidate %0d", b.describe(), c));
    end
    b.slot = int'(out.slot);
    b.bound = 1'b1;
    b.bind_cycle = cycle;
    bank_batch[out.bank] = b;
    bank_bound[out.bank] = 1'b1;
    bank_closed[out.bank] = 1'b0;
    bank_walked[out.bank] = 1'b0;
    bank_end_sent[out.bank] = 1'b0;
    bank_end_due[out.bank] = -1;
    foreach (b.cand_event[c]) begin
      if (b.cand_event[c] != EV_WALK) begin
        add_event(cycle + 1 + longint'(b.cand_delay[c]), int'(out.bank), c, b.cand_event[c]);
      end
    end
  endfunction

  // After a close, events not yet sent may be lost or still arrive.
  function void llr_close(int bank);
    check(bank_bound[bank], $sformatf("close of unbound bank %0d", bank));
    if (!bank_bound[bank] || bank_closed[bank]) return;
    bank_closed[bank] = 1'b1;
    for (int i = events.size() - 1; i >= 0; i--) begin
      if (events[i].bank == bank && (events[i].kind == EV_WALK || rng.chance(50))) events.delete(i);
    end
    if (bank_end_due[bank] < 0) bank_end_due[bank] = cycle + longint'(rng.range(1, end_delay_max));
  endfunction

  function void llr_release(int bank);
    check(bank_bound[bank] && bank_end_sent[bank], $sformatf(
          "bank %0d released before its end event", bank));
    for (int e = 0; e < MAX_ENGINES; e++) begin
      if (load_busy[e] && load_batch[e].slot == bank) begin
        error($sformatf("bank %0d released during a load of engine %0d", bank, e));
      end
      if (vif.load_req_valid[e] && int'(vif.load_req_bank[e]) == bank) begin
        error($sformatf("bank %0d released with a load request of engine %0d", bank, e));
      end
    end
    bank_bound[bank] = 1'b0;
    bank_batch[bank] = null;
  endfunction

  // FTH_FRZ
  function void sample_frz();
    if (vif.cmp_valid && vif.cmp_ready) compile(vif.cmp, int'(vif.cmp_uses));
    if (vif.cmp_done_valid) cmp_busy = 1'b0;
    if (vif.prog_release_valid) begin
      int slot;
      slot = int'(vif.prog_release_slot);
      check(int'(vif.prog_release_count) >= 1 && frz_uses[slot] >= int'(vif.prog_release_count),
            $sformatf(
            "release of %0d uses from slot %0d holding %0d",
            vif.prog_release_count,
            slot,
            frz_uses[slot]
            ));
      frz_uses[slot] -= int'(vif.prog_release_count);
    end
  endfunction

  function bit same_key(fth_compile_req_t x, fth_compile_req_t y);
    if (x.n_log != y.n_log || x.k != y.k || x.mode != y.mode) return 1'b0;
    return x.mode == RM_REPEAT || x.e == y.e;
  endfunction

  function void compile(fth_compile_req_t req, int uses);
    int slot;
    compiles++;
    check(uses >= 1 && uses <= 64, $sformatf("compile with %0d uses", uses));
    cmp_busy = 1'b1;
    cmp_answer_err = 1'b0;
    slot = -1;
    for (int s = 0; s < frz_slots; s++) if (frz_has[s] && same_key(frz_key[s], req)) slot = s;
    if (slot >= 0) begin
      cmp_due = cycle + 2;
    end else begin
      for (int s = 0; s < frz_slots; s++) if (slot < 0 && frz_uses[s] == 0) slot = s;
      cmp_due = cycle + longint'(rng.range(miss_low, miss_high));
    end
    if (slot < 0 || rng.chance(cmp_err_pct)) begin
      refusals++;
      cmp_answer_err = 1'b1;
      return;
    end
    frz_has[slot] = 1'b1;
    frz_key[slot] = req;
    frz_uses[slot] += uses;
    cmp_answer_slot = slot;
  endfunction

  // ENGINES
  function void sample_engines();
    int chosen;
    chosen = -1;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      if (vif.disp_valid[e]) begin
        check(chosen < 0, "dispatch to two engines");
        chosen = e;
      end
    end
    if (chosen >= 0) begin
      check(vif.disp_ready[chosen], $sformatf("dispatch to engine %0d with no free frame", chosen));
      if (vif.disp_ready[chosen]) dispatch(chosen, vif.disp);
    end

    for (int e = 0; e < MAX_ENGINES; e++) begin
      // Loads
      if (vif.load_req_valid[e] && vif.load_req_ready[e]) begin
        tb_frame frame;
        frame = frames[e][load_q[e].pop_front()];
        load_busy[e] = 1'b1;
        load_hyp[e] = frame.hyp;
        load_batch[e] = frame.batch;
        load_due[e] = cycle + longint'(rng.range(load_min, load_max));
      end else if (vif.load_last[e]) begin
        load_busy[e] = 1'b0;
        for (int f = 0; f < NUM_FRAMES; f++) begin
          if (frames[e][f].busy && frames[e][f].hyp == load_hyp[e]) frames[e][f].load_done = 1'b1;
        end
      end

      // Results. A requeue result leaves the hypothesis undispatched.
      if (vif.res_valid[e] && vif.res_ready[e]) begin
        tb_frame frame;
        frame = frames[e][res_frame[e]];
        if (frame.requeue) begin
          tb_frame other;
          other = frames[e][1-res_frame[e]];
          requeues++;
          if (other.busy && other.requeue) both_requeued++;
          frame.hyp.requeues++;
          frame.hyp.dispatched = 1'b0;
          frame.hyp.returned = 1'b0;
        end else begin
          frame.hyp.returned  = 1'b1;
          frame.hyp.ret_cycle = cycle;
          frame.hyp.ret_records = record_requests;
          frame.hyp.ret_code  = frame.code;
          frame.hyp.ret_corr  = frame.corr;
        end
        frame.busy = 1'b0;
        for (int i = load_q[e].size() - 1; i >= 0; i--) begin
          if (load_q[e][i] == res_frame[e]) load_q[e].delete(i);
        end
        res_frame[e] = -1;
      end
    end

    // Like fth_pe, a flush ends only the frames that were busy before this
    // cycle, so a frame taken in the flush cycle runs on.
    if (vif.flush_valid) begin
      flushes++;
      for (int e = 0; e < MAX_ENGINES; e++) begin
        for (int f = 0; f < NUM_FRAMES; f++) begin
          tb_frame frame;
          frame = frames[e][f];
          if (frame.busy && frame.age < cycle && frame.batch.slot == int'(vif.flush_slot) &&
              res_frame[e] != f) begin
            longint due;
            frame.batch.flushed = 1'b1;
            frame.code = HYP_ABORTED;
            frame.corr = 1'b0;
            frame.requeue = 1'b0;
            frame.early = rng.chance(early_pct);
            due = cycle + longint'(rng.range(1, 20));
            if (due < frame.due) frame.due = due;
          end
        end
      end
    end
  endfunction

  function void dispatch(int e, fth_dispatch_t disp);
    tb_batch b;
    tb_hyp h;
    int f;
    int slot;
    fth_compile_req_t key;

    dispatches++;
    check(engine_en[e] && !engine_quar[e], $sformatf(
          "dispatch to engine %0d, disabled or quarantined", e));
    if (frames[e][0].busy || frames[e][1].busy) begin
      second_frame_dispatches++;
      for (int o = 0; o < MAX_ENGINES; o++) begin
        if (engine_en[o] && !engine_quar[o] && !frames[o][0].busy && !frames[o][1].busy) begin
          error($sformatf("dispatch to busy engine %0d while engine %0d is idle", e, o));
        end
      end
    end

    b = bank_batch[disp.slot];
    if (b == null || !bank_bound[disp.slot]) begin
      error($sformatf("dispatch for slot %0d with no bound batch", disp.slot));
      return;
    end
    if (int'(disp.hyp) >= b.hyps.size()) begin
      error($sformatf("%0s: dispatch of hyp %0d", b.describe(), disp.hyp));
      return;
    end
    h = b.hyps[disp.hyp];
    check(!h.dispatched, $sformatf("%0s: %0s dispatched twice", b.describe(), h.describe()));
    check(h.records == 0, $sformatf(
          "%0s: %0s dispatched after its record", b.describe(), h.describe()));
    check(b.event_seen[h.cand] && b.seen_event[h.cand] == EV_OK, $sformatf(
          "%0s: %0s dispatched before its candidate's LLRs", b.describe(), h.describe()));
    check(!b.abort_seen || cycle <= b.abort_cycle, $sformatf(
          "%0s: %0s dispatched after the host abort", b.describe(), h.describe()));
    check(
        disp.bank == BANK_W'(b.slot) && int'(disp.cand) == h.cand &&
          int'(disp.al) == h.al_code && int'(disp.a) == h.a && int'(disp.k) == h.k &&
          disp.rnti_en == h.rnti_en && int'(disp.n_log) == n_log_of(
        h.al_code) && int'(disp.e) == e_of(h.al_code) && int'(disp.mode) == mode_of(h.al_code, h.k
        ) && disp.threshold == threshold[h.al_code], $sformatf(
        "%0s: %0s dispatch fields %p", b.describe(), h.describe(), disp));
    for (int r = 0; r < MAX_RNTIS; r++) begin
      check(disp.rnti[RNTI_W*r+:RNTI_W] == b.rnti[r], $sformatf(
            "%0s: dispatch RNTI %0d", b.describe(), r));
    end

    // Program slot: its key, and one use taken by the engine's stream
    slot = int'(disp.prog);
    key.n_log = LOG_N_W'(n_log_of(h.al_code));
    key.e = E_W'(e_of(h.al_code));
    key.k = K_W'(h.k);
    key.mode = fth_rm_mode_e'(mode_of(h.al_code, h.k));
    check(frz_has[slot] && same_key(frz_key[slot], key) && frz_uses[slot] > 0, $sformatf(
          "%0s: %0s dispatched on program slot %0d (uses %0d)",
          b.describe(),
          h.describe(),
          slot,
          frz_uses[slot]
          ));
    if (frz_uses[slot] > 0) frz_uses[slot]--;

    check_order(b, h);

    // With candidate-level early termination, a detection ends the dispatch
    // of its siblings once the unit looks it up, which is before its record
    // request.
    if (b.cand_et) begin
      foreach (b.hyps[g]) begin
        tb_hyp sibling;
        sibling = b.hyps[g];
        if (sibling.cand == h.cand && sibling.returned && sibling.ret_code == HYP_DETECTED &&
            sibling.records != 0 && sibling.req_cycle < cycle) begin
          error($sformatf(
                "%0s: %0s dispatched after the detection of hyp %0d", b.describe(), h.describe(), g
                ));
        end
      end
    end

    h.dispatched = 1'b1;
    h.disp_cycle = cycle;
    if (int'(cycle - b.event_cycle[h.cand]) < fastest_dispatch) begin
      fastest_dispatch = int'(cycle - b.event_cycle[h.cand]);
    end
    h.engine = e;
    f = frames[e][0].busy ? 1 : 0;
    frames[e][f].busy = 1'b1;
    frames[e][f].batch = b;
    frames[e][f].hyp = h;
    frames[e][f].due = cycle + longint'(h.delay);
    frames[e][f].age = cycle;
    frames[e][f].code = h.code;
    frames[e][f].corr = h.corr;
    frames[e][f].load_done = 1'b0;
    frames[e][f].early = 1'b0;
    frames[e][f].requeue = (h.requeues < h.requeue_plan);
    if (frames[e][f].requeue) begin
      frames[e][f].due = cycle + longint'(rng.range(1, requeue_delay_max));
    end
    load_q[e].push_back(f);
  endfunction

  // A hypothesis of the same batch with a lower index, or of an older batch,
  // that has been dispatchable for a while must have gone first. It is known
  // dispatchable when its LLRs are in and a hypothesis with the same program
  // was dispatched earlier, in a batch with no skip, abort or write failure.
  function void check_order(tb_batch b, tb_hyp h);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      tb_batch other;
      other = bank_batch[bank];
      if (!bank_bound[bank] || other == null) continue;
      if (other != b && other.id > b.id) continue;
      if (other.cand_et || other.abort_seen || other.deadline != 0 || other.write_failed) continue;
      foreach (other.hyps[g]) begin
        tb_hyp first;
        bit compiled;
        first = other.hyps[g];
        if (other == b && g >= h.index) break;
        if (first.dispatched || first.records != 0) continue;
        // A requeued hypothesis waits for a program use of its own first
        if (first.requeues != 0) continue;
        if (!other.event_seen[first.cand] || other.seen_event[first.cand] != EV_OK) continue;
        if (other.event_cycle[first.cand] + 8 > cycle) continue;
        compiled = 1'b0;
        foreach (other.hyps[j]) begin
          tb_hyp twin;
          twin = other.hyps[j];
          if (twin.dispatched && twin.disp_cycle + 8 <= cycle && twin.size == first.size &&
              (twin.al_code == first.al_code || (twin.al_code >= 3 && first.al_code >= 3))) begin
            compiled = 1'b1;
          end
        end
        if (compiled) begin
          error($sformatf(
                "%0s: %0s dispatched while %0s of %0s was ready",
                b.describe(),
                h.describe(),
                first.describe(),
                other.describe()
                ));
          return;
        end
      end
    end
  endfunction

  // END OF A TEST
  function bit quiet();
    if (hdr_q.size() != 0 || beat_q.size() != 0 || open_batches.size() != 0) return 1'b0;
    if (wr_q.size() != 0 || done_q.size() != 0 || cmp_busy || events.size() != 0) return 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank_bound[b]) return 1'b0;
    return vif.srch_idle;
  endfunction

  function void final_checks();
    for (int s = 0; s < NUM_PROG_SLOTS; s++) begin
      check(frz_uses[s] == 0, $sformatf("program slot %0d ends with %0d uses", s, frz_uses[s]));
    end
    check(vif.open_batches == 0, "open batches at the end");
    check(logs.size() == logs_expected.size(), $sformatf(
          "%0d error log entries, expected %0d", logs.size(), logs_expected.size()));
    foreach (logs_expected[i]) begin
      int found;
      found = -1;
      foreach (logs[j]) if (found < 0 && logs[j] == logs_expected[i]) found = j;
      if (found < 0) error($sformatf("missing error log entry %p", logs_expected[i]));
      else logs.delete(found);
    end
    foreach (logs[j]) error($sformatf("unexpected error log entry %p", logs[j]));
    logs = {};
    logs_expected = {};
  endfunction

  // The abort input acts on the slot in the cycle it is seen, while the
  // dispatch of that cycle is already decided, so it is raised after the
  // outputs have settled.
  function void abort_at_dispatch();
    if (abort_on_dispatch == -1 || vif.disp_valid == '0 || !vif.rst_n) return;
    if (abort_on_dispatch >= 0 && int'(vif.disp.slot) != abort_on_dispatch) return;
    vif.srch_abort = 1'b1;
    abort_dispatch_cycles.push_back(cycle + 1);
    abort_on_dispatch = -1;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #0.2;
      abort_at_dispatch();
      #0.3;
      sample ();
    end
  endtask
endclass
