package tb_engine_pkg;

  import fth_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;

  typedef virtual tb_engine_if tb_engine_vif;
  typedef int llr_array_t[];

  localparam int AL_LIST[NUM_AL] = '{1, 2, 4, 8, 16};
  localparam int LLR_SCALE = 8;  // quantized LLR of a noiseless +1 symbol
  localparam int FLUSH_LIMIT = 64;  // cycles from a flush to its aborted result

  // RESULT EXPECTATIONS
  localparam int EXPECT_MODEL = 0;  // the model's result, bit-exact
  localparam int EXPECT_ERROR = 1;  // error_code with zero payload
  localparam int EXPECT_EITHER = 2;  // either of the above
  localparam int EXPECT_REQUEUE = 3;  // requeue with zero payload, after a restart of the engine

  // BACKDOOR OPERATIONS
  localparam int BACKDOOR_CHANNEL = 1;
  localparam int BACKDOOR_STAGE = 2;  // stage 0 to 6 slots
  localparam int BACKDOOR_WIDE = 3;  // stage 7 and 8 banks
  localparam int BACKDOOR_BITS = 4;  // bit memory
  localparam int BACKDOOR_SNAPSHOT = 5;  // copy the bit memory
  localparam int BACKDOOR_COMPARE = 6;  // bit memory words changed since the copy
  localparam int BACKDOOR_CRC = 7;  // CRC entry buffer

  // OLDER FRAME WAITS
  // Causes counted by the probes of tb_engine, at most one per cycle, in this
  // order of priority
  localparam int WAIT_BEAT_MIX = 0;  // macro beat held while the other frame holds the macros
  localparam int WAIT_BEAT_FLOP = 1;  // flop beat in the cycle after the other frame's macro beat
  localparam int WAIT_BEAT_OTHER = 2;  // beat held for another reason, the other frame issues
  localparam int WAIT_PATH = 3;  // split request or rate-0 penalty not taken by fth_path
  localparam int WAIT_PATH_INIT = 4;
  localparam int WAIT_CRC_NODE = 5;  // fth_crc busy with the other frame's update
  localparam int WAIT_CRC_ENTRY = 6;  // entry lane given to the other frame
  localparam int WAIT_FINAL = 7;
  localparam int WAIT_RESULT = 8;
  localparam int WAIT_LOAD = 9;
  localparam int WAIT_PROG_REQ = 10;
  localparam int WAIT_SUPPLY = 11;  // running with no instruction to issue
  localparam int WAIT_SPLIT_ISSUE = 12;  // fth_path issues the other frame's split step
  localparam int WAIT_LEAF_END = 13;  // fth_path sends the other frame's done
  localparam int WAIT_CAUSES = 14;
  localparam string WAIT_NAMES[WAIT_CAUSES] = '{
      "macro mix",
      "flop after macro",
      "beat other",
      "path",
      "path init",
      "crc node",
      "crc entry",
      "final",
      "result",
      "load",
      "program request",
      "supply",
      "split issue",
      "leaf end"
  };

  // RANDOM SOURCE
  // A local xorshift generator keeps every run reproducible from +seed alone.
  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == '0) state = 64'h1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % 64'(unsigned'(high - low + 1)));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real gauss();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
    endfunction
  endclass

  // HYPOTHESIS
  class tb_hyp;
    string label;
    int id;
    int slot;
    int hyp;
    int bank;
    int cand;
    int prog;
    int al;
    fth_code code;
    bit payload[];
    bit [15:0] rnti_sent;
    bit [15:0] rnti[MAX_RNTIS];
    bit [MAX_RNTIS-1:0] rnti_en;
    int threshold;
    llr_array_t rx;
    fth_dec_result expected;
    longint dispatch_cycle;
    longint result_cycle;
    int frame;  // from the program request
    fth_hyp_code_e observed;
    int expect_kind;
    fth_hyp_code_e error_code;
    bit corr_expected;
    longint offer_cycle;  // first cycle with the result valid
    longint flush_cycle;
    longint restart_cycle;
    longint request_cycle;  // program request taken
    int requests;
    int end_reads;  // word holding OP_END read
    int cancels;  // cancels of a stream with words left

    function new();
      prog = -1;
      dispatch_cycle = -1;
      result_cycle = -1;
      frame = -1;
      expect_kind = EXPECT_MODEL;
      error_code = HYP_CRC_FAIL;
      offer_cycle = -1;
      flush_cycle = -1;
      restart_cycle = -1;
      request_cycle = -1;
    endfunction

    // The same hypothesis dispatched again after a requeue
    function tb_hyp requeued(int new_id);
      tb_hyp h;
      h = new();
      h.label = {label, ", dispatched again"};
      h.id = new_id;
      h.slot = slot;
      h.hyp = hyp;
      h.bank = bank;
      h.cand = cand;
      h.al = al;
      h.code = code;
      h.payload = payload;
      h.rnti_sent = rnti_sent;
      h.rnti = rnti;
      h.rnti_en = rnti_en;
      h.threshold = threshold;
      h.rx = rx;
      h.expected = expected;
      return h;
    endfunction

    function string expectation();
      case (expect_kind)
        EXPECT_ERROR: return $sformatf("%0s with zero payload", error_code.name());
        EXPECT_REQUEUE: return "requeue with zero payload";
        EXPECT_EITHER:
        return $sformatf(
            "%0s err_corr %0d, or %0s", expected.describe(), corr_expected, error_code.name()
        );
        default: return $sformatf("%0s err_corr %0d", expected.describe(), corr_expected);
      endcase
    endfunction

    function fth_dispatch_t dispatch();
      fth_dispatch_t value;
      value.slot = SLOT_W'(slot);
      value.hyp = HYP_W'(hyp);
      value.bank = BANK_W'(bank);
      value.cand = CAND_W'(cand);
      value.al = fth_al_e'($clog2(al));
      value.n_log = LOG_N_W'(code.n_log);
      value.e = E_W'(code.e);
      value.mode = fth_rm_mode_e'(code.mode);
      value.prog = PROG_SLOT_W'(prog);
      value.a = A_W'(code.a);
      value.k = K_W'(code.k);
      value.rnti_en = rnti_en;
      for (int r = 0; r < MAX_RNTIS; r++) value.rnti[RNTI_W*r+:RNTI_W] = rnti[r];
      value.threshold = PM_W'(threshold);
      return value;
    endfunction

    function string describe();
      string mode_name;
      mode_name = (code.mode == 0) ? "R" : (code.mode == 1) ? "P" : "S";
      return $sformatf(
          "%0s id %0d slot %0d hyp %0d A %0d AL %0d E %0d N %0d K %0d %0s rnti_en %h thr %0d",
          label,
          id,
          slot,
          hyp,
          code.a,
          al,
          code.e,
          code.n,
          code.k,
          mode_name,
          rnti_en,
          threshold
      );
    endfunction
  endclass

  // SCOREBOARD
  class tb_scoreboard;
    string test_name;
    int seed;
    int passed;
    int failed;
    tb_hyp pending[int];
    tb_hyp done[$];
    tb_hyp flushed[$];  // flushed frames whose load may still be requested
    tb_hyp requeued[$];  // hypotheses to dispatch again

    function void pass();
      passed++;
    endfunction

    function void fail(string message);
      failed++;
      $display("tb_engine: FAIL %0s seed %0d: %0s", test_name, seed, message);
    endfunction

    function void check(bit ok, string message);
      if (ok) pass();
      else fail(message);
    endfunction

    function int key(int slot, int hyp);
      return slot * MAX_HYPS + hyp;
    endfunction

    function void expect_result(tb_hyp h);
      if (pending.exists(key(h.slot, h.hyp)))
        fail($sformatf("dispatch of a busy id: %0s", h.describe()));
      pending[key(h.slot, h.hyp)] = h;
    endfunction

    static function bit load_of(fth_load_req_t request, tb_hyp h);
      return request.bank == BANK_W'(h.bank) && request.cand == CAND_W'(h.cand) &&
          request.n_log == LOG_N_W'(h.code.n_log) && request.e == E_W'(h.code.e) &&
          request.k == K_W'(h.code.k) && request.mode == fth_rm_mode_e'(h.code.mode);
    endfunction

    function bit load_matches(fth_load_req_t request);
      foreach (pending[index]) if (load_of(request, pending[index])) return 1'b1;
      foreach (flushed[i]) if (load_of(request, flushed[i])) return 1'b1;
      return 1'b0;
    endfunction

    function void offered(fth_result_t res, longint cycle);
      int index;
      index = key(int'(res.slot), int'(res.hyp));
      if (pending.exists(index) && pending[index].offer_cycle < 0)
        pending[index].offer_cycle = cycle;
    endfunction

    // A frame of the slot whose result was offered by the flush cycle keeps it, and
    // every other frame of the slot owes HYP_ABORTED.
    function void flush(int slot, longint cycle);
      foreach (pending[index]) begin
        tb_hyp h;
        h = pending[index];
        if (h.slot != slot) continue;
        h.flush_cycle = cycle;
        flushed.push_back(h);
        if (h.offer_cycle < 0) begin
          h.expect_kind = EXPECT_ERROR;
          h.error_code  = HYP_ABORTED;
        end
      end
    endfunction

    // The named frame owes HYP_ENGINE_ERROR and the other busy frame a requeue,
    // unless its result was already on the port.
    function void restart(int frame, longint cycle);
      foreach (pending[index]) begin
        tb_hyp h;
        h = pending[index];
        if (h.dispatch_cycle < 0 || h.dispatch_cycle >= cycle) continue;
        h.restart_cycle = cycle;
        flushed.push_back(h);
        if (h.offer_cycle >= 0) continue;
        if (h.frame == frame) begin
          h.expect_kind = EXPECT_ERROR;
          h.error_code  = HYP_ENGINE_ERROR;
        end else begin
          h.expect_kind = EXPECT_REQUEUE;
        end
      end
    endfunction

    function int word_metric(tb_hyp h, logic [DCI_K_MAX-1:0] bits);
      bit cbits[];
      bit [31:0] entries[$];
      cbits = new[h.code.k];
      foreach (cbits[i]) cbits[i] = bits[i];
      fth_dec_model::compile(h.code, entries);
      return path_metric(h.code, rate_recover(h.code, h.rx), cbits, entries);
    endfunction

    function tb_hyp observe(fth_result_t res, longint cycle);
      tb_hyp h;
      fth_dec_result want;
      bit scored;
      bit ok;
      bit error;

      if (!pending.exists(key(int'(res.slot), int'(res.hyp)))) begin
        fail($sformatf(
             "result for slot %0d hyp %0d with nothing pending (%0s)",
             res.slot,
             res.hyp,
             res.code.name()
             ));
        return null;
      end
      h = pending[key(int'(res.slot), int'(res.hyp))];
      pending.delete(key(int'(res.slot), int'(res.hyp)));
      h.result_cycle = cycle;
      h.observed = res.code;
      done.push_back(h);

      want = h.expected;
      scored = want.code == HYP_DETECTED || want.code == HYP_THRESHOLD;
      ok = res.code == want.code && int'(res.metric) == want.metric &&
          res.bits == want.packed_bits() && res.k == K_W'(h.code.k) &&
          (!scored || int'(res.rnti_idx) == want.rnti_idx) && res.err_corr == h.corr_expected;
      error = res.code == h.error_code && res.metric == '0 && res.bits == '0 && res.rnti_idx == '0;
      ok = ok && !res.requeue;
      error = error && !res.requeue;
      if (h.expect_kind == EXPECT_ERROR) ok = error;
      if (h.expect_kind == EXPECT_REQUEUE) begin
        ok = res.requeue && res.metric == '0 && res.bits == '0 && res.rnti_idx == '0;
        if (ok) requeued.push_back(h);
      end
      if (h.expect_kind == EXPECT_EITHER) ok = ok || error;
      if (ok) begin
        pass();
      end else begin
        fail($sformatf("%0s", h.describe()));
        $display("tb_engine:   expected %0s", h.expectation());
        $display("tb_engine:   observed %0s rnti %0d metric %0d bits %h k %0d err_corr %0d",
                 res.code.name(), res.rnti_idx, res.metric, res.bits, res.k, res.err_corr);
        if (res.code == HYP_DETECTED || res.code == HYP_THRESHOLD) begin
          $display("tb_engine:   metric of the observed word recomputed leaf by leaf: %0d",
                   word_metric(h, res.bits));
        end
      end
      if (h.flush_cycle >= 0 && res.code == HYP_ABORTED) begin
        check(h.offer_cycle - h.flush_cycle <= longint'(FLUSH_LIMIT), $sformatf(
              "aborted result offered %0d cycles after the flush: %0s",
              h.offer_cycle - h.flush_cycle,
              h.describe()
              ));
      end
      return h;
    endfunction

    // Every dispatch takes exactly one program stream and releases its use once.
    function void check_uses(tb_hyp h);
      check(h.requests == 1 && h.end_reads + h.cancels == 1, $sformatf(
            "program use of %0s: %0d requests, %0d OP_END reads, %0d cancels",
            h.describe(),
            h.requests,
            h.end_reads,
            h.cancels
            ));
    endfunction
  endclass

  // LLR BANK MODEL
  class tb_llr_bank;
    tb_engine_vif vif;
    tb_rng rng;
    tb_scoreboard board;
    llr_array_t store[int];
    int stall_percent;
    int gap_percent;
    int delay_max;
    bit busy;
    fth_llr_beat_t beats[$];
    int beat_index;
    int delay;
    fth_load_req_t current;
    tb_hyp blocked;  // its load request waits while set

    function new(tb_engine_vif vif, tb_rng rng, tb_scoreboard board);
      this.vif   = vif;
      this.rng   = rng;
      this.board = board;
    endfunction

    function void put(int bank, int cand, llr_array_t rx);
      store[bank*MAX_CANDS+cand] = rx;
    endfunction

    function void clear();
      busy = 1'b0;
      beats = {};
      blocked = null;
    endfunction

    function bit loading(tb_hyp h);
      return busy && tb_scoreboard::load_of(current, h);
    endfunction

    function void accept(fth_load_req_t request);
      fth_code c;
      llr_array_t stored;
      int key;

      key = int'(request.bank) * MAX_CANDS + int'(request.cand);
      if (busy) board.fail("load request while a load is outstanding");
      if (!board.load_matches(request))
        board.fail($sformatf("load request %p matches no pending hypothesis", request));
      if (!store.exists(key)) begin
        board.fail($sformatf("load of empty candidate %0d of bank %0d", request.cand, request.bank
                   ));
        return;
      end
      c = new(1'b1, int'(request.k) - DCI_CRC_LEN, int'(request.e));
      if (!c.legal || c.n_log != int'(request.n_log) || c.mode != int'(request.mode)) begin
        board.fail($sformatf("load request %p is not a legal code", request));
        return;
      end

      stored = rate_recover(c, store[key]);
      beats  = {};
      for (int b = 0; b < c.n / LLR_LANES; b++) begin
        fth_llr_beat_t beat;
        for (int lane = 0; lane < LLR_LANES; lane++) beat[lane] = LLR_W'(stored[LLR_LANES*b+lane]);
        beats.push_back(beat);
      end
      busy = 1'b1;
      beat_index = 0;
      current = request;
      delay = rng.range(0, delay_max);
    endfunction

    function void sample ();
      if (vif.load_req_valid && vif.load_req_ready) accept(vif.load_req);
      if (vif.load_valid) begin
        beat_index++;
        if (beat_index == beats.size()) busy = 1'b0;
      end
    endfunction

    function void drive();
      vif.load_req_ready = !rng.chance(stall_percent);
      if (blocked != null && vif.load_req_valid && tb_scoreboard::load_of(vif.load_req, blocked))
        vif.load_req_ready = 1'b0;
      vif.load_err  = 1'b0;
      vif.load_last = 1'b0;
      vif.load_data = {rng.next(), rng.next()};
      if (busy && delay > 0) begin
        delay--;
        vif.load_valid = 1'b0;
      end else if (busy && !rng.chance(gap_percent)) begin
        vif.load_valid = 1'b1;
        vif.load_data  = beats[beat_index];
        vif.load_last  = beat_index == beats.size() - 1;
      end else begin
        vif.load_valid = 1'b0;
      end
    endfunction
  endclass

  // PROGRAM STORE MODEL
  class tb_prog_store;
    tb_engine_vif vif;
    tb_rng rng;
    tb_scoreboard board;
    bit [PROG_WORD_W-1:0] words[NUM_PROG_SLOTS][$];
    string owner[NUM_PROG_SLOTS];  // code of each slot
    int users[NUM_PROG_SLOTS];
    int stall_percent;
    int gap_percent;
    int switch_percent;
    bit round_robin;  // alternate among ready frames as fth_frz does
    bit active[NUM_FRAMES];
    int slot_of[NUM_FRAMES];
    int word_index[NUM_FRAMES];
    int frame;
    int frame_last;
    bit presenting;

    // Use accounting: dispatches waiting for their request, the dispatch of each stream
    tb_hyp waiting[NUM_PROG_SLOTS][$];
    tb_hyp stream_of[NUM_FRAMES];
    bit release_on_stream;  // a use ends with its stream, not with its result
    int private_count;

    // Stimulus controls
    int blocked_prog;  // requests for this slot wait
    tb_hyp held;  // no word moves for its stream
    tb_hyp paused;  // its stream stops before pause_word
    int pause_word;
    tb_hyp faulty;  // its word fault_word carries i_prog_err
    int fault_word;

    function new(tb_engine_vif vif, tb_rng rng, tb_scoreboard board);
      this.vif   = vif;
      this.rng   = rng;
      this.board = board;
      foreach (owner[s]) owner[s] = "";
      blocked_prog = -1;
    endfunction

    function void clear();
      active = '{default: 1'b0};
      presenting = 1'b0;
      users = '{default: 0};
      foreach (waiting[s]) waiting[s] = {};
      stream_of = '{default: null};
      blocked_prog = -1;
      held = null;
      paused = null;
      faulty = null;
    endfunction

    // Fills a slot with the program, padding its last word with random entries.
    function void write_slot(int slot, fth_code c);
      bit [31:0] entries[$];
      fth_dec_model::compile(c, entries);
      while (entries.size() % PROG_WORD_ENTRIES != 0) entries.push_back(32'(rng.next()));
      words[slot] = {};
      for (int w = 0; w < entries.size() / PROG_WORD_ENTRIES; w++) begin
        bit [PROG_WORD_W-1:0] word;
        for (int i = 0; i < PROG_WORD_ENTRIES; i++) begin
          word[PROG_ENTRY_W*i+:PROG_ENTRY_W] = entries[PROG_WORD_ENTRIES*w+i];
        end
        words[slot].push_back(word);
      end
      owner[slot] = $sformatf("%0d/%0d", c.a, c.e);
    endfunction

    function int free_slot();
      int slot;
      slot = -1;
      for (int tries = 0; tries < 4 * NUM_PROG_SLOTS && slot < 0; tries++) begin
        int s;
        s = rng.range(0, NUM_PROG_SLOTS - 1);
        if (users[s] == 0) slot = s;
      end
      return slot;
    endfunction

    // Slot for a code, reusing a loaded one or refilling an unused one.
    function int acquire(fth_code c);
      string name;
      int slot;
      name = $sformatf("%0d/%0d", c.a, c.e);
      foreach (owner[s]) begin
        if (owner[s] == name) begin
          users[s]++;
          return s;
        end
      end
      slot = free_slot();
      if (slot < 0) return -1;
      write_slot(slot, c);
      users[slot]++;
      return slot;
    endfunction

    // Slot holding a copy of the program that no other hypothesis shares
    function int acquire_private(fth_code c);
      int slot;
      slot = free_slot();
      if (slot < 0) return -1;
      write_slot(slot, c);
      owner[slot] = $sformatf("private %0d", private_count++);
      users[slot] = 1;
      return slot;
    endfunction

    function void set_opcode(int slot, int entry, fth_op_e op);
      words[slot][entry/PROG_WORD_ENTRIES][PROG_ENTRY_W*(entry%PROG_WORD_ENTRIES)+28+:4] = op;
    endfunction

    function void set_entry(int slot, int entry, bit [PROG_ENTRY_W-1:0] value);
      words[slot][entry/PROG_WORD_ENTRIES][PROG_ENTRY_W*(entry%PROG_WORD_ENTRIES)+:PROG_ENTRY_W] =
          value;
    endfunction

    function void release_slot(int slot);
      if (slot >= 0 && users[slot] > 0) users[slot]--;
    endfunction

    function void settle(int f, bit at_end);
      tb_hyp h;
      h = stream_of[f];
      stream_of[f] = null;
      active[f] = 1'b0;
      if (h == null) return;
      if (at_end) h.end_reads++;
      else h.cancels++;
      if (release_on_stream) release_slot(h.prog);
    endfunction

    function void dispatched(tb_hyp h);
      waiting[h.prog].push_back(h);
    endfunction

    // Drops a dispatch that never asked for its program, once it has been reported.
    function void forget(tb_hyp h);
      foreach (waiting[s]) begin
        for (int i = waiting[s].size() - 1; i >= 0; i--) begin
          if (waiting[s][i] == h) waiting[s].delete(i);
        end
      end
      foreach (stream_of[f]) if (stream_of[f] == h) stream_of[f] = null;
    endfunction

    function void sample (longint cycle);
      if (vif.prog_req_valid && vif.prog_req_ready) begin
        int f;
        int slot;
        f = int'(vif.prog_req.frame);
        slot = int'(vif.prog_req.prog);
        if (active[f]) board.fail($sformatf("program request for frame %0d during its stream", f));
        if (words[slot].size() == 0)
          board.fail($sformatf("program request for empty slot %0d", slot));
        active[f] = words[slot].size() != 0;
        slot_of[f] = slot;
        word_index[f] = 0;
        stream_of[f] = null;
        if (waiting[slot].size() == 0) begin
          board.fail($sformatf(
                     "program request of frame %0d for slot %0d with no dispatch waiting", f, slot
                     ));
        end else begin
          stream_of[f] = waiting[slot].pop_front();
          stream_of[f].requests++;
          stream_of[f].frame = f;
          stream_of[f].request_cycle = cycle;
        end
      end
      if (vif.prog_valid && vif.prog_ready[vif.prog_frame]) begin
        int f;
        f = int'(vif.prog_frame);
        word_index[f]++;
        if (word_index[f] == words[slot_of[f]].size()) settle(f, 1'b1);
      end
      if (vif.prog_cancel_valid && active[vif.prog_cancel_frame])
        settle(int'(vif.prog_cancel_frame), 1'b0);
    endfunction

    function bit offerable(int f);
      if (vif.prog_cancel_valid && int'(vif.prog_cancel_frame) == f) return 1'b0;
      if (stream_of[f] == null) return 1'b1;
      if (stream_of[f] == held) return 1'b0;
      return !(stream_of[f] == paused && word_index[f] >= pause_word);
    endfunction

    function void drive();
      int choices[$];
      // A request waits while its frame still streams, and no word moves under a cancel.
      vif.prog_req_ready = !rng.chance(stall_percent);
      if (vif.prog_req_valid && (active[vif.prog_req.frame] || int'(vif.prog_req.prog) == blocked_prog))
        vif.prog_req_ready = 1'b0;
      vif.prog_err   = 1'b0;
      vif.prog_valid = 1'b0;
      vif.prog_frame = FRAME_W'(rng.range(0, NUM_FRAMES - 1));
      vif.prog_data  = {rng.next(), rng.next()};
      foreach (active[f])
        if (active[f] && offerable(f) && (!round_robin || vif.prog_ready[f])) choices.push_back(f);
      if (choices.size() == 0 || rng.chance(gap_percent)) return;

      // Round robin takes the frame not served last. Otherwise a word that did
      // not move may give way to the other frame.
      if (round_robin) begin
        frame = choices[0];
        foreach (choices[i]) if (choices[i] != frame_last) frame = choices[i];
        frame_last = frame;
      end else if (!active[frame] || !offerable(frame) || rng.chance(switch_percent)) begin
        frame = choices[rng.range(0, choices.size()-1)];
      end
      vif.prog_valid = 1'b1;
      vif.prog_frame = FRAME_W'(frame);
      vif.prog_data = words[slot_of[frame]][word_index[frame]];
      vif.prog_err   = stream_of[frame] != null && stream_of[frame] == faulty &&
          word_index[frame] == fault_word;
    endfunction
  endclass

  // DISPATCH DRIVER
  class tb_dispatcher;
    tb_engine_vif vif;
    tb_rng rng;
    tb_scoreboard board;
    tb_prog_store programs;
    tb_hyp queue[$];
    tb_hyp queue_hold[$];
    int gap_max;
    int gap;
    int blocked_slot;  // batch slot being flushed in this cycle

    function new(tb_engine_vif vif, tb_rng rng, tb_scoreboard board, tb_prog_store programs);
      this.vif = vif;
      this.rng = rng;
      this.board = board;
      this.programs = programs;
      blocked_slot = -1;
    endfunction

    function void sample (longint cycle);
      if (vif.disp_valid && vif.disp_ready) begin
        tb_hyp h;
        h = queue.pop_front();
        h.dispatch_cycle = cycle;
        h.frame = vif.frame_busy[0] ? 1 : 0;
        board.expect_result(h);
        programs.dispatched(h);
        gap = rng.range(0, gap_max);
      end
    endfunction

    function void drive();
      vif.disp_valid = 1'b0;
      vif.disp = $bits(fth_dispatch_t)'({rng.next(), rng.next(), rng.next(), rng.next()});
      if (gap > 0) begin
        gap--;
        return;
      end
      if (queue.size() == 0 || queue[0].slot == blocked_slot) return;
      if (queue[0].prog < 0) queue[0].prog = programs.acquire(queue[0].code);
      if (queue[0].prog < 0) return;
      vif.disp_valid = 1'b1;
      vif.disp = queue[0].dispatch();
    endfunction
  endclass

  // RESULT SINK AND MONITOR
  class tb_result_sink;
    tb_engine_vif vif;
    tb_rng rng;
    int ready_percent;
    tb_hyp held[$];  // their results wait while listed

    function new(tb_engine_vif vif, tb_rng rng);
      this.vif = vif;
      this.rng = rng;
    endfunction

    function void drive();
      vif.res_ready = rng.chance(ready_percent);
      foreach (held[i]) begin
        if (vif.res_valid && int'(vif.res.slot) == held[i].slot && int'(vif.res.hyp) == held[i].hyp)
          vif.res_ready = 1'b0;
      end
    endfunction
  endclass

  class tb_monitor;
    tb_engine_vif vif;
    tb_scoreboard board;
    tb_prog_store programs;
    bit both_busy_seen;
    int corr_pulses;
    int uncorr_pulses;
    int crc_pulses;

    function new(tb_engine_vif vif, tb_scoreboard board, tb_prog_store programs);
      this.vif = vif;
      this.board = board;
      this.programs = programs;
    endfunction

    function void sample (longint cycle);
      if (vif.frame_busy == '1) both_busy_seen = 1'b1;
      corr_pulses += int'(vif.err_corr);
      uncorr_pulses += $countones(vif.err_uncorr);
      crc_pulses += int'(vif.err_uncorr[PE_ERR_CRC]);
      if (vif.res_valid) board.offered(vif.res, cycle);
      if (vif.res_valid && vif.res_ready) begin
        tb_hyp h;
        h = board.observe(vif.res, cycle);
        if (h != null && !programs.release_on_stream) programs.release_slot(h.prog);
      end
    endfunction
  endclass

  // FLUSH PLAN
  localparam int FLUSH_BEFORE_LOAD = 0;  // load request held back until after the flush
  localparam int FLUSH_IN_LOAD = 1;
  localparam int FLUSH_BEFORE_PROG = 2;  // program request held back until after the flush
  localparam int FLUSH_BEFORE_WORDS = 3;  // stream accepted, no word moved
  localparam int FLUSH_IN_PROG = 4;
  localparam int FLUSH_IN_DECODE = 5;
  localparam int FLUSH_AT_RESULT = 6;  // result held back until after the flush
  localparam int FLUSH_POINTS = 7;  // points of the flush and restart tests
  localparam int FLUSH_BEHIND_RESULT = 7;  // two results held, in the flush test only
  localparam string FLUSH_NAMES[FLUSH_POINTS+1] = '{
      "before load request",
      "during load",
      "before program request",
      "before first word",
      "during program",
      "mid-decode",
      "result waiting",
      "result behind the other frame's"
  };

  class tb_flush_plan;
    int point;
    tb_hyp target;
    int delay;  // cycles after the point's event
    int count;  // beats or words moved before the flush
    int release_delay;  // cycles from the flush to lifting the hold
    tb_hyp partner;  // result held with the target's at FLUSH_BEHIND_RESULT
    longint ready_cycle;  // first cycle with both frames' results ready
    bit fired;
    bit restart;  // a restart of the target's frame instead of a flush
  endclass

  // ENVIRONMENT
  class tb_engine_env;
    tb_engine_vif vif;
    tb_rng rng;
    longint cycle;
    int next_id;
    tb_scoreboard board;
    tb_llr_bank bank;
    tb_prog_store programs;
    tb_dispatcher dispatcher;
    tb_result_sink sink;
    tb_monitor monitor;
    fth_dec_model model;
    tb_flush_plan plan;
    bit flush_now;
    bit restart_now;
    int release_timer;
    longint restart_start;
    int restart_lengths[$];  // pulse to the end of o_restart_busy

    function new(tb_engine_vif vif, int seed);
      this.vif = vif;
      rng = new(64'(seed));
      board = new();
      board.seed = seed;
      bank = new(vif, rng, board);
      programs = new(vif, rng, board);
      dispatcher = new(vif, rng, board, programs);
      sink = new(vif, rng);
      monitor = new(vif, board, programs);
      model = new();
      restart_start = -1;
      stalls(1'b1);
    endfunction

    function void stalls(bit enable);
      bank.stall_percent = enable ? 30 : 0;
      bank.gap_percent = enable ? 15 : 0;
      bank.delay_max = enable ? 12 : 0;
      programs.stall_percent = enable ? 30 : 0;
      programs.gap_percent = enable ? 20 : 0;
      programs.switch_percent = enable ? 30 : 0;
      dispatcher.gap_max = enable ? 8 : 0;
      sink.ready_percent = enable ? 60 : 100;
    endfunction

    function void idle_inputs();
      vif.disp_valid = 1'b0;
      vif.load_req_ready = 1'b0;
      vif.load_valid = 1'b0;
      vif.load_last = 1'b0;
      vif.load_err = 1'b0;
      vif.prog_req_ready = 1'b0;
      vif.prog_valid = 1'b0;
      vif.prog_err = 1'b0;
      vif.res_ready = 1'b0;
      vif.flush_valid = 1'b0;
      vif.flush_slot = '0;
      vif.restart_valid = 1'b0;
      vif.restart_frame = '0;
    endfunction

    // Samples every handshake before the edge and drives after the falling edge.
    task run();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (vif.rst_n) begin
          dispatcher.sample(cycle);
          bank.sample();
          programs.sample(cycle);
          monitor.sample(cycle);
          if (vif.flush_valid) board.flush(int'(vif.flush_slot), cycle);
          if (vif.restart_valid) begin
            board.restart(int'(vif.restart_frame), cycle);
            restart_start = cycle;
          end
          if (restart_start >= 0 && !vif.restart_valid && !vif.restart_busy) begin
            restart_lengths.push_back(int'(cycle - restart_start));
            restart_start = -1;
          end
          plan_step();
        end
        @(negedge vif.clk);
        if (vif.rst_n) begin
          dispatcher.blocked_slot = flush_now ? plan.target.slot : -1;
          dispatcher.drive();
          bank.drive();
          programs.drive();
          sink.drive();
          vif.flush_valid = flush_now;
          vif.flush_slot = flush_now ? SLOT_W'(plan.target.slot) : '0;
          vif.restart_valid = restart_now;
          vif.restart_frame = restart_now ? FRAME_W'(plan.target.frame) : '0;
        end else begin
          idle_inputs();
        end
      end
    endtask

    task reset();
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      idle_inputs();
      repeat (8) @(negedge vif.clk);
      bank.clear();
      programs.clear();
      dispatcher.queue = {};
      dispatcher.gap = 0;
      sink.held = {};
      plan = null;
      flush_now = 1'b0;
      restart_now = 1'b0;
      restart_start = -1;
      vif.stuck = 1'b0;
      release_timer = -1;
      board.pending.delete();
      monitor.both_busy_seen = 1'b0;
      vif.rst_n = 1'b1;
    endtask

    // FLUSH POINTS
    function void lift_holds();
      bank.blocked = null;
      programs.blocked_prog = -1;
      programs.held = null;
      sink.held = {};
    endfunction

    function void arm(tb_flush_plan next);
      plan = next;
      release_timer = -1;
      case (plan.point)
        FLUSH_BEFORE_LOAD: bank.blocked = plan.target;
        FLUSH_BEFORE_WORDS: programs.held = plan.target;
        FLUSH_AT_RESULT: sink.held = {plan.target};
        FLUSH_BEHIND_RESULT: begin
          sink.held = {plan.target, plan.partner};
          plan.ready_cycle = -1;
        end
        default: ;
      endcase
    endfunction

    function bit plan_due();
      tb_hyp h;
      h = plan.target;
      case (plan.point)
        FLUSH_IN_LOAD: return bank.loading(h) && bank.beat_index >= plan.count;
        FLUSH_BEFORE_WORDS:
        return h.request_cycle >= 0 && cycle - h.request_cycle >= longint'(plan.delay);
        FLUSH_IN_PROG:
        return h.frame >= 0 && programs.stream_of[h.frame] == h &&
            programs.word_index[h.frame] >= plan.count;
        FLUSH_AT_RESULT: return h.offer_cycle >= 0 && cycle - h.offer_cycle >= longint'(plan.delay);
        FLUSH_BEHIND_RESULT: begin
          if (plan.ready_cycle < 0 && h.dispatch_cycle >= 0 && plan.partner.dispatch_cycle >= 0 &&
              vif.frame_res_valid == '1)
            plan.ready_cycle = cycle;
          return plan.ready_cycle >= 0 && cycle - plan.ready_cycle >= longint'(plan.delay);
        end
        default: return h.dispatch_cycle >= 0 && cycle - h.dispatch_cycle >= longint'(plan.delay);
      endcase
    endfunction

    // Decides at the edge whether the flush is driven in the coming cycle.
    function void plan_step();
      flush_now   = 1'b0;
      restart_now = 1'b0;
      if (release_timer == 0) lift_holds();
      if (release_timer >= 0) release_timer--;
      if (plan == null || plan.fired) return;
      if (plan.point == FLUSH_BEFORE_PROG && plan.target.prog >= 0)
        programs.blocked_prog = plan.target.prog;
      if (!plan_due()) return;

      // A restart names a frame that is still busy, and never comes during another.
      if (plan.restart) begin
        if (!board.pending.exists(
                board.key(plan.target.slot, plan.target.hyp)
            ) || vif.restart_busy || restart_start >= 0)
          return;
        restart_now = 1'b1;
      end else begin
        flush_now = 1'b1;
      end
      plan.fired = 1'b1;
      release_timer = plan.release_delay;
    endfunction

    // BACKDOOR
    task backdoor(int op, int frame, int slot, int stage, int chunk, int bank_index, int addr,
                  int bits[$]);
      int hits;
      hits = vif.backdoor_hits;
      vif.backdoor_op = op;
      vif.backdoor_frame = frame;
      vif.backdoor_slot = slot;
      vif.backdoor_stage = stage;
      vif.backdoor_chunk = chunk;
      vif.backdoor_bank = bank_index;
      vif.backdoor_addr = addr;
      vif.backdoor_count = bits.size();
      foreach (bits[i]) vif.backdoor_bits[i] = bits[i];
      vif.backdoor_request++;
      @(negedge vif.clk);
      if (op != BACKDOOR_SNAPSHOT && op != BACKDOOR_COMPARE && vif.backdoor_hits != hits + 1)
        board.fail($sformatf(
                   "backdoor operation %0d touched %0d words", op, vif.backdoor_hits - hits));
    endtask

    function bit busy();
      return dispatcher.queue.size() != 0 || board.pending.num() != 0;
    endfunction

    // Resets the engine after a hang and requeues nothing that was in flight.
    task restart();
      dispatcher.queue_hold = dispatcher.queue;
      reset();
      dispatcher.queue = dispatcher.queue_hold;
      foreach (dispatcher.queue[i]) dispatcher.queue[i].prog = -1;
    endtask

    // Waits for every queued hypothesis to report. A hypothesis without a result
    // within the limit of its dispatch fails, and the engine is reset.
    task wait_done(int limit);
      longint last_progress;
      last_progress = cycle;
      while (busy()) begin
        bit stuck;
        int reported;
        reported = board.done.size();
        @(posedge vif.clk);
        if (board.done.size() != reported) last_progress = cycle;
        stuck = cycle - last_progress > 2 * longint'(limit);
        foreach (board.pending[index]) begin
          if (cycle - board.pending[index].dispatch_cycle > longint'(limit)) stuck = 1'b1;
        end
        if (stuck) begin
          foreach (board.pending[index]) begin
            board.fail($sformatf(
                       "no result in %0d cycles: %0s",
                       cycle - board.pending[index].dispatch_cycle,
                       board.pending[index].describe()
                       ));
          end
          restart();
          last_progress = cycle;
        end
      end
      repeat (4) @(posedge vif.clk);
    endtask

    // STIMULUS
    function llr_array_t clean_llrs(bit coded[]);
      llr_array_t rx;
      rx = new[coded.size()];
      foreach (coded[k]) begin
        int level;
        level = rng.range(1, 31);
        rx[k] = coded[k] ? -level : level;
      end
      return rx;
    endfunction

    // BPSK over AWGN at the given Es/N0, quantized as the vector generator does
    function llr_array_t noisy_llrs(bit coded[], real snr_db);
      llr_array_t rx;
      real sigma;
      sigma = $sqrt(1.0 / (2.0 * (10.0 ** (snr_db / 10.0))));
      rx = new[coded.size()];
      foreach (coded[k]) begin
        real y;
        int  q;
        y = (coded[k] ? -1.0 : 1.0) + sigma * rng.gauss();
        q = $rtoi((y * LLR_SCALE >= 0.0) ? y * LLR_SCALE + 0.5 : y * LLR_SCALE - 0.5);
        rx[k] = (q > 31) ? 31 : (q < -32) ? -32 : q;
      end
      return rx;
    endfunction

    // RNTIs that agree in the masked bits give the same mask, so the list
    // differs there.
    function void distinct_rntis(bit [15:0] avoid, output bit [15:0] list[MAX_RNTIS]);
      bit [15:0] masked;
      masked = 16'((1 << DCI_MASK_LEN) - 1);
      for (int r = 0; r < MAX_RNTIS; r++) begin
        bit fresh;
        do begin
          list[r] = 16'(rng.next());
          fresh   = (list[r] & masked) != (avoid & masked);
          for (int q = 0; q < r; q++) if ((list[q] & masked) == (list[r] & masked)) fresh = 1'b0;
        end while (!fresh);
      end
    endfunction

    // New hypothesis with a random payload, the sent RNTI at a random enabled
    // index. E follows the level unless given.
    function tb_hyp make_hyp(string label, int al, int a, int e = 0);
      tb_hyp h;
      bit coded[];
      int index;
      h = new();
      h.label = label;
      h.id = next_id++;
      h.hyp = h.id % MAX_HYPS;
      h.slot = (h.id / MAX_HYPS) % NUM_SLOTS;
      h.cand = h.id % MAX_CANDS;
      h.bank = (h.id / MAX_CANDS) % NUM_BANKS;
      h.al = al;
      h.code = new(1'b1, a, (e > 0) ? e : E_PER_CCE * al);
      if (!h.code.legal) $fatal(1, "tb_engine: A %0d at AL %0d, E %0d is not legal", a, al, e);
      h.payload = new[a];
      foreach (h.payload[j]) h.payload[j] = rng.next() % 2 == 1;
      h.rnti_sent = 16'(rng.next());
      distinct_rntis(h.rnti_sent, h.rnti);
      index = rng.range(0, MAX_RNTIS - 1);
      h.rnti[index] = h.rnti_sent;
      h.rnti_en = MAX_RNTIS'(rng.next()) | (MAX_RNTIS'(1) << index);
      h.threshold = PM_MAX;
      fth_encoder::encode_dci_e(h.payload, h.rnti_sent, h.code.e, coded);
      h.rx = clean_llrs(coded);
      return h;
    endfunction

    function void set_noise(tb_hyp h, real snr_db);
      bit coded[];
      fth_encoder::encode_dci_e(h.payload, h.rnti_sent, h.code.e, coded);
      h.rx = noisy_llrs(coded, snr_db);
    endfunction

    function void predict(tb_hyp h);
      h.expected = model.decode(h.code, rate_recover(h.code, h.rx), h.rnti, h.rnti_en, h.threshold);
    endfunction

    function void queue_hyp(tb_hyp h);
      if (h.expected == null) predict(h);
      bank.put(h.bank, h.cand, h.rx);
      dispatcher.queue.push_back(h);
    endfunction

    // Every run of one (N, mode) over the legal A of a level, at both ends
    function void size_classes(int al, output int sizes[$]);
      int previous_key;
      int previous_a;
      sizes = {};
      previous_key = -1;
      previous_a = -1;
      for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
        fth_code c;
        int key;
        c = new(1'b1, a, E_PER_CCE * al);
        if (!c.legal) continue;
        key = c.n * 4 + c.mode;
        if (key != previous_key) begin
          if (previous_a >= 0 && sizes[$] != previous_a) sizes.push_back(previous_a);
          sizes.push_back(a);
        end
        previous_key = key;
        previous_a   = a;
      end
      if (previous_a >= 0 && sizes[$] != previous_a) sizes.push_back(previous_a);
    endfunction
  endclass

  `include "tb_engine_tests.svh"

endpackage
