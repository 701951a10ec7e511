package tb_llr_pkg;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_model_pkg::*;
  import fth_model_dec_pkg::*;

  typedef virtual tb_llr_if tb_llr_vif;
  typedef int llr_array_t[];

  localparam int LLR_SCALE = 8;  // quantized LLR of a noiseless symbol
  localparam int CH_MIN = -(1 << (CH_LLR_W - 1));
  localparam int CH_MAX = (1 << (CH_LLR_W - 1)) - 1;

  typedef struct packed {
    logic [LLR_DATA_W-1:0] data;
    logic [LLR_LANES-1:0]  keep;
    logic                  last;
    logic [LLR_USER_W-1:0] user;
  } tb_beat_t;

  // How a candidate is sent
  typedef enum int {
    SEND_GOOD,
    SEND_SHORT,       // TLAST one beat early
    SEND_LONG,        // no TLAST on the last beat, one beat more
    SEND_LAST_KEEP,   // wrong TKEEP on the last beat
    SEND_MID_KEEP,    // a lane missing in an inner beat
    SEND_FIRST_KEEP,  // a lane missing in the first beat
    SEND_CUT          // stops without TLAST
  } tb_send_e;

  function automatic int al_of_code(int code);
    return 1 << code;
  endfunction

  function automatic int e_of_code(int code);
    return E_PER_CCE * al_of_code(code);
  endfunction

  // RANDOM SOURCE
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

    // BPSK symbols through noise of the given standard deviation
    function llr_array_t noisy_llrs(int count, real sigma);
      llr_array_t values;
      values = new[count];
      foreach (values[k]) begin
        real y;
        int  q;
        y = (chance(50) ? 1.0 : -1.0) + sigma * gauss();
        q = $rtoi(LLR_SCALE * y + ((y < 0.0) ? -0.5 : 0.5));
        values[k] = (q > CH_MAX) ? CH_MAX : ((q < CH_MIN) ? CH_MIN : q);
      end
      return values;
    endfunction
  endclass

  // CANDIDATE
  class tb_cand;
    int bank;
    int cand;
    int al_code;
    int e;
    int llrs     [];
    int plan     [$ ];  // payload sizes to load once the candidate is complete
    int bad_words[$ ];  // bank words with an uncorrectable error

    function new(int bank, int cand, int al_code, int llrs[]);
      this.bank = bank;
      this.cand = cand;
      this.al_code = al_code;
      this.e = e_of_code(al_code);
      this.llrs = llrs;
    endfunction

    function void plan_all();
      for (int a = DCI_A_MIN; a <= DCI_A_MAX; a++) begin
        if (a + DCI_CRC_LEN <= e) plan.push_back(a);
      end
    endfunction
  endclass

  // LOAD JOB
  class tb_job;
    tb_cand cand;
    int a;
    fth_code code;
    int expected[];
    bit err_beat[];
  endclass

  // SCOREBOARD
  class tb_board;
    int passed;
    int failed;
    fth_cand_status_e exp_status[int];  // by bank * MAX_CANDS + candidate
    int exp_slot[int];
    int exp_end[NUM_BANKS];
    longint drops;
    longint errs;
    longint ecc_corr;
    longint ecc_uncorr;
    longint exp_drops;
    longint exp_errs;
    fth_log_word_t logs[$];
    fth_log_word_t exp_logs[$];
    int tready_violations;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("tb_llr: FAIL at %0t: %s", $time, what);
      end
    endfunction

    function void expect_cand(int bank, int slot, int cand, fth_cand_status_e status);
      exp_status[bank*MAX_CANDS+cand] = status;
      exp_slot[bank*MAX_CANDS+cand]   = slot;
    endfunction

    function void expect_log(int seq, int slot, int cand);
      fth_log_word_t word;
      word = '0;
      word.kind = LOG_LLR;
      word.seq = BATCH_SEQ_W'(seq);
      word.slot = SLOT_W'(slot);
      word.hyp = HYP_W'(cand);
      exp_logs.push_back(word);
    endfunction

    function void cand_event(fth_llr_cand_t ev);
      int key;
      key = int'(ev.bank) * MAX_CANDS + int'(ev.cand);
      if (!exp_status.exists(key)) begin
        check(1'b0, $sformatf(
              "unexpected event for candidate %0d of bank %0d (%s)",
              ev.cand,
              ev.bank,
              ev.status.name()
              ));
        return;
      end
      check(ev.status == exp_status[key] && int'(ev.slot) == exp_slot[key], $sformatf(
            "candidate %0d of bank %0d: event %s slot %0d, expected %s slot %0d",
            ev.cand,
            ev.bank,
            ev.status.name(),
            ev.slot,
            exp_status[key].name(),
            exp_slot[key]
            ));
      exp_status.delete(key);
    endfunction

    function void end_event(int bank);
      if (exp_end[bank] == 0) check(1'b0, $sformatf("unexpected end event for bank %0d", bank));
      else exp_end[bank]--;
    endfunction

    function bit settled();
      return exp_status.size() == 0 && exp_end[0] == 0 && exp_end[1] == 0;
    endfunction

    function void checkpoint(string label);
      string missing;
      missing = "";
      foreach (exp_status[key]) begin
        missing = {missing, $sformatf(" %0d/%0d", key / MAX_CANDS, key % MAX_CANDS)};
      end
      check(exp_status.size() == 0, $sformatf("%s: missing candidate events:%s", label, missing));
      check(exp_end[0] == 0 && exp_end[1] == 0, $sformatf(
            "%s: missing end events %0d %0d", label, exp_end[0], exp_end[1]));
      check(drops == exp_drops, $sformatf(
            "%s: CNT_LLR_DROP increments %0d, expected %0d", label, drops, exp_drops));
      check(errs == exp_errs, $sformatf(
            "%s: CNT_LLR_ERR increments %0d, expected %0d", label, errs, exp_errs));
      check(logs.size() == exp_logs.size(), $sformatf(
            "%s: %0d log entries, expected %0d", label, logs.size(), exp_logs.size()));
      foreach (exp_logs[k]) begin
        if (k < logs.size()) begin
          check(logs[k] == exp_logs[k], $sformatf(
                "%s: log entry %0d is %p, expected %p", label, k, logs[k], exp_logs[k]));
        end
      end
      check(tready_violations == 0, $sformatf(
            "%s: TREADY high in reset or scrub on %0d cycles", label, tready_violations));
      exp_status.delete();
      logs = {};
      exp_logs = {};
      exp_end = '{default: 0};
      tready_violations = 0;
    endfunction
  endclass

  typedef class tb_env;

  // STREAM DRIVER
  class tb_stream;
    tb_llr_vif vif;
    tb_rng rng;
    tb_beat_t queue[$];
    int stall_percent;
    int gaps[$];  // idle cycles after each accepted beat, ahead of stalls
    int gap_left;
    bit holding;
    longint accepted;
    longint first_cycle;
    longint last_cycle;

    function new(tb_llr_vif vif, tb_rng rng);
      this.vif = vif;
      this.rng = rng;
      first_cycle = -1;
    endfunction

    function void clear();
      queue    = {};
      gaps     = {};
      gap_left = 0;
      holding  = 1'b0;
    endfunction

    function void restart_count();
      accepted = 0;
      first_cycle = -1;
      last_cycle = -1;
    endfunction

    function bit idle();
      return queue.size() == 0 && !holding;
    endfunction

    function void sample (longint cycle);
      if (vif.tvalid && vif.tready) begin
        void'(queue.pop_front());
        holding = 1'b0;
        if (gaps.size() != 0) gap_left = gaps.pop_front();
        accepted++;
        if (first_cycle < 0) first_cycle = cycle;
        last_cycle = cycle;
      end
    endfunction

    function void drive();
      if (!holding && queue.size() != 0) begin
        if (gap_left > 0) gap_left--;
        else if (!rng.chance(stall_percent)) holding = 1'b1;
      end
      vif.tvalid = holding;
      if (holding) begin
        vif.tdata = queue[0].data;
        vif.tkeep = queue[0].keep;
        vif.tlast = queue[0].last;
        vif.tuser = queue[0].user;
      end else begin
        vif.tdata = {rng.next(), rng.next()};
        vif.tkeep = LLR_LANES'(rng.next());
        vif.tlast = rng.chance(50);
        vif.tuser = LLR_USER_W'(rng.next());
      end
    endfunction

    // Beats of one candidate. Bits 7:6 of each lane and lanes that are not
    // kept carry noise.
    function int send(int seq, int cand, int llrs[], tb_send_e how = SEND_GOOD, int cut = 0);
      int total;
      int count;
      count = (llrs.size() + LLR_LANES - 1) / LLR_LANES;
      total = 0;
      for (int b = 0; b < count + ((how == SEND_LONG) ? 1 : 0); b++) begin
        tb_beat_t beat;
        int valid;
        valid = llrs.size() - LLR_LANES * b;
        if (valid > LLR_LANES) valid = LLR_LANES;
        if (valid < 0) valid = 0;
        beat.data = {rng.next(), rng.next()};
        beat.keep = LLR_LANES'((32'(1) << valid) - 1);
        if (how == SEND_LONG && b >= count - 1) beat.keep = '1;
        for (int lane = 0; lane < valid; lane++) begin
          beat.data[8*lane+:CH_LLR_W] = CH_LLR_W'(llrs[LLR_LANES*b+lane]);
        end
        beat.last = (b == count - 1);
        beat.user = {BATCH_SEQ_W'(seq), CAND_W'(cand)};
        case (how)
          SEND_SHORT: begin
            beat.last = (b == count - 2);
          end
          SEND_LONG: beat.last = (b == count);
          SEND_LAST_KEEP: if (b == count - 1) beat.keep = beat.keep >> 1;
          SEND_MID_KEEP: if (b == 1) beat.keep[LLR_LANES-1] = 1'b0;
          SEND_FIRST_KEEP: if (b == 0) beat.keep[LLR_LANES-1] = 1'b0;
          SEND_CUT: beat.last = 1'b0;
          default: ;
        endcase
        queue.push_back(beat);
        total++;
        if (how == SEND_SHORT && b == count - 2) break;
        if (how == SEND_CUT && total == cut) break;
      end
      return total;
    endfunction

    // A candidate of one beat with TLAST and lanes 0 to lanes - 1 kept, each
    // a zero LLR
    function int send_one(int seq, int cand, int lanes);
      int llrs[];
      llrs = new[lanes];
      return send(seq, cand, llrs);
    endfunction
  endclass

  // ENGINE MODEL
  class tb_engine;
    int id;
    tb_llr_vif vif;
    tb_rng rng;
    tb_board board;
    tb_env env;
    tb_job job;
    tb_job own[$];  // jobs for this engine alone, taken ahead of the pool
    bit busy;
    bit requesting;
    bit loading;
    int delay;
    int delay_max;
    fth_llr_beat_t beats[$];
    bit errs[$];
    longint accept_cycle;
    longint last_latency;

    // Measurements
    longint loads;
    longint latency_sum[DEC_LOG_N_MAX+1];
    longint latency_count[DEC_LOG_N_MAX+1];
    longint latency_max[DEC_LOG_N_MAX+1];

    function new(int id, tb_llr_vif vif, tb_rng rng, tb_board board, tb_env env);
      this.id = id;
      this.vif = vif;
      this.rng = rng;
      this.board = board;
      this.env = env;
      delay_max = 3;
    endfunction

    function void clear();
      busy = 1'b0;
      requesting = 1'b0;
      loading = 1'b0;
      own = {};
      beats = {};
      errs = {};
    endfunction

    function void sample (longint cycle);
      if (requesting && vif.load_req_ready[id]) begin
        requesting = 1'b0;
        loading = 1'b1;
        accept_cycle = cycle;
      end else if (vif.load_valid[id]) begin
        if (!loading) board.check(1'b0, $sformatf("engine %0d: beat without a load", id));
        beats.push_back(vif.load_data[id]);
        errs.push_back(vif.load_err[id]);
        if (vif.load_last[id]) finish(cycle);
      end
    endfunction

    function void finish(longint cycle);
      int n;
      int mismatches;
      int first_bad;
      int err_mismatch;
      n = job.code.n;
      mismatches = 0;
      err_mismatch = 0;
      first_bad = -1;
      if (beats.size() == n / LLR_LANES) begin
        foreach (beats[b]) begin
          if (errs[b] != job.err_beat[b]) err_mismatch++;
          if (job.err_beat[b]) continue;
          for (int lane = 0; lane < LLR_LANES; lane++) begin
            if (int'($signed(beats[b][lane])) != job.expected[LLR_LANES*b+lane]) begin
              if (first_bad < 0) first_bad = LLR_LANES * b + lane;
              mismatches++;
            end
          end
        end
      end
      board.check(beats.size() == n / LLR_LANES && mismatches == 0 && err_mismatch == 0, $sformatf(
                  "engine %0d: load of candidate %0d bank %0d A %0d (N %0d, mode %0d): %0d beats, %0d LLRs differ (first %0d: %0d, expected %0d), %0d error flags wrong",
                  id,
                  job.cand.cand,
                  job.cand.bank,
                  job.a,
                  n,
                  job.code.mode,
                  beats.size(),
                  mismatches,
                  first_bad,
                  (first_bad >= 0) ? int'($signed(
                      beats[first_bad/16][first_bad%16]
                  )) : 0,
                  (first_bad >= 0) ? job.expected[first_bad] : 0,
                  err_mismatch
                  ));
      loads++;
      last_latency = cycle - accept_cycle + 1;
      latency_sum[job.code.n_log] += cycle - accept_cycle + 1;
      latency_count[job.code.n_log]++;
      if (cycle - accept_cycle + 1 > latency_max[job.code.n_log])
        latency_max[job.code.n_log] = cycle - accept_cycle + 1;
      beats = {};
      errs = {};
      busy = 1'b0;
      loading = 1'b0;
    endfunction

    function void drive();
      if (!busy && (own.size() != 0 || env.pool.size() != 0)) begin
        if (delay > 0) begin
          delay--;
        end else begin
          job = (own.size() != 0) ? own.pop_front() : env.pool.pop_front();
          busy = 1'b1;
          requesting = 1'b1;
          delay = rng.range(0, delay_max);
        end
      end
      vif.load_req_valid[id] = requesting;
      if (requesting) begin
        vif.load_req[id].bank = BANK_W'(job.cand.bank);
        vif.load_req[id].cand = CAND_W'(job.cand.cand);
        vif.load_req[id].n_log = LOG_N_W'(job.code.n_log);
        vif.load_req[id].e = E_W'(job.code.e);
        vif.load_req[id].k = K_W'(job.code.k);
        vif.load_req[id].mode = fth_rm_mode_e'(job.code.mode);
      end else begin
        vif.load_req[id] = fth_load_req_t'({rng.next(), rng.next()});
      end
    endfunction
  endclass

  // ENVIRONMENT
  class tb_env;
    tb_llr_vif vif;
    tb_rng rng;
    tb_board board;
    tb_stream stream;
    tb_engine engines[MAX_ENGINES];
    tb_job pool[$];
    tb_cand cands[int];
    fth_code codes[int];
    longint cycle;
    int log_ready_percent;
    int jobs_per_event;  // random extra loads queued at each complete candidate
    tb_cand done[$];  // complete candidates of the batch under load
    tb_cand load_from[$];  // candidates the extra loads pick from, when not empty

    function new(tb_llr_vif vif, int seed);
      this.vif = vif;
      rng = new(64'(seed));
      board = new();
      stream = new(vif, rng);
      foreach (engines[j]) engines[j] = new(j, vif, rng, board, this);
      log_ready_percent = 70;
    endfunction

    function fth_code code_of(int a, int e);
      int key;
      key = e * 256 + a;
      if (!codes.exists(key)) begin
        codes[key] = new(1'b1, a, e);
        if (!codes[key].legal) $fatal(1, "tb_llr: A %0d E %0d is not a legal code", a, e);
      end
      return codes[key];
    endfunction

    // Expected natural LLRs from the model, and the beats that hold a
    // position of a word with an uncorrectable error
    function tb_job make_job(tb_cand cand, int a);
      tb_job job;
      int stored;
      job = new();
      job.cand = cand;
      job.a = a;
      job.code = code_of(a, cand.e);
      job.expected = rate_recover(job.code, cand.llrs);
      job.err_beat = new[job.code.n / LLR_LANES];
      stored = (cand.e < job.code.n) ? cand.e : job.code.n;
      foreach (cand.bad_words[w]) begin
        for (
            int p = LLR_LANES * cand.bad_words[w]; p < LLR_LANES * (cand.bad_words[w] + 1); p++
        ) begin
          if (p < stored) job.err_beat[job.code.rm_index[p]/LLR_LANES] = 1'b1;
        end
      end
      return job;
    endfunction

    function void add_cand(tb_cand cand);
      cands[cand.bank*MAX_CANDS+cand.cand] = cand;
    endfunction

    function void drop_bank(int bank);
      for (int c = 0; c < MAX_CANDS; c++) begin
        if (cands.exists(bank * MAX_CANDS + c)) cands.delete(bank * MAX_CANDS + c);
      end
      done = {};
    endfunction

    function bit loads_idle();
      if (pool.size() != 0) return 1'b0;
      foreach (engines[j]) if (engines[j].busy || engines[j].own.size() != 0) return 1'b0;
      return 1'b1;
    endfunction

    function void sample ();
      cycle++;
      if ((!vif.rst_n || vif.scrub_busy) && vif.tready) board.tready_violations++;
      if (!vif.rst_n) return;
      stream.sample(cycle);
      foreach (engines[j]) engines[j].sample(cycle);
      if (vif.cand_valid) begin
        int key;
        key = int'(vif.cand.bank) * MAX_CANDS + int'(vif.cand.cand);
        board.cand_event(vif.cand);
        if (vif.cand.status == CAND_OK && cands.exists(key)) begin
          tb_cand cand;
          cand = cands[key];
          foreach (cand.plan[k]) pool.push_back(make_job(cand, cand.plan[k]));
          done.push_back(cand);
          for (int k = 0; k < jobs_per_event; k++) begin
            tb_cand pick;
            int a_max;
            if (load_from.size() != 0) pick = load_from[rng.range(0, load_from.size()-1)];
            else pick = done[rng.range(0, done.size()-1)];
            a_max = (pick.e - DCI_CRC_LEN < DCI_A_MAX) ? pick.e - DCI_CRC_LEN : DCI_A_MAX;
            pool.push_back(make_job(pick, rng.range(DCI_A_MIN, a_max)));
          end
        end
      end
      if (vif.end_valid) board.end_event(int'(vif.end_bank));
      board.drops += longint'(vif.cnt_drop_inc);
      board.errs += longint'(vif.cnt_err_inc);
      board.ecc_corr += longint'(vif.ecc_corr_inc);
      board.ecc_uncorr += longint'(vif.ecc_uncorr_inc);
      if (vif.log_valid && vif.log_ready) board.logs.push_back(vif.log_word);
    endfunction

    function void drive();
      stream.drive();
      foreach (engines[j]) engines[j].drive();
      vif.log_ready = rng.chance(log_ready_percent);
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        sample ();
        @(negedge vif.clk);
        drive();
      end
    endtask

    function void clear();
      stream.clear();
      foreach (engines[j]) engines[j].clear();
      pool = {};
      cands.delete();
      done = {};
    endfunction
  endclass

  `include "tb_llr_tests.svh"

endpackage
