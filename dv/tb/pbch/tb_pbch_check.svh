// CHECKER
// Every expectation of a job is worked out once it has ended, from the model
// and from the cycles of its first bank write, its stop and its flips. Read
// i of the combiner is made four cycles before bank write i.
class tb_checker;
  tb_board board;
  tb_store store;

  // Totals for the summary
  int jobs;
  int candidates;
  int stopped;
  int store_errors;
  int corrected;
  int burst_codes[4];
  int log_entries;

  function new(tb_board board, tb_store store);
    this.board = board;
    this.store = store;
  endfunction

  // Code bits flipped in one word for a read in cycle r. Words of the new
  // burst were rewritten before combining began.
  function int flips_at(tb_job job, int slot, int word, int r);
    int bits;
    bits = (job.model.new_burst && slot == job.model.new_slot) ? 0 : job.base_flips[slot][word];
    foreach (job.flips[k]) begin
      if (job.flips[k].slots[slot] && job.flips[k].word == word && job.flips[k].cycle <= r)
        bits += job.flips[k].bits;
    end
    return bits;
  endfunction

  function bit [3:0] slots_with(tb_job job, int word, int r, int bits);
    bit [3:0] found;
    bit [3:0] combined;
    combined = job.combined_slots();
    found = '0;
    for (int s = 0; s < SLOTS; s++) found[s] = combined[s] && flips_at(job, s, word, r) == bits;
    return found;
  endfunction

  static function int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function void evaluate(tb_job job);
    int hyps;
    int total;
    int stop;
    int first;  // cycle of bank write 0, or -1
    int trigger;
    int fail_read;  // read index of the first uncorrectable read, or -1
    bit [3:0] failing;
    int writes;  // reads that must be written
    int exp_corr;
    int got;
    bit combines;
    fth_pbch_llrs_t cands[int];
    int owed;
    int last_write;
    int next_hyp;

    board.scope = job.describe();
    jobs++;
    hyps  = job.model.hyp_count();
    total = WORDS * hyps;
    stop  = (job.stop_cycle >= 0 && job.stop_cycle < job.done_cycle) ? job.stop_cycle : NEVER;
    if (stop != NEVER) stopped++;
    combines = job.combines();

    // Masks and the job's start
    board.check(job.scramble_count == 1, $sformatf("%0d o_scramble_valid pulses", job.scramble_count
                ));
    board.check(job.scramble_value == job.model.masks_packed(), $sformatf(
                "o_scramble %h, model %h", job.scramble_value, job.model.masks_packed()));
    board.check(job.scramble_cycle == job.start_cycle + MASK_LIMIT, $sformatf(
                "masks %0d cycles after the start", job.scramble_cycle - job.start_cycle));
    if (job.model.new_burst) begin
      board.check(!job.valid_after_start[job.model.new_slot], $sformatf(
                  "slot %0d still valid after the start", job.model.new_slot));
    end
    board.check(job.idle_high == 0, $sformatf("o_idle high in %0d cycles of the job", job.idle_high
                ));

    // Burst outcome, passed on once
    if (job.model.new_burst) begin
      board.check(job.burst_in_cycle >= 0, "the job ended before its burst outcome was sent");
      board.check(
          job.burst_out_count == 1 && job.burst_out_code == job.burst_in_code &&
                  job.burst_out_cycle >= job.burst_in_cycle,
          $sformatf(
          "%0d burst outcomes, code %0d in cycle %0d, sent code %0d in cycle %0d",
          job.burst_out_count,
          job.burst_out_code,
          job.burst_out_cycle,
          job.burst_in_code,
          job.burst_in_cycle
          ));
      if (job.burst_in_code >= 0) burst_codes[job.burst_in_code]++;
    end else begin
      board.check(job.burst_out_count == 0, "burst outcome of a job without a new burst");
    end

    // Cycle of the first read. Without a bank write it follows from the
    // count of a failing first read, whose flip was made before the start.
    first = -1;
    if (job.writes.size() != 0) begin
      first = job.writes[0].cycle;
    end else if (job.uncorr_incs.size() != 0 && combines) begin
      for (int i = 0; i < WORDS && first < 0; i++) begin
        if (slots_with(job, i, job.start_cycle, 2) != '0) first = job.uncorr_incs[0].cycle + 3 - i;
      end
    end

    // Reads up to the stop, ending one read after an uncorrectable one
    fail_read = -1;
    failing = '0;
    writes = 0;
    if (first >= 0 && combines) begin
      for (int i = 0; i < total; i++) begin
        int r;
        r = first - 4 + i;
        if (r > stop) break;
        failing = slots_with(job, i % WORDS, r, 2);
        if (failing != '0) begin
          fail_read = i;
          break;
        end
        writes = i + 1;
      end
    end

    // Start of combining
    trigger =
        max_of(job.model.new_burst ? job.burst_in_cycle : job.start_cycle, job.scramble_cycle);
    if (!combines) begin
      board.check(
          job.writes.size() == 0 && job.uncorr_incs.size() == 0 && job.corr_incs.size() == 0,
          $sformatf("store read or bank write after burst outcome %0d", job.burst_in_code));
    end else if (first >= 0) begin
      board.check(
          first - 4 > job.start_cycle && first - 4 > job.scramble_cycle &&
                  (!job.model.new_burst || first - 4 > job.burst_in_cycle),
          $sformatf(
          "first read in cycle %0d, start in %0d, burst outcome in %0d, masks in %0d",
          first - 4,
          job.start_cycle,
          job.burst_in_cycle,
          job.scramble_cycle
          ));
      board.check(first - 4 <= trigger + READ_LIMIT, $sformatf(
                  "first read %0d cycles after the burst outcome or masks", first - 4 - trigger));
    end else begin
      board.check(stop <= trigger + READ_LIMIT, $sformatf(
                  "no combiner read from cycle %0d to the end", trigger));
    end

    // Bank writes, word by word against the model
    board.check(job.writes.size() == writes, $sformatf(
                "%0d bank writes, expected %0d (first read %0d, stop %0d, failing read %0d)",
                job.writes.size(),
                writes,
                first - 4,
                stop,
                fail_read
                ));
    foreach (job.writes[k]) begin
      int h;
      int w;
      int bad;
      h = k / WORDS;
      w = k % WORDS;
      if (h >= hyps) break;
      if (!cands.exists(h)) cands[h] = job.model.candidate(job.model.p_of(h), job.store);
      bad = -1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (job.writes[k].lanes[lane] != cands[h][LANES*w+lane] && bad < 0) bad = lane;
      end
      board.check(
          job.writes[k].cycle == first + k && job.writes[k].word == k &&
                  job.writes[k].bank == job.model.bank && bad < 0,
          $sformatf(
          "bank write %0d in cycle %0d: bank %0d word %0d, expected bank %0d word %0d in cycle %0d, lane %0d is %0d, model %0d",
          k,
          job.writes[k].cycle,
          job.writes[k].bank,
          job.writes[k].word,
          job.model.bank,
          k,
          first + k,
          (bad < 0) ? 0 : bad,
          (bad < 0) ? 0 : job.writes[k].lanes[bad],
          (bad < 0) ? 0 : cands[h][LANES*w+bad]
          ));
    end
    candidates += writes / WORDS;

    // Hypothesis events: one for every candidate written in full, unless a
    // stop came first. One that completes next to the stop may go either way.
    next_hyp = 0;
    foreach (job.hyps[e]) begin
      int h;
      int last;
      bit corr;
      h = job.hyps[e].index;
      last = first + WORDS * h + WORDS - 1;
      corr = 1'b0;
      for (int i = WORDS * h; i < WORDS * (h + 1); i++) begin
        if (slots_with(job, i % WORDS, first - 4 + i, 1) != '0) corr = 1'b1;
      end
      board.check(h >= next_hyp && h < hyps && WORDS * (h + 1) <= writes, $sformatf(
                  "event of hypothesis %0d, expected %0d or later with %0d words written",
                  h,
                  next_hyp,
                  writes
                  ));
      board.check(job.hyps[e].cycle == last + 2 && job.hyps[e].cycle <= stop, $sformatf(
                  "event of hypothesis %0d in cycle %0d, its last write in %0d, stop in %0d",
                  h,
                  job.hyps[e].cycle,
                  last,
                  stop
                  ));
      board.check(job.hyps[e].cycle > job.scramble_cycle, "hypothesis event before the masks");
      board.check(job.hyps[e].corr == corr, $sformatf(
                  "o_hyp_corr %0d for hypothesis %0d, expected %0d", job.hyps[e].corr, h, corr));
      if (job.fails.size() != 0) begin
        board.check(job.hyps[e].cycle < job.fails[0].cycle, "hypothesis event after o_fail_valid");
      end
      for (int m = next_hyp; m < h; m++) begin
        board.check(first + WORDS * m + WORDS - 1 + 2 > stop, $sformatf(
                    "no event for hypothesis %0d", m));
      end
      next_hyp = h + 1;
    end
    for (int m = next_hyp; m < hyps; m++) begin
      board.check(WORDS * (m + 1) > writes || first + WORDS * m + WORDS - 1 + 2 > stop, $sformatf(
                  "no event for hypothesis %0d of %0d", m, hyps));
    end

    // Uncorrectable read: its report, counts and log entries
    if (fail_read >= 0) begin
      int r;
      r = first - 4 + fail_read;
      store_errors++;
      if (r + 6 <= stop) begin
        board.check(
            job.fails.size() == 1 && job.fails[0].cycle == r + 6 &&
                    job.fails[0].index == fail_read / WORDS,
            $sformatf(
            "%0d o_fail_valid, first in cycle %0d for hypothesis %0d, expected cycle %0d hypothesis %0d",
            job.fails.size(),
            (job.fails.size() != 0) ? job.fails[0].cycle : -1,
            (job.fails.size() != 0) ? job.fails[0].index : -1,
            r + 6,
            fail_read / WORDS
            ));
      end else begin
        board.check(job.fails.size() == 0, "o_fail_valid after the stop");
      end
      got = 0;
      foreach (job.uncorr_incs[k]) begin
        got += job.uncorr_incs[k].value;
        board.check(job.uncorr_incs[k].cycle == r + 1, $sformatf(
                    "uncorrectable count in cycle %0d, the read in %0d", job.uncorr_incs[k].cycle, r
                    ));
      end
      board.check(got == $countones(failing), $sformatf(
                  "%0d uncorrectable reads counted, expected %0d", got, $countones(failing)));
      for (int s = 0; s < SLOTS; s++) if (failing[s]) store.model.store_error(s);
    end else begin
      board.check(job.fails.size() == 0 && job.uncorr_incs.size() == 0, $sformatf(
                  "%0d o_fail_valid and %0d uncorrectable counts without a failing read",
                  job.fails.size(),
                  job.uncorr_incs.size()
                  ));
    end

    // Corrected reads, one per slot and read. The failing read counts its
    // corrected slots too, and the discarded read after it counts nothing.
    exp_corr = 0;
    for (int i = 0; i < writes + ((fail_read >= 0) ? 1 : 0); i++) begin
      exp_corr += $countones(slots_with(job, i % WORDS, first - 4 + i, 1));
    end
    got = 0;
    foreach (job.corr_incs[k]) got += job.corr_incs[k].value;
    board.check(got == exp_corr, $sformatf(
                "%0d corrected reads counted, expected %0d", got, exp_corr));
    corrected += exp_corr;

    // LOG_STORE entries in slot order
    begin
      fth_log_word_t expected[$];
      for (int s = 0; s < SLOTS; s++) begin
        fth_log_word_t word;
        if (!failing[s]) continue;
        word = '0;
        word.kind = LOG_STORE;
        word.engine = ENGINE_W'(s);
        word.hyp = HYP_W'(fail_read / WORDS);
        word.slot = SLOT_W'(job.model.slot);
        word.seq = BATCH_SEQ_W'(job.model.seq);
        expected.push_back(word);
      end
      board.check(job.logs.size() == expected.size(), $sformatf(
                  "%0d log entries, expected %0d", job.logs.size(), expected.size()));
      foreach (expected[k]) begin
        if (k < job.logs.size()) begin
          board.check(job.logs[k].word == expected[k], $sformatf(
                      "log entry %0d is %p, expected %p", k, job.logs[k].word, expected[k]));
        end
      end
      board.check(job.log_unstable == 0, "o_log_word changed or o_log_valid fell while not taken");
      log_entries += job.logs.size();
    end

    // End of the job in the unit
    last_write = (job.writes.size() != 0) ? job.writes[$].cycle : -1;
    owed = job.scramble_cycle;
    if (job.model.new_burst) owed = max_of(owed, job.burst_in_cycle);
    if (job.logs.size() != 0) owed = max_of(owed, job.logs[$].cycle);
    board.check(job.done_cycle > last_write && job.done_cycle >= owed, $sformatf(
                "o_done_valid in cycle %0d, last bank write in %0d, last owed item in %0d",
                job.done_cycle,
                last_write,
                owed
                ));
    if (job.fails.size() != 0)
      board.check(job.done_cycle >= job.fails[0].cycle, "o_done_valid before o_fail_valid");
    if (stop != NEVER) begin
      board.check(job.done_cycle <= max_of(stop + STOP_LIMIT, owed + 2), $sformatf(
                  "o_done_valid %0d cycles after the stop, last owed item %0d cycles after it",
                  job.done_cycle - stop,
                  owed - stop
                  ));
    end else begin
      int busy;
      busy = max_of(last_write, owed);
      if (job.fails.size() != 0) busy = max_of(busy, job.fails[0].cycle);
      board.check(
          job.done_cycle <= busy + END_LIMIT, $sformatf(
          "o_done_valid %0d cycles after the last write, report or owed item", job.done_cycle - busy
          ));
    end
  endfunction

  function void summary();
    $display(
        "tb_pbch: %0d jobs, %0d candidates written, %0d stopped, %0d uncorrectable reads, %0d corrected reads, %0d log entries",
        jobs, candidates, stopped, store_errors, corrected, log_entries);
    $display("tb_pbch: burst outcomes: stored %0d, LLR error %0d, memory error %0d, closed %0d",
             burst_codes[0], burst_codes[1], burst_codes[2], burst_codes[3]);
  endfunction
endclass
