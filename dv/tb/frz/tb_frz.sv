module tb_frz;
  import fth_pkg::*;
  import fth_if_pkg::*;
  import tb_frz_pkg::*;

  localparam int STREAMS = MAX_ENGINES * NUM_FRAMES;
  localparam int SLOT_WORDS = 128;
  localparam int CODE_W = 137;  // 128 data and 9 SECDED check bits
  localparam int MACRO_W = 39;
  localparam int MACRO_COLS = (CODE_W + MACRO_W - 1) / MACRO_W;
  localparam int RANDOM_OPS = 3000;

  // DUT
  logic                                                clk;
  logic                                                rst_n;
  logic                                                cmp_valid;
  logic                                                cmp_ready;
  fth_compile_req_t                                    cmp;
  logic             [  HYP_CNT_W-1:0]                  cmp_uses;
  logic                                                cmp_done_valid;
  logic             [PROG_SLOT_W-1:0]                  cmp_slot;
  logic                                                cmp_err;
  logic                                                release_valid;
  logic             [PROG_SLOT_W-1:0]                  release_slot;
  logic             [  HYP_CNT_W-1:0]                  release_count;
  logic             [MAX_ENGINES-1:0]                  prog_req_valid;
  logic             [MAX_ENGINES-1:0]                  prog_req_ready;
  fth_prog_req_t    [MAX_ENGINES-1:0]                  prog_req;
  logic             [MAX_ENGINES-1:0]                  prog_valid;
  logic             [MAX_ENGINES-1:0][    FRAME_W-1:0] prog_frame;
  logic             [MAX_ENGINES-1:0][PROG_WORD_W-1:0] prog_data;
  logic             [MAX_ENGINES-1:0]                  prog_err;
  logic             [MAX_ENGINES-1:0][ NUM_FRAMES-1:0] prog_ready;
  logic             [MAX_ENGINES-1:0]                  cancel_valid;
  logic             [MAX_ENGINES-1:0][    FRAME_W-1:0] cancel_frame;
  logic                                                emask_req_valid;
  logic                                                emask_req_ready;
  fth_emask_req_t                                      emask_req;
  logic                                                emask_valid;
  logic                                                emask_ready;
  fth_emask_beat_t                                     emask;
  logic                                                err_corr;
  logic                                                err_uncorr;

  fth_frz u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cmp_valid        (cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .i_cmp_uses         (cmp_uses),
      .o_cmp_done_valid   (cmp_done_valid),
      .o_cmp_slot         (cmp_slot),
      .o_cmp_err          (cmp_err),
      .i_release_valid    (release_valid),
      .i_release_slot     (release_slot),
      .i_release_count    (release_count),
      .i_prog_req_valid   (prog_req_valid),
      .o_prog_req_ready   (prog_req_ready),
      .i_prog_req         (prog_req),
      .o_prog_valid       (prog_valid),
      .o_prog_frame       (prog_frame),
      .o_prog_data        (prog_data),
      .o_prog_err         (prog_err),
      .i_prog_ready       (prog_ready),
      .i_prog_cancel_valid(cancel_valid),
      .i_prog_cancel_frame(cancel_frame),
      .i_emask_req_valid  (emask_req_valid),
      .o_emask_req_ready  (emask_req_ready),
      .i_emask_req        (emask_req),
      .o_emask_valid      (emask_valid),
      .i_emask_ready      (emask_ready),
      .o_emask            (emask),
      .o_err_corr         (err_corr),
      .o_err_uncorr       (err_uncorr)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_frz: FAIL %s", what);
    end
  endfunction

  longint cycle = 0;
  int corr_seen = 0;
  int uncorr_seen = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && err_corr) corr_seen <= corr_seen + 1;
    if (rst_n && err_uncorr) uncorr_seen <= uncorr_seen + 1;
  end

  // SHARED STATE
  frz_codes      codes;
  frz_expect     expect_programs;
  frz_slot_model slots;

  // ENGINE AGENTS
  // Each engine frame takes one use at a time: it requests the program,
  // takes words under random ready, and checks them, or cancels part way.
  typedef enum {
    A_IDLE,
    A_REQ,
    A_STREAM
  } agent_state_e;

  agent_state_e agent_state      [    STREAMS];
  int           agent_slot       [    STREAMS];
  entry_q_t     agent_expect     [    STREAMS];
  entry_q_t     agent_got        [    STREAMS];
  bit           agent_ended      [    STREAMS];
  int           agent_words      [    STREAMS];
  int           agent_cancel_at  [    STREAMS];  // words before a cancel, -1 for none
  int           agent_err_word   [    STREAMS];  // word expected with an error, -1 for none
  int           agent_err_seen   [    STREAMS];  // first word seen with an error, -1 for none
  bit           agent_slow       [    STREAMS];  // ready one cycle in eight
  longint       agent_start      [    STREAMS];
  longint       agent_end        [    STREAMS];
  int           req_frame        [MAX_ENGINES];  // frame whose request is on the port
  int           ready_pct = 70;
  int           cancels_done = 0;
  int           streams_done = 0;

  function automatic void agents_clear();
    for (int f = 0; f < STREAMS; f++) begin
      agent_state[f]     = A_IDLE;
      agent_got[f]       = {};
      agent_cancel_at[f] = -1;
      agent_err_word[f]  = -1;
      agent_slow[f]      = 1'b0;
    end
    for (int e = 0; e < MAX_ENGINES; e++) req_frame[e] = -1;
  endfunction

  function automatic void agent_finish(int f, bit cancelled);
    bit match;
    match = 1'b1;
    for (int i = 0; i < agent_got[f].size(); i++) begin
      // The entries of a word with an uncorrectable error carry no meaning.
      if (i / PROG_WORD_ENTRIES == agent_err_word[f]) continue;
      if (i >= agent_expect[f].size() || agent_got[f][i] != agent_expect[f][i]) begin
        if (match) begin
          $display("tb_frz: stream %0d slot %0d entry %0d got %08h expected %08h", f, agent_slot[f],
                   i, agent_got[f][i], (i < agent_expect[f].size()) ? agent_expect[f][i] : 32'hx);
        end
        match = 1'b0;
      end
    end
    if (cancelled) begin
      check(match, $sformatf("stream %0d prefix before cancel", f));
      cancels_done++;
    end else begin
      check(match && (agent_got[f].size() == agent_expect[f].size()), $sformatf(
            "stream %0d program of slot %0d (%0d of %0d entries)",
            f,
            agent_slot[f],
            agent_got[f].size(),
            agent_expect[f].size()
            ));
      check(agent_err_seen[f] == agent_err_word[f], $sformatf(
            "stream %0d error word %0d, expected %0d", f, agent_err_seen[f], agent_err_word[f]));
      streams_done++;
    end
    slots.streaming[agent_slot[f]]--;
    agent_end[f]   = cycle;
    agent_state[f] = A_IDLE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prog_req_valid <= '0;
      prog_ready     <= '0;
      cancel_valid   <= '0;
      agents_clear();
    end else begin
      cancel_valid <= '0;
      for (int e = 0; e < MAX_ENGINES; e++) begin
        // delivered word
        if (prog_valid[e]) begin
          int f;
          f = e * NUM_FRAMES + int'(prog_frame[e]);
          if (agent_state[f] != A_STREAM) begin
            check(1'b0, $sformatf("word for frame %0d that streams nothing", f));
          end else begin
            if (prog_err[e] && agent_err_seen[f] < 0) agent_err_seen[f] = agent_words[f];
            agent_words[f]++;
            for (int lane = 0; lane < PROG_WORD_ENTRIES; lane++) begin
              bit [31:0] word_entry;
              word_entry = prog_data[e][lane*PROG_ENTRY_W+:PROG_ENTRY_W];
              if (!agent_ended[f]) begin
                agent_got[f].push_back(word_entry);
                if (word_entry[31:28] == OP_END) agent_ended[f] = 1'b1;
              end
            end
            if (agent_ended[f]) agent_finish(f, 1'b0);
          end
        end

        // request handshake
        if (prog_req_valid[e] && prog_req_ready[e]) begin
          int f;
          f = e * NUM_FRAMES + int'(prog_req[e].frame);
          agent_state[f] = A_STREAM;
          agent_start[f] = cycle;
          slots.held[agent_slot[f]]--;
          slots.streaming[agent_slot[f]]++;
          req_frame[e] = -1;
          prog_req_valid[e] <= 1'b0;
        end
        if (req_frame[e] < 0) begin
          for (int fr = 0; fr < NUM_FRAMES; fr++) begin
            int f;
            f = e * NUM_FRAMES + fr;
            if (req_frame[e] < 0 && agent_state[f] == A_REQ) begin
              req_frame[e] = f;
              prog_req_valid[e] <= 1'b1;
              prog_req[e].frame <= FRAME_W'(fr);
              prog_req[e].prog  <= PROG_SLOT_W'(agent_slot[f]);
            end
          end
        end

        // cancel
        for (int fr = 0; fr < NUM_FRAMES; fr++) begin
          int f;
          f = e * NUM_FRAMES + fr;
          if (agent_state[f] == A_STREAM && agent_cancel_at[f] >= 0
              && agent_words[f] >= agent_cancel_at[f] && !cancel_valid[e]) begin
            cancel_valid[e] <= 1'b1;
            cancel_frame[e] <= FRAME_W'(fr);
            agent_finish(f, 1'b1);
            break;
          end
        end

        // ready
        for (int fr = 0; fr < NUM_FRAMES; fr++) begin
          if (agent_slow[e*NUM_FRAMES+fr]) prog_ready[e][fr] <= (cycle % 8 == 0);
          else prog_ready[e][fr] <= ($urandom_range(99) < ready_pct);
        end
      end
    end
  end

  // ENCODE AGENT
  // Sends the queued requests in order and checks every answer beat against
  // the model. A reset drops the requests the design holds.
  frz_enc_queue_t enc_queue;
  frz_enc_queue_t enc_sent;
  int             enc_ready_pct = 100;
  bit             enc_hold_ready = 1'b0;  // keep ready low
  bit             enc_arm_in_reset = 1'b0;  // drive the next request while reset is asserted
  bit             rst_n_prev = 1'b0;
  int             enc_done = 0;
  int             enc_beats_seen = 0;
  int             enc_errors_seen = 0;

  function automatic void enc_drive_next();
    if (enc_queue.size() > 0) begin
      emask_req_valid <= 1'b1;
      emask_req.k     <= ENC_K_W'(enc_queue[0].k);
      emask_req.e     <= ENC_E_W'(enc_queue[0].e);
    end else begin
      emask_req_valid <= 1'b0;
    end
  endfunction

  function automatic void enc_check_beat();
    frz_enc_job job;
    int         b;
    bit         err_expected;
    if (enc_sent.size() == 0) begin
      check(1'b0, "mask beat with no request outstanding");
      return;
    end
    job = enc_sent[0];
    b = job.seen;
    err_expected = (job.err_from >= 0) && (b >= job.err_from);
    enc_beats_seen++;
    if (emask.err) enc_errors_seen++;
    if (b == 0) job.first_beat = cycle;
    check(int'(emask.n_log) == job.code.n_log && int'(emask.mode) == job.code.mode, $sformatf(
          "%s beat %0d: n_log %0d mode %0d", job.name(), b, emask.n_log, emask.mode));
    check(emask.last == (b == job.beats - 1), $sformatf(
          "%s beat %0d of %0d: last %0d", job.name(), b, job.beats, emask.last));
    check(emask.err == err_expected, $sformatf(
          "%s beat %0d: err %0d, expected %0d", job.name(), b, emask.err, err_expected));
    if (!err_expected) begin
      check(emask.info == job.info[b] && emask.pc == job.pc[b], $sformatf(
            "%s beat %0d: info %016h pc %016h, expected %016h %016h",
            job.name(),
            b,
            emask.info,
            emask.pc,
            job.info[b],
            job.pc[b]
            ));
    end
    job.seen++;
    if (emask.last || job.seen >= job.beats) begin
      job.finished = cycle;
      void'(enc_sent.pop_front());
      enc_done++;
    end
  endfunction

  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (!rst_n) begin
      enc_sent.delete();
      emask_ready <= 1'b0;
      if (enc_arm_in_reset) enc_drive_next();
      else emask_req_valid <= 1'b0;
    end else begin
      if (!rst_n_prev && emask_req_valid) begin
        check(emask_req_ready, "mask request not taken in the first cycle after reset");
      end
      if (emask_valid && emask_ready) enc_check_beat();
      if (emask_req_valid && emask_req_ready) begin
        enc_queue[0].accepted = cycle;
        enc_sent.push_back(enc_queue.pop_front());
        enc_drive_next();
      end else if (!emask_req_valid) begin
        enc_drive_next();
      end
      emask_ready <= !enc_hold_ready && ($urandom_range(99) < enc_ready_pct);
    end
  end

  task automatic enc_wait_idle(int limit = 200000);
    int waited;
    waited = 0;
    while ((enc_queue.size() > 0 || enc_sent.size() > 0) && waited < limit) begin
      step();
      waited++;
    end
    check(waited < limit, $sformatf(
          "encode answers did not finish (%0d queued, %0d sent)", enc_queue.size(), enc_sent.size()
          ));
  endtask

  // SEQUENCER
  // Runs on the falling edge, so its bookkeeping never races the agents.
  int compile_max = 0;
  int compile_max_a = 0;
  int compile_max_al = 0;
  int compile_worst_code = -1;  // cycles of the longest program
  int longest_entries = 0;
  int longest_a = 0;
  int longest_al = 0;
  int misses = 0;
  int hits = 0;
  int errors_returned = 0;
  int last_cmp_wait = 0;  // cycles the last compile request waited for ready

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic request_compile(input frz_code_t code, input int uses, output int slot,
                                 output bit err, output int cycles, input bit first_cycle = 0);
    longint start;
    int     expect_slot;
    bit     may_fail;
    bit     must_fail;
    expect_slot = slots.find(code.key);
    may_fail    = !slots.surely_free_exists();
    must_fail   = slots.surely_full();

    cmp_valid   = 1'b1;
    cmp.n_log   = LOG_N_W'(code.n_log);
    cmp.e       = E_W'(code.e);
    cmp.k       = K_W'(code.k);
    cmp.mode    = fth_rm_mode_e'(code.mode);
    cmp_uses    = HYP_CNT_W'(uses);
    #0.1;
    if (first_cycle) check(cmp_ready, "compile request not taken in the first cycle after reset");
    last_cmp_wait = 0;
    while (!cmp_ready) begin
      step();
      last_cmp_wait++;
    end
    step();
    cmp_valid = 1'b0;
    start     = cycle;
    while (!cmp_done_valid) step();
    cycles = int'(cycle - start);
    slot   = int'(cmp_slot);
    err    = cmp_err;
    step();

    if (expect_slot >= 0) begin
      hits++;
      check(!err && slot == expect_slot, $sformatf(
            "A=%0d AL=%0d resident in slot %0d, got slot %0d err %0d",
            code.a,
            code.al,
            expect_slot,
            slot,
            err
            ));
      check(cycles == 1, $sformatf("hit answered after %0d cycles", cycles));
    end else if (err) begin
      errors_returned++;
      check(cycles == 1, $sformatf("refusal answered after %0d cycles", cycles));
      check(may_fail, $sformatf("A=%0d AL=%0d refused with a free slot", code.a, code.al));
    end else begin
      misses++;
      check(!must_fail, $sformatf("A=%0d AL=%0d compiled with every slot held", code.a, code.al));
      check(slots.held[slot] == 0, $sformatf(
            "compile into slot %0d with %0d uses held", slot, slots.held[slot]));
      slots.key[slot] = code.key;
      if (cycles > compile_max) begin
        compile_max    = cycles;
        compile_max_a  = code.a;
        compile_max_al = code.al;
      end
    end
    if (!err) slots.held[slot] += uses;
  endtask

  task automatic wait_agent(output int f);
    f = -1;
    while (f < 0) begin
      for (int g = 0; g < STREAMS; g++) begin
        int candidate;
        candidate = (g + int'($urandom_range(STREAMS - 1))) % STREAMS;
        if (f < 0 && agent_state[candidate] == A_IDLE) f = candidate;
      end
      if (f < 0) step();
    end
  endtask

  task automatic give_use(input int slot, input frz_code_t code, input int cancel_at = -1,
                          input int err_word = -1);
    int f;
    give_use_to(slot, code, cancel_at, err_word, f);
  endtask

  task automatic give_use_to(input int slot, input frz_code_t code, input int cancel_at,
                             input int err_word, output int f);
    wait_agent(f);
    agent_slot[f]      = slot;
    agent_expect[f]    = expect_programs.entries_of(code);
    agent_got[f]       = {};
    agent_ended[f]     = 1'b0;
    agent_words[f]     = 0;
    agent_cancel_at[f] = cancel_at;
    agent_err_word[f]  = err_word;
    agent_err_seen[f]  = -1;
    agent_state[f]     = A_REQ;
  endtask

  task automatic release_uses(input int slot, input int count);
    release_valid = 1'b1;
    release_slot  = PROG_SLOT_W'(slot);
    release_count = HYP_CNT_W'(count);
    step();
    release_valid = 1'b0;
    slots.held[slot] -= count;
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    while (waited < 20000) begin
      bit busy;
      busy = 1'b0;
      for (int f = 0; f < STREAMS; f++) if (agent_state[f] != A_IDLE) busy = 1'b1;
      if (!busy) break;
      step();
      waited++;
    end
    check(waited < 20000, "streams did not finish");
  endtask

  task automatic check_refs_zero(string phase);
    step(4);
    for (int s = 0; s < NUM_PROG_SLOTS; s++) begin
      check(u_dut.refs_r[s] == '0, $sformatf(
            "%s: slot %0d keeps %0d uses", phase, s, u_dut.refs_r[s]));
    end
  endtask

  task automatic apply_reset(int length);
    rst_n         = 1'b0;
    cmp_valid     = 1'b0;
    release_valid = 1'b0;
    step(length);
    check(!cmp_ready && (prog_req_ready == '0) && !emask_req_ready && !emask_valid,
          "a port is ready or valid during reset");
    slots.clear();
    rst_n = 1'b1;
  endtask

  function automatic frz_code_t find_code(int a, int al);
    foreach (codes.list[i])
    if (codes.list[i].a == a && codes.list[i].al == al) return codes.list[i];
    $fatal(1, "tb_frz: no code A=%0d AL=%0d", a, al);
  endfunction

  // BACKDOOR
  event flip_event;
  int   flip_addr;
  int   flip_bit;

  for (genvar c = 0; c < MACRO_COLS; c++) begin : g_door
    always @(flip_event) begin
      if (flip_bit / MACRO_W == c) begin
        u_dut.u_store.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_macro.u_macro.flip_bit(
            11'(flip_addr), 6'(flip_bit % MACRO_W));
      end
    end
  end

  task automatic flip_store_bit(int slot, int word, int bit_index);
    flip_addr = slot * SLOT_WORDS + word;
    flip_bit  = bit_index;
    ->flip_event;
    #0;
  endtask

  // PHASES
  task automatic phase_sweep();
    int slot;
    bit err;
    int cycles;
    int al8_slot;
    $display("tb_frz: sweep of %0d legal DCI codes", codes.list.size());
    ready_pct = 70;
    foreach (codes.list[i]) begin
      frz_code_t code;
      entry_q_t  entries;
      code    = codes.list[i];
      entries = expect_programs.entries_of(code);
      if (entries.size() > longest_entries) begin
        longest_entries = entries.size();
        longest_a       = code.a;
        longest_al      = code.al;
      end
      request_compile(code, 1, slot, err, cycles);
      check(!err, $sformatf("sweep A=%0d AL=%0d refused", code.a, code.al));
      if (err) continue;
      if (code.al == 8) al8_slot = slot;
      if (code.al == 16) begin
        check(slot == al8_slot, $sformatf(
              "A=%0d AL 16 slot %0d, AL 8 slot %0d", code.a, slot, al8_slot));
      end
      if (code.a == longest_a && code.al == longest_al && cycles > 3) compile_worst_code = cycles;
      give_use(slot, code);
    end
    wait_idle();
    check_refs_zero("sweep");
    check((longest_entries + PROG_WORD_ENTRIES - 1) / PROG_WORD_ENTRIES <= SLOT_WORDS,
          "longest program fits a slot");
  endtask

  task automatic phase_rate(output real rate_all, output real rate_one);
    int        slot;
    bit        err;
    int        cycles;
    frz_code_t code;
    longint    first;
    longint    last;
    int        words;
    int        agent;
    code      = find_code(longest_a, longest_al);
    ready_pct = 100;
    words     = (longest_entries + PROG_WORD_ENTRIES - 1) / PROG_WORD_ENTRIES;

    request_compile(code, 1, slot, err, cycles);
    give_use_to(slot, code, -1, -1, agent);
    wait_idle();
    rate_one = real'(words) / real'(agent_end[agent] - agent_start[agent]);

    request_compile(code, STREAMS, slot, err, cycles);
    for (int f = 0; f < STREAMS; f++) begin
      agent_start[f] = 0;
      agent_end[f]   = 0;
      give_use(slot, code);
    end
    wait_idle();
    first = agent_start[0];
    last  = agent_end[0];
    for (int f = 1; f < STREAMS; f++) begin
      if (agent_start[f] < first) first = agent_start[f];
      if (agent_end[f] > last) last = agent_end[f];
    end
    rate_all = real'(STREAMS * words) / real'(last - first);
    check_refs_zero("rate");
  endtask

  task automatic phase_random();
    frz_code_t pool     [$];
    int        pool_keys[int];
    int        held_slot[$];
    frz_code_t held_code[$];
    $display("tb_frz: %0d random operations", RANDOM_OPS);
    while (pool.size() < 24) begin
      frz_code_t code;
      code = codes.list[$urandom_range(codes.list.size()-1)];
      if (!pool_keys.exists(code.key)) begin
        pool_keys[code.key] = 1;
        pool.push_back(code);
      end
    end

    for (int op = 0; op < RANDOM_OPS; op++) begin
      int choice;
      choice    = $urandom_range(99);
      ready_pct = 40 + $urandom_range(60);
      if (choice < 30 && held_slot.size() < 48) begin
        int        slot;
        bit        err;
        int        cycles;
        int        uses;
        frz_code_t code;
        code = pool[$urandom_range(pool.size()-1)];
        uses = 1 + $urandom_range(3);
        request_compile(code, uses, slot, err, cycles);
        if (!err) begin
          repeat (uses) begin
            held_slot.push_back(slot);
            held_code.push_back(code);
          end
        end
      end else if (choice < 70 && held_slot.size() > 0) begin
        int pick;
        int cancel_at;
        pick      = $urandom_range(held_slot.size() - 1);
        cancel_at = ($urandom_range(99) < 20) ? $urandom_range(30) : -1;
        give_use(held_slot[pick], held_code[pick], cancel_at);
        held_slot.delete(pick);
        held_code.delete(pick);
      end else if (choice < 85 && held_slot.size() > 0) begin
        int pick;
        int slot;
        int count;
        int total;
        pick  = $urandom_range(held_slot.size() - 1);
        slot  = held_slot[pick];
        total = 0;
        foreach (held_slot[i]) if (held_slot[i] == slot) total++;
        count = 1 + $urandom_range(total - 1);
        release_uses(slot, count);
        for (int i = held_slot.size() - 1; i >= 0 && count > 0; i--) begin
          if (held_slot[i] == slot) begin
            held_slot.delete(i);
            held_code.delete(i);
            count--;
          end
        end
      end else begin
        step(1 + $urandom_range(40));
      end
    end

    while (held_slot.size() > 0) begin
      give_use(held_slot[0], held_code[0]);
      held_slot.delete(0);
      held_code.delete(0);
    end
    wait_idle();
    check_refs_zero("random");
  endtask

  task automatic phase_errors();
    frz_code_t code;
    frz_code_t other;
    int        slot;
    int        slot_again;
    bit        err;
    int        cycles;
    int        corr_before;
    int        uncorr_before;
    $display("tb_frz: memory errors");
    ready_pct = 80;
    code      = find_code(100, 4);
    other     = code;

    // single error, corrected
    request_compile(code, 3, slot, err, cycles);
    check(!err, "error phase compile");
    wait_idle();
    corr_before = corr_seen;
    flip_store_bit(slot, 5, 17);
    give_use(slot, code);
    wait_idle();
    check(corr_seen == corr_before + 1, $sformatf(
          "%0d corrected errors, expected 1", corr_seen - corr_before));

    // double error, reported on its word and the slot dropped
    uncorr_before = uncorr_seen;
    flip_store_bit(slot, 5, 100);
    give_use(slot, code, -1, 5);
    wait_idle();
    check(uncorr_seen == uncorr_before + 1, $sformatf(
          "%0d uncorrectable errors, expected 1", uncorr_seen - uncorr_before));
    slots.key[slot] = -1;
    request_compile(code, 1, slot_again, err, cycles);
    check(!err && slot_again != slot && cycles > 3, $sformatf(
          "after the error the code came back in slot %0d, was %0d", slot_again, slot));
    give_use(slot_again, code);
    release_uses(slot, 1);
    wait_idle();

    // the dropped slot is taken before any resident one
    foreach (codes.list[i]) begin
      if (other.key == code.key && codes.list[i].key != code.key && slots.find(
          codes.list[i].key
          ) < 0) begin
        other = codes.list[i];
      end
    end
    request_compile(other, 1, slot_again, err, cycles);
    check(!err && slot_again == slot, $sformatf(
          "empty slot %0d not reused, got %0d", slot, slot_again));
    give_use(slot_again, other);
    wait_idle();
    check_refs_zero("errors");

    // parity error in the column buffer fails the compile
    uncorr_before = uncorr_seen;
    apply_reset(3);
    cmp_valid = 1'b1;
    cmp.n_log = LOG_N_W'(code.n_log);
    cmp.e     = E_W'(code.e);
    cmp.k     = K_W'(code.k);
    cmp.mode  = fth_rm_mode_e'(code.mode);
    cmp_uses  = HYP_CNT_W'(1);
    step();
    cmp_valid = 1'b0;
    while (!u_dut.u_crc.o_ready) step();
    u_dut.u_crc.u_columns.flip_bit(6'd0, 7'd5);
    while (!cmp_done_valid) step();
    check(cmp_err, "column parity error did not fail the compile");
    step(2);
    check(uncorr_seen == uncorr_before + 1, "column parity error not counted");
    request_compile(code, 1, slot, err, cycles);
    check(!err, "compile after a parity error");
    give_use(slot, code);
    wait_idle();
    check_refs_zero("parity");
  endtask

  // With ready one cycle in eight the FIFO refills between words, so a
  // cancel after word W-4 meets the read of the last word, W-5 comes one
  // read earlier and W-3 one read later.
  task automatic phase_cancel_edges();
    frz_code_t code;
    int        slot;
    bit        err;
    int        cycles;
    int        words;
    int        f;
    $display("tb_frz: cancels around the last read");
    code  = find_code(140, 8);
    words = (expect_programs.entries_of(code).size() + PROG_WORD_ENTRIES - 1) / PROG_WORD_ENTRIES;
    for (int offset = 5; offset >= 3; offset--) begin
      request_compile(code, 1, slot, err, cycles);
      check(!err, "cancel edge compile");
      give_use_to(slot, code, words - offset, -1, f);
      agent_slow[f] = 1'b1;
      wait_idle();
      agent_slow[f] = 1'b0;
      check_refs_zero($sformatf("cancel after word %0d of %0d", words - offset, words));
    end
  endtask

  task automatic phase_reset();
    frz_code_t code;
    int        slot;
    bit        err;
    int        cycles;
    $display("tb_frz: reset under traffic");
    ready_pct = 50;
    code      = find_code(140, 8);
    request_compile(code, 6, slot, err, cycles);
    for (int i = 0; i < 6; i++) give_use(slot, code);
    step(20);

    // reset with streams running and a compile half done
    cmp_valid = 1'b1;
    cmp.n_log = LOG_N_W'(7);
    cmp.e     = E_W'(108);
    cmp.k     = K_W'(60);
    cmp.mode  = RM_SHORTEN;
    cmp_uses  = HYP_CNT_W'(1);
    step(60);
    apply_reset(4);

    // a request in the first cycle after reset
    code = find_code(36, 1);
    request_compile(code, 2, slot, err, cycles, 1'b1);
    check(!err && cycles > 3, "first compile after reset");
    give_use(slot, code);
    give_use(slot, code);
    wait_idle();
    check_refs_zero("reset");
  endtask

  // ENCODE PHASES
  function automatic int crc_length(int a);
    return (a <= 19) ? 6 : 11;
  endfunction

  function automatic bit uci_legal(int a, int e);
    int k;
    int n_pc;
    k    = a + crc_length(a);
    n_pc = (k >= 18 && k <= 25) ? 3 : 0;
    if (a < 12 || a > 1012 || e > ENC_E_MAX) return 1'b0;
    if (a >= 360 && e >= 1088) return 1'b0;
    return k + n_pc <= e;
  endfunction

  function automatic frz_enc_job uci_job(int a, int e);
    frz_enc_job job;
    job = new(a, a + crc_length(a), e);
    return job;
  endfunction

  function automatic frz_enc_job random_uci_job();
    forever begin
      int a;
      int k;
      int e;
      a = ($urandom_range(1) == 1) ? 12 + $urandom_range(1000) : 12 + $urandom_range(28);
      k = a + crc_length(a);
      if ($urandom_range(1) == 1) e = k + $urandom_range(ENC_E_MAX - k);
      else e = k + $urandom_range(3 * k + 200);
      if (uci_legal(a, e)) return uci_job(a, e);
    end
  endfunction

  int enc_latency_first[int];  // by n_log, request taken to first beat, ready high
  int enc_latency_last[int];  // by n_log, request taken to last beat
  int enc_size_codes = 0;

  // One code for every pair of N and mode that a legal (A, E) reaches. The
  // model decides N and the mode. Puncturing at N = 32 needs K <= 13, so it
  // is the only pair out of reach.
  task automatic phase_enc_sizes();
    int a_list[$] = '{12, 13, 16, 19, 20, 24, 30, 40, 60, 100, 150, 250, 359, 500, 700, 1012};
    frz_enc_job found[int];
    $display("tb_frz: encode masks of every code size and mode");
    foreach (a_list[i]) begin
      int a;
      int e;
      a = a_list[i];
      e = a + crc_length(a);
      while (e <= ENC_E_MAX) begin
        if (uci_legal(a, e)) begin
          frz_enc_job job;
          int         key;
          job = uci_job(a, e);
          key = job.code.n_log * 4 + job.code.mode;
          if (!found.exists(key)) found[key] = job;
        end
        e += (e / 24 > 1) ? e / 24 : 1;
      end
    end
    enc_size_codes = found.size();
    check(found.size() == 17, $sformatf("%0d of 17 pairs of N and mode found", found.size()));
    enc_ready_pct = 100;
    foreach (found[key]) begin
      frz_enc_job job;
      job = found[key];
      enc_queue.push_back(job);
      enc_wait_idle();
      enc_latency_first[job.code.n_log] = int'(job.first_beat - job.accepted);
      enc_latency_last[job.code.n_log]  = int'(job.finished - job.accepted);
      $display("tb_frz:   %s answered after %0d cycles, last beat after %0d", job.name(),
               job.first_beat - job.accepted, job.finished - job.accepted);
    end
  endtask

  task automatic phase_enc_boundaries();
    int k_list [$] = '{17, 18, 20, 25, 26};
    int large_a[$] = '{12, 19, 20, 100, 200, 359};
    int a_max_e[$] = '{1023, 1024, 1050, 1087};
    int count;
    $display("tb_frz: encode boundaries");
    enc_ready_pct = 70;
    count = 0;

    // PC bits at K = 18 to 25 and the minimum-weight row above E - K + 3 = 192
    foreach (k_list[i]) begin
      int k;
      int e_list[$];
      k = k_list[i];
      e_list = '{k + 3, k + 40, k + 188, k + 189, k + 190, k + 400, 1000, ENC_E_MAX};
      foreach (e_list[j]) begin
        frz_enc_job job;
        if (k >= 18 && k <= 25) job = uci_job(k - 6, e_list[j]);
        else job = new(0, k, e_list[j]);
        check(job.built, $sformatf("boundary code %s not built by the model", job.name()));
        enc_queue.push_back(job);
        count++;
      end
    end

    // E = 8,192 and A = 1,012
    foreach (large_a[i]) begin
      enc_queue.push_back(uci_job(large_a[i], ENC_E_MAX));
      count++;
    end
    foreach (a_max_e[i]) begin
      enc_queue.push_back(uci_job(1012, a_max_e[i]));
      count++;
    end

    // Fewer positions than K + n_PC: every beat carries err
    begin
      frz_enc_job job;
      job = new(0, 100, 60);
      check(!job.built, "K = 100, E = 60 built by the model");
      enc_queue.push_back(job);
      job = new(0, 40, 21);
      enc_queue.push_back(job);
      count += 2;
    end
    enc_wait_idle();
    $display("tb_frz:   %0d boundary codes", count);
  endtask

  // Punctured UCI codes whose information set changes when one position
  // fewer is pre-frozen or the punctured set comes from a shorter pattern,
  // as (A, E). They are the vectors that the UCI vector file lists as
  // affected.
  localparam int PREFREEZE_CODES = 67;
  // verilog_format: off
  localparam int PREFREEZE_A[PREFREEZE_CODES] = '{
      24, 24, 60, 60, 100, 100, 180, 180, 300, 300, 15, 31, 13, 13, 29, 28,
      64, 65, 114, 136, 98, 134, 155, 144, 144, 154, 155, 212, 237, 232, 223, 239,
      239, 244, 244, 263, 263, 264, 264, 264, 263, 265, 266, 263, 266, 265, 266, 267,
      266, 280, 257, 245, 234, 252, 322, 327, 328, 307, 305, 302, 323, 312, 307, 335,
      352, 371, 365
  };
  localparam int PREFREEZE_E[PREFREEZE_CODES] = '{
      96, 97, 192, 193, 384, 385, 768, 769, 768, 769, 48, 96, 48, 49, 96, 97,
      192, 193, 289, 384, 385, 386, 387, 388, 389, 392, 393, 577, 578, 579, 580, 581,
      582, 583, 584, 627, 628, 629, 630, 631, 632, 633, 634, 635, 636, 637, 638, 639,
      640, 768, 769, 770, 771, 772, 773, 774, 775, 776, 777, 784, 785, 800, 801, 832,
      833, 896, 897
  };
  // verilog_format: on

  task automatic phase_enc_prefreeze();
    $display("tb_frz: %0d punctured codes that depend on the pre-freeze rule", PREFREEZE_CODES);
    enc_ready_pct = 80;
    for (int i = 0; i < PREFREEZE_CODES; i++) begin
      frz_enc_job job;
      job = uci_job(PREFREEZE_A[i], PREFREEZE_E[i]);
      check(job.code.mode == 1, $sformatf("%s does not puncture", job.name()));
      enc_queue.push_back(job);
      if (enc_queue.size() > 8) enc_wait_idle();
    end
    enc_wait_idle();
  endtask

  task automatic phase_enc_random(int count);
    $display("tb_frz: %0d random legal encode codes", count);
    for (int i = 0; i < count; i++) begin
      enc_ready_pct = 40 + $urandom_range(60);
      enc_queue.push_back(random_uci_job());
      if (enc_queue.size() > 8) enc_wait_idle();
    end
    enc_wait_idle();
  endtask

  int meet_dec_wait_max = 0;
  int meet_enc_wait_max = 0;
  int meet_enc_total_max = 0;
  int meet_dec_count = 0;
  int meet_enc_count = 0;
  int enc_turn_wait = 0;
  int enc_turn_wait_max = 0;

  // Cycles an encode request that may start loses to decode compiles
  always @(posedge clk) begin
    if (!rst_n || u_dut.enc_start) begin
      enc_turn_wait <= 0;
    end else if (u_dut.enc_wait && (u_dut.dec_start
                 || (u_dut.state_r != u_dut.C_IDLE && !u_dut.enc_job_r))) begin
      enc_turn_wait <= enc_turn_wait + 1;
      if (enc_turn_wait + 1 > enc_turn_wait_max) enc_turn_wait_max <= enc_turn_wait + 1;
    end
  end

  // Decode compiles and encode masks back to back. A compile request waits
  // from valid to ready. An encode request waits for decode compiles while
  // it could start, and its total wait is the time from the request being
  // taken to its first beat, less the time the same code size takes alone.
  task automatic phase_meet();
    frz_enc_job jobs        [$];
    frz_code_t  pool        [$];
    int         decode_done;
    $display("tb_frz: decode compiles and encode masks meeting");
    enc_turn_wait_max = 0;
    enc_ready_pct = 100;
    for (int i = 0; i < 24; i++) jobs.push_back(random_uci_job());
    for (int i = 0; i < 40; i++) pool.push_back(codes.list[$urandom_range(codes.list.size()-1)]);
    // No program stays resident, so every decode request compiles, and the
    // store scrub is over before the two sides meet.
    apply_reset(2);
    step(NUM_PROG_SLOTS * SLOT_WORDS + 4);
    decode_done = 0;
    fork
      begin
        foreach (jobs[i]) enc_queue.push_back(jobs[i]);
        enc_wait_idle();
      end
      begin
        foreach (pool[i]) begin
          int slot;
          bit err;
          int cycles;
          if (slots.find(pool[i].key) >= 0) continue;
          request_compile(pool[i], 1, slot, err, cycles);
          check(!err, "meeting compile refused");
          if (last_cmp_wait > meet_dec_wait_max) meet_dec_wait_max = last_cmp_wait;
          meet_dec_count++;
          if (!err) release_uses(slot, 1);
        end
        decode_done = 1;
      end
    join
    meet_enc_wait_max = enc_turn_wait_max;
    foreach (jobs[i]) begin
      int alone;
      int waited;
      alone = enc_latency_first.exists(jobs[i].code.n_log) ? enc_latency_first[jobs[i].code.n_log] :
          0;
      waited = int'(jobs[i].first_beat - jobs[i].accepted) - alone;
      if (waited > meet_enc_total_max) meet_enc_total_max = waited;
      meet_enc_count++;
    end
    // An encode mask takes under 100 cycles and a decode compile under 450,
    // so each side waits for at most one turn of the other. A request taken
    // while the mask ahead of it runs also waits for that mask.
    check(meet_dec_wait_max <= 100, $sformatf(
          "a compile request waited %0d cycles for an encode mask", meet_dec_wait_max));
    check(meet_enc_wait_max <= 450, $sformatf(
          "an encode request waited %0d cycles for a decode compile", meet_enc_wait_max));
    check(meet_enc_total_max <= 550, $sformatf(
          "an encode request waited %0d cycles in all", meet_enc_total_max));
    check_refs_zero("meeting");
  endtask

  task automatic phase_enc_parity();
    frz_enc_job job;
    int         uncorr_before;
    int         errors_before;
    $display("tb_frz: parity error in the answer buffer");
    job = uci_job(100, 1100);
    check(job.beats == ENC_BEATS_MAX, $sformatf("parity code has %0d beats", job.beats));
    job.err_from   = 2;
    uncorr_before  = uncorr_seen;
    errors_before  = enc_errors_seen;
    enc_hold_ready = 1'b1;
    enc_queue.push_back(job);
    while (!(u_dut.out_valid_r && u_dut.read_index_r == 4'd1)) step();
    u_dut.u_answer.flip_bit(4'd2, 8'd77);
    enc_hold_ready = 1'b0;
    enc_wait_idle();
    step(2);
    check(uncorr_seen == uncorr_before + 1, $sformatf(
          "%0d uncorrectable errors from the answer buffer, expected 1", uncorr_seen - uncorr_before
          ));
    check(enc_errors_seen - errors_before == job.beats - 2, $sformatf(
          "%0d beats with err", enc_errors_seen - errors_before));
  endtask

  task automatic phase_enc_reset();
    frz_enc_job job;
    $display("tb_frz: reset during encode masks");

    // in the mask
    enc_ready_pct = 100;
    job = uci_job(100, 1100);
    enc_queue.push_back(job);
    while (!(u_dut.state_r == u_dut.C_MASK && u_dut.enc_job_r)) step();
    step(30);
    apply_reset(3);
    step(200);

    // in the answer, with the next request held
    enc_ready_pct = 20;
    enc_queue.push_back(uci_job(100, 1100));
    enc_queue.push_back(uci_job(12, 300));
    while (!(enc_sent.size() > 0 && enc_sent[0].seen >= 3)) step();
    apply_reset(2);
    enc_queue.delete();
    step(200);

    // a request in the first cycle after reset, then normal service
    enc_ready_pct = 70;
    enc_queue.push_back(uci_job(19, 400));
    enc_arm_in_reset = 1'b1;
    apply_reset(3);
    step();
    enc_arm_in_reset = 1'b0;
    enc_queue.push_back(uci_job(500, 900));
    enc_wait_idle();
  endtask

  // A shortened code whose E is not a multiple of N / 32 leaves an
  // information bit at an even u below a frozen one, and the walk splits that
  // pair down to a one-bit R1 leaf at stage 0. No DCI batch gives such a code,
  // since E = 108 AL is a multiple of N / 32 at every level.
  localparam int ODD_CODES = 3;
  localparam int ODD_A[ODD_CODES] = '{12, 140, 140};
  localparam int ODD_E[ODD_CODES] = '{73, 253, 371};

  task automatic phase_odd_e();
    $display("tb_frz: shortened codes with E not a multiple of N / 32");
    for (int i = 0; i < ODD_CODES; i++) begin
      fth_model_pkg::fth_code c;
      frz_code_t              code;
      entry_q_t               entries;
      int                     leaves;
      int                     slot;
      bit                     err;
      int                     cycles;

      // The constructor takes DCI levels only, so the code is built again at its E.
      c       = new(1'b1, ODD_A[i], E_PER_CCE * ALS[NUM_AL-1]);
      c.e     = ODD_E[i];
      c.legal = c.build();
      check(c.legal && c.mode == 2 && c.e % (c.n / 32) != 0, $sformatf(
            "odd E: A=%0d E=%0d gives N=%0d mode %0d", ODD_A[i], ODD_E[i], c.n, c.mode));
      fth_model_dec_pkg::fth_dec_model::compile(c, entries);
      leaves = 0;
      foreach (entries[j]) begin
        fth_instr_t instr;
        instr = fth_instr_t'(entries[j]);
        if (instr.op == OP_R1 && instr.stage == '0) leaves++;
      end
      check(leaves > 0, $sformatf(
            "odd E: model program of A=%0d E=%0d has no one-bit R1 leaf", ODD_A[i], ODD_E[i]));
      $display("tb_frz:   A=%0d E=%0d N=%0d: %0d entries, %0d one-bit R1 leaves", ODD_A[i],
               ODD_E[i], c.n, entries.size(), leaves);

      code = '{
          al: 0,
          a: ODD_A[i],
          e: ODD_E[i],
          n_log: c.n_log,
          k: c.k,
          mode: c.mode,
          key: code_key(c.n_log, c.k, c.mode, ODD_E[i])
      };
      expect_programs.cache[code.key] = entries;
      request_compile(code, 1, slot, err, cycles);
      check(!err, $sformatf("odd E: A=%0d E=%0d refused", ODD_A[i], ODD_E[i]));
      if (!err) give_use(slot, code);
    end
    wait_idle();
    check_refs_zero("odd E");
  endtask

  // MAIN
  initial begin
    real rate_all;
    real rate_one;
    rst_n           = 1'b0;
    cmp_valid       = 1'b0;
    cmp             = '0;
    cmp_uses        = '0;
    release_valid   = 1'b0;
    release_slot    = '0;
    release_count   = '0;
    cancel_frame    = '0;
    prog_req        = '0;
    emask_req       = '0;
    codes           = new();
    expect_programs = new();
    slots           = new();
    check(codes.errors == 0, "model codes follow the size and mode rule");
    step(5);
    rst_n = 1'b1;
    step(2);

    phase_sweep();
    phase_rate(rate_all, rate_one);
    phase_random();
    phase_errors();
    phase_cancel_edges();
    phase_reset();
    phase_enc_sizes();
    phase_enc_boundaries();
    phase_enc_prefreeze();
    phase_enc_random(400);
    phase_meet();
    phase_enc_parity();
    phase_enc_reset();
    phase_odd_e();

    $display("tb_frz: %0d codes, %0d misses, %0d hits, %0d refused, %0d streams, %0d cancels",
             codes.list.size(), misses, hits, errors_returned, streams_done, cancels_done);
    $display("tb_frz: longest program %0d entries, %0d words (A=%0d AL=%0d), slot %0d words",
             longest_entries, (longest_entries + 3) / 4, longest_a, longest_al, SLOT_WORDS);
    $display(
        "tb_frz: compile of the longest program %0d cycles, slowest compile %0d cycles (A=%0d AL=%0d)",
        compile_worst_code, compile_max, compile_max_a, compile_max_al);
    $display(
        "tb_frz: supply %0.3f words per cycle to one frame, %0.3f words per cycle to %0d frames",
        rate_one, rate_all, STREAMS);
    $display("tb_frz: %0d encode answers, %0d beats, %0d code size and mode pairs", enc_done,
             enc_beats_seen, enc_size_codes);
    $display("tb_frz: encode answer latency by N, first and last beat:");
    foreach (enc_latency_first[n_log]) begin
      $display("tb_frz:   N = %0d: %0d and %0d cycles", 1 << n_log, enc_latency_first[n_log],
               enc_latency_last[n_log]);
    end
    $display("tb_frz: meeting: %0d compiles and %0d masks", meet_dec_count, meet_enc_count);
    $display("tb_frz: worst wait %0d cycles for a compile, %0d for a mask (%0d from its request)",
             meet_dec_wait_max, meet_enc_wait_max, meet_enc_total_max);
    $display("tb_frz: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_frz: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #4000000;
    $display("tb_frz: time-out");
    $display("tb_frz: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_frz: time-out");
  end

endmodule
