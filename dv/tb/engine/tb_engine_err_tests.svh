  // FLUSH, MEMORY ERRORS AND PROGRAM ERRORS
  localparam int QUIET_CYCLES = 1000;  // longer than any frame, so a paused frame is idle
  localparam int SETTLE_CYCLES = 100;
  localparam int WAIT_LIMIT = 4000;
  localparam int LOAD_DELAY_MAX = 4;  // request to first beat, as the LLR unit gathers loads
  localparam int WIDE_CODE_W = 137;  // stage 7 and 8 words with SECDED
  localparam int BITS_CODE_W = 304;  // bit memory words with SECDED
  localparam int CRC_ENTRY_W = DCI_CRC_LEN + 2;  // value, check flag and parity
  localparam int CRC_DELAY_MAX = 150;  // dispatch to the first flip attempt
  localparam int CRC_FLIP_PERCENT = 10;  // chance of a flip in a cycle with unread entries

  localparam int MEM_CHANNEL = 0;
  localparam int MEM_STAGE = 1;
  localparam int MEM_BITS = 2;
  localparam string MEM_NAMES[3] = '{"channel", "stage", "bit memory"};

  localparam int FAULT_FIRST = 0;
  localparam int FAULT_MIDDLE = 1;
  localparam int FAULT_LAST = 2;
  localparam int OPCODE_INSTR = 3;
  localparam int OPCODE_CRC = 4;
  localparam string PROG_NAMES[5] = '{
      "i_prog_err on word 0",
      "i_prog_err on a middle word",
      "i_prog_err on the OP_END word",
      "unknown opcode in an instruction",
      "unknown opcode in a CRC entry"
  };
  localparam fth_op_e UNKNOWN_OPS[4] = '{
      fth_op_e'(4'h8),
      fth_op_e'(4'h9),
      fth_op_e'(4'ha),
      fth_op_e'(4'he)
  };

  typedef struct {
    int stage;
    int writer;  // entry that writes the node's LLRs, 0 for the load
    int reader;  // its G or GC
    bit shared;  // written before the first split, so every path reads slot 0
  } tb_node_t;

  // Random legal code at a level from the given range, unlike every code in others
  function tb_hyp fresh_hyp(string label, int slot, tb_hyp others[$], int al_low, int al_high);
    forever begin
      int al;
      int a;
      bit clash;
      tb_hyp h;
      al = AL_LIST[env.rng.range(al_low, al_high)];
      a  = env.rng.range(DCI_A_MIN, DCI_A_MAX);
      if (a + DCI_CRC_LEN > E_PER_CCE * al) continue;
      clash = 1'b0;
      foreach (others[i]) begin
        if (others[i].code.a == a && others[i].code.e == E_PER_CCE * al) clash = 1'b1;
      end
      if (clash) continue;
      h = env.make_hyp(label, al, a);
      h.slot = slot;
      return h;
    end
  endfunction

  function int program_words(fth_code c);
    bit [31:0] entries[$];
    fth_dec_model::compile(c, entries);
    return (entries.size() + PROG_WORD_ENTRIES - 1) / PROG_WORD_ENTRIES;
  endfunction

  // Internal nodes whose LLRs are read again by their G or GC in a later program word
  // than the node's F. The F must arrive too, because the op that writes the node looks
  // at the next entry to learn whether it produces a leaf.
  function void readable_nodes(fth_code c, output tb_node_t nodes[$]);
    bit [31:0] entries[$];
    int first_split;
    fth_dec_model::compile(c, entries);
    nodes = {};
    first_split = entries.size();
    foreach (entries[i]) begin
      fth_instr_t ins;
      ins = entries[i];
      if ((ins.op == OP_REP || ins.op == OP_R1 || ins.op == OP_SPC) && i < first_split)
        first_split = i;
    end
    foreach (entries[i]) begin
      fth_instr_t ins;
      tb_node_t   node;
      ins = entries[i];
      if (ins.op != OP_F) continue;
      node.stage  = int'(ins.stage);
      node.writer = (node.stage == c.n_log) ? 0 : i - 1;
      node.reader = -1;
      for (int j = i + 1; j < entries.size() && node.reader < 0; j++) begin
        fth_instr_t next;
        next = entries[j];
        if ((next.op == OP_G || next.op == OP_GC) && int'(next.stage) == node.stage)
          node.reader = j;
      end
      node.shared = node.writer < first_split;
      if (i / PROG_WORD_ENTRIES >= node.reader / PROG_WORD_ENTRIES) continue;
      nodes.push_back(node);
    end
  endfunction

  function void distinct_bits(int count, int width, output int bits[$]);
    bits = {};
    while (bits.size() < count) begin
      int value;
      value = env.rng.range(0, width - 1);
      if (bits.size() == 0 || bits[0] != value) bits.push_back(value);
    end
  endfunction

  function string outcome(tb_hyp h);
    return (h.result_cycle < 0) ? "none" : h.observed.name();
  endfunction

  // Settles a round and checks the program use of every dispatch in it.
  task finish_round(tb_hyp round[$]);
    env.wait_done(CYCLES_PER_HYP);
    repeat (SETTLE_CYCLES) @(posedge env.vif.clk);
    foreach (round[i]) begin
      if (round[i].dispatch_cycle < 0) continue;
      env.board.check_uses(round[i]);
      env.programs.forget(round[i]);
    end
  endtask

  // A clean frame in the slot after an error or flush
  task next_frame(string label, int slot);
    tb_hyp round[$];
    round.push_back(fresh_hyp({label, ", next frame"}, slot, round, 0, NUM_AL - 1));
    env.queue_hyp(round[0]);
    finish_round(round);
  endtask

  // FLUSH AT EVERY POINT OF A FRAME
  task run_flush();
    int flushes;
    int aborted;
    int stood;
    int empty;
    start("flush");
    env.programs.release_on_stream = 1'b1;
    env.bank.gap_percent = 0;
    env.bank.delay_max = LOAD_DELAY_MAX;
    flushes = 0;
    aborted = 0;
    stood = 0;
    empty = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int point = 0; point <= FLUSH_BEHIND_RESULT; point++) begin
        for (int shape = 0; shape < 3; shape++) begin
          tb_hyp round[$];
          tb_hyp target;
          tb_flush_plan plan;
          string label;
          string results;
          int slot;
          int hits;
          if (point == FLUSH_BEHIND_RESULT && shape == 0) continue;
          label = $sformatf(
              "flush %0s, %0s",
              FLUSH_NAMES[point],
              (shape == 0) ? "one frame" : (shape == 1) ? "other slot running" : "both frames"
          );
          slot = env.rng.range(0, NUM_SLOTS - 1);
          target = fresh_hyp(label, slot, round, 0, NUM_AL - 1);
          round.push_back(target);

          // The other slot's frame goes first so that it is running at the flush.
          if (shape == 1) round.push_front(fresh_hyp(label, 1 - slot, round, 0, NUM_AL - 1));
          if (shape == 2) round.push_back(fresh_hyp(label, slot, round, 0, NUM_AL - 1));

          plan = new();
          plan.point = point;
          plan.target = target;
          plan.delay = 0;
          plan.count = 0;
          plan.release_delay = env.rng.range(1, 4);
          case (point)
            FLUSH_BEFORE_LOAD: plan.delay = env.rng.range(0, 10);
            FLUSH_IN_LOAD: plan.count = env.rng.range(1, target.code.n / LLR_LANES - 1);
            FLUSH_BEFORE_PROG: plan.delay = env.rng.range(0, 12);
            FLUSH_BEFORE_WORDS: plan.delay = env.rng.range(0, 4);
            FLUSH_IN_PROG: plan.count = env.rng.range(1, program_words(target.code) - 1);
            FLUSH_IN_DECODE: plan.delay = env.rng.range(60, 900);
            FLUSH_AT_RESULT: begin
              plan.delay = env.rng.range(0, 3);
              plan.release_delay = env.rng.range(0, 10);
            end

            // Both results are held, so the first on the port stays there and
            // the other waits behind it inside the engine.
            FLUSH_BEHIND_RESULT: begin
              plan.partner = (round[0] == target) ? round[1] : round[0];
              plan.delay = env.rng.range(0, 3);
              plan.release_delay = env.rng.range(0, 10);
            end
            default: ;
          endcase
          env.arm(plan);
          foreach (round[i]) env.queue_hyp(round[i]);
          env.wait_done(CYCLES_PER_HYP);
          for (int cycles = 0; cycles < WAIT_LIMIT && !plan.fired; cycles++) @(posedge env.vif.clk);
          env.board.check(plan.fired, $sformatf("%0s: flush point not reached", label));
          finish_round(round);
          env.plan = null;
          env.lift_holds();

          flushes++;
          hits = 0;
          results = "";
          foreach (round[i]) begin
            tb_hyp h;
            string name;
            h = round[i];
            if (h.flush_cycle < 0) continue;
            hits++;
            if (h.observed == HYP_ABORTED) aborted++;
            else stood++;
            name = outcome(h);
            results = $sformatf(
                "%0s, hyp %0d %0s offered %0d cycles after the flush",
                results,
                h.hyp,
                name,
                h.offer_cycle - h.flush_cycle
            );
          end
          if (hits == 0) begin
            empty++;
            results = ", no frame of the slot";
          end
          $display("tb_engine: %0s: slot %0d, A %0d AL %0d%0s", label, slot, target.code.a,
                   target.al, results);
          next_frame(label, slot);
        end
      end
    end
    finish("flush");
    $display(
        "tb_engine: test flush: %0d flushes, %0d frames aborted, %0d results stood, %0d flushes of an idle slot",
        flushes, aborted, stood, empty);
  endtask

  // ONE MEMORY ERROR IN A FRAME
  // The frame's stream is paused before the program word that reads the target word
  // again, so the flip lands between its write and that read.
  task mem_case(int memory, int stage, int flips, bit companion);
    tb_hyp round[$];
    tb_hyp h;
    string label;
    int al;
    int a;
    int pause;
    int chunks;
    int bits[$];
    int corr;
    int uncorr;
    int crc;
    bit found;
    bit dispatched;
    bit paused;
    bit every_slot;
    bit unread;
    int codes[$];  // NUM_AL * A + level index
    tb_node_t node;
    fth_code c;

    // Code with a node of the stage that is read after a program word boundary, tried
    // over every legal code in random order. A node written after a split can have its
    // LLRs in any slot, so every slot is flipped. A stage that no code reads again is
    // flipped anyway, and either outcome is then allowed.
    codes = {};
    for (int level = 0; level < NUM_AL; level++) begin
      for (int payload = DCI_A_MIN; payload <= DCI_A_MAX; payload++) begin
        if (payload + DCI_CRC_LEN <= E_PER_CCE * AL_LIST[level])
          codes.push_back(NUM_AL * payload + level);
      end
    end
    for (int i = codes.size() - 1; i > 0; i--) begin
      int j;
      int swap;
      j = env.rng.range(0, i);
      swap = codes[i];
      codes[i] = codes[j];
      codes[j] = swap;
    end
    found = 1'b0;
    every_slot = 1'b0;
    unread = memory == MEM_STAGE && stage == 0;
    for (int pass = 0; pass < 2 && !found; pass++) begin
      foreach (codes[index]) begin
        tb_node_t nodes [$];
        tb_node_t chosen[$];
        if (found) break;
        al = AL_LIST[codes[index]%NUM_AL];
        a  = codes[index] / NUM_AL;
        c  = new(1'b1, a, E_PER_CCE * al);
        if (memory != MEM_CHANNEL && c.n_log <= stage) continue;
        if (memory == MEM_BITS || unread) begin
          found = 1'b1;
          break;
        end
        readable_nodes(c, nodes);
        foreach (nodes[i]) begin
          if (nodes[i].stage == ((memory == MEM_CHANNEL) ? c.n_log : stage) &&
              (nodes[i].shared || (pass == 1 && stage <= 6)))
            chosen.push_back(nodes[i]);
        end
        if (chosen.size() == 0) continue;
        node = chosen[env.rng.range(0, chosen.size()-1)];
        every_slot = !node.shared;
        found = 1'b1;
      end
    end
    if (!found && memory == MEM_STAGE && stage <= 6) begin
      unread = 1'b1;
      found  = 1'b1;
    end
    if (memory == MEM_BITS) pause = program_words(c) - 1;
    else if (unread) pause = env.rng.range(1, program_words(c) - 2);
    else pause = node.reader / PROG_WORD_ENTRIES;

    label = {"mem_error ", MEM_NAMES[memory]};
    if (memory == MEM_STAGE) label = $sformatf("%0s %0d", label, stage);
    label = $sformatf("%0s, %0d-bit flip", label, flips);
    if (every_slot) label = {label, " in every slot"};
    if (unread && stage != 0) label = {label, ", no later read of the stage"};
    if (companion) label = {label, ", other frame running"};
    env.board.check(found, $sformatf("%0s: no code with a node to test", label));
    if (!found) return;

    h = env.make_hyp(label, al, a);
    h.slot = env.rng.range(0, NUM_SLOTS - 1);
    h.error_code = HYP_MEM_ERROR;
    if (unread) h.expect_kind = EXPECT_EITHER;
    else if (memory == MEM_CHANNEL || (memory == MEM_STAGE && stage <= 6) || flips == 2)
      h.expect_kind = EXPECT_ERROR;
    else h.corr_expected = 1'b1;
    round.push_back(h);
    if (companion) round.push_front(fresh_hyp(label, 1 - h.slot, round, 0, NUM_AL - 1));

    env.programs.paused = h;
    env.programs.pause_word = pause;
    foreach (round[i]) env.queue_hyp(round[i]);

    // The bit memory is copied before the frame writes it, to find the words it wrote.
    dispatched = 1'b0;
    for (int cycles = 0; cycles < WAIT_LIMIT && !dispatched; cycles++) begin
      @(posedge env.vif.clk);
      dispatched = h.dispatch_cycle >= 0;
    end
    if (memory == MEM_BITS) env.backdoor(BACKDOOR_SNAPSHOT, 0, 0, 0, 0, 0, 0, bits);
    paused = 1'b0;
    for (int cycles = 0; cycles < WAIT_LIMIT && !paused; cycles++) begin
      @(posedge env.vif.clk);
      paused = h.frame >= 0 && env.programs.stream_of[h.frame] == h &&
          env.programs.word_index[h.frame] >= pause;
    end
    env.board.check(paused, $sformatf("%0s: stream never reached word %0d", label, pause));
    repeat (QUIET_CYCLES) @(posedge env.vif.clk);
    @(negedge env.vif.clk);

    corr   = env.monitor.corr_pulses;
    uncorr = env.monitor.uncorr_pulses;
    crc    = env.monitor.crc_pulses;
    if (paused) begin
      case (memory)
        MEM_CHANNEL: begin
          distinct_bits(flips, 64, bits);
          env.backdoor(BACKDOOR_CHANNEL, h.frame, 0, 0, env.rng.range(0, c.n / 8 - 1), 0, 0, bits);
        end
        MEM_BITS: begin
          int written[$];
          int choice;
          env.backdoor(BACKDOOR_COMPARE, 0, 0, 0, 0, 0, 0, bits);
          for (int bank = 0; bank < 2; bank++) begin
            for (int addr = 0; addr < 32; addr++) begin
              if (env.vif.bit_words_written[h.frame][bank][addr])
                written.push_back(32 * bank + addr);
            end
          end
          env.board.check(written.size() != 0, $sformatf(
                          "%0s: frame wrote no bit memory word", label));
          if (written.size() != 0) begin
            choice = written[env.rng.range(0, written.size()-1)];
            distinct_bits(flips, BITS_CODE_W, bits);
            env.backdoor(BACKDOOR_BITS, h.frame, 0, 0, 0, choice / 32, choice % 32, bits);
          end
        end
        default: begin
          if (unread) begin
            distinct_bits(flips, (stage < 3) ? 8 << stage : 64, bits);
            env.backdoor(BACKDOOR_STAGE, h.frame, env.rng.range(0, LIST_SIZE - 1), stage, 0, 0, 0,
                         bits);
          end else if (stage <= 6) begin
            int chunk;
            chunks = (stage < 3) ? 1 : 1 << (stage - 3);
            chunk  = env.rng.range(0, chunks - 1);
            distinct_bits(flips, (stage < 3) ? 8 << stage : 64, bits);
            for (int slot = 0; slot < (every_slot ? LIST_SIZE : 1); slot++) begin
              env.backdoor(BACKDOOR_STAGE, h.frame, slot, stage, chunk, 0, 0, bits);
            end
          end else begin
            int words;
            int addr;

            // A word holds a chunk pair, and the frame is the high address bit.
            words = (1 << stage) / 16;
            addr  = h.frame * words + env.rng.range(0, words - 1);
            distinct_bits(flips, WIDE_CODE_W, bits);
            env.backdoor(BACKDOOR_WIDE, h.frame, 0, stage, 0, 0, addr, bits);
          end
        end
      endcase
    end
    env.programs.paused = null;
    finish_round(round);

    if (h.expect_kind == EXPECT_ERROR) begin
      env.board.check(env.monitor.uncorr_pulses > uncorr, $sformatf(
                      "%0s: no o_err_uncorr pulse", label));
    end
    env.board.check(env.monitor.crc_pulses == crc, $sformatf("%0s: PE_ERR_CRC pulse", label));
    if (h.corr_expected) begin
      env.board.check(env.monitor.corr_pulses > corr, $sformatf("%0s: no o_err_corr pulse", label));
      env.board.check(env.monitor.uncorr_pulses == uncorr, $sformatf(
                      "%0s: o_err_uncorr pulse for a single error", label));
    end
    $display("tb_engine: %0s: pause at word %0d, A %0d AL %0d N %0d, result %0s", label, pause,
             h.code.a, h.al, h.code.n, outcome(h));
    next_frame(label, h.slot);
  endtask

  // ONE FLIPPED CRC ENTRY
  // A bit of an entry that a later leaf update reads is flipped at a random point of the
  // decode, so the frame ends with HYP_MEM_ERROR at that update.
  task crc_case(bit companion);
    tb_hyp round[$];
    tb_hyp h;
    string label;
    int uncorr;
    int crc;
    int entry;
    int unread;
    int bits[$];
    bit flipped;

    label = "mem_error CRC entry";
    if (companion) label = {label, ", other frame running"};
    h = fresh_hyp(label, env.rng.range(0, NUM_SLOTS - 1), round, 0, NUM_AL - 1);
    h.expect_kind = EXPECT_ERROR;
    h.error_code = HYP_MEM_ERROR;
    round.push_back(h);
    if (companion) round.push_front(fresh_hyp(label, 1 - h.slot, round, 0, NUM_AL - 1));
    uncorr = env.monitor.uncorr_pulses;
    crc = env.monitor.crc_pulses;
    foreach (round[i]) env.queue_hyp(round[i]);

    for (int cycles = 0; cycles < WAIT_LIMIT && h.dispatch_cycle < 0; cycles++) begin
      @(posedge env.vif.clk);
    end
    repeat (env.rng.range(0, CRC_DELAY_MAX)) @(posedge env.vif.clk);
    flipped = 1'b0;
    entry   = -1;
    unread  = 0;
    for (int cycles = 0; cycles < WAIT_LIMIT && !flipped && h.offer_cycle < 0; cycles++) begin
      @(negedge env.vif.clk);
      if (h.frame >= 0 && env.vif.crc_end[h.frame] > env.vif.crc_first[h.frame] &&
          env.rng.chance(CRC_FLIP_PERCENT)) begin
        unread = env.vif.crc_end[h.frame] - env.vif.crc_first[h.frame];
        entry  = env.rng.range(env.vif.crc_first[h.frame], env.vif.crc_end[h.frame] - 1);
        bits   = {env.rng.range(0, CRC_ENTRY_W - 1)};
        env.backdoor(BACKDOOR_CRC, h.frame, 0, 0, 0, 0, entry, bits);
        flipped = 1'b1;
      end
    end
    env.board.check(flipped, $sformatf("%0s: no unread entry before the result", label));
    finish_round(round);

    env.board.check(env.monitor.crc_pulses == crc + 1, $sformatf(
                    "%0s: %0d PE_ERR_CRC pulses", label, env.monitor.crc_pulses - crc));
    env.board.check(env.monitor.uncorr_pulses == uncorr + 1, $sformatf(
                    "%0s: %0d o_err_uncorr pulses", label, env.monitor.uncorr_pulses - uncorr));
    $display("tb_engine: %0s: entry %0d of %0d unread in frame %0d, A %0d AL %0d N %0d, result %0s",
             label, entry, unread, h.frame, h.code.a, h.al, h.code.n, outcome(h));
    next_frame(label, h.slot);
  endtask

  task run_mem_error();
    start("mem_error");
    env.programs.release_on_stream = 1'b1;
    env.vif.uncorr_allowed = 1'b1;
    for (int stage = 7; stage <= 8; stage++) begin
      mem_case(MEM_STAGE, stage, 2, env.rng.chance(50));
      mem_case(MEM_STAGE, stage, 1, env.rng.chance(50));
    end
    mem_case(MEM_BITS, 0, 2, env.rng.chance(50));
    mem_case(MEM_BITS, 0, 1, env.rng.chance(50));
    mem_case(MEM_CHANNEL, 0, 1, 1'b0);
    mem_case(MEM_CHANNEL, 0, 1, 1'b1);
    for (int stage = 0; stage <= 6; stage++) mem_case(MEM_STAGE, stage, 1, env.rng.chance(50));
    for (int n = 0; n < 4; n++) crc_case(n % 2 == 1);
    finish("mem_error");
  endtask

  // PROGRAM ERRORS
  task prog_case(int kind, bit companion);
    tb_hyp round[$];
    tb_hyp h;
    string label;
    int words;
    label = {"prog_error ", PROG_NAMES[kind]};
    if (companion) label = {label, ", other frame running"};
    h = fresh_hyp(label, env.rng.range(0, NUM_SLOTS - 1), round, 0, NUM_AL - 1);
    h.prog = env.programs.acquire_private(h.code);
    h.expect_kind = EXPECT_ERROR;
    h.error_code = HYP_PROG_ERROR;
    words = env.programs.words[h.prog].size();
    if (kind <= FAULT_LAST) begin
      env.programs.faulty = h;
      env.programs.fault_word = (kind == FAULT_FIRST) ? 0 :
          (kind == FAULT_LAST) ? words - 1 : env.rng.range(1, words - 2);
      h.label = $sformatf("%0s at word %0d of %0d", label, env.programs.fault_word, words);
    end else begin
      bit [31:0] entries[$];
      int places[$];
      int entry;
      fth_op_e op;
      fth_op_e replaced;
      fth_dec_model::compile(h.code, entries);
      for (int i = 1; i < entries.size() - 1; i++) begin
        fth_op_e entry_op;
        entry_op = fth_op_e'(entries[i][31:28]);
        if ((kind == OPCODE_CRC) == (entry_op == OP_CRC_PAY || entry_op == OP_CRC_CHK))
          places.push_back(i);
      end
      entry = places[env.rng.range(0, places.size()-1)];
      op = UNKNOWN_OPS[env.rng.range(0, 3)];
      replaced = fth_op_e'(entries[entry][31:28]);
      env.programs.set_opcode(h.prog, entry, op);
      h.label = $sformatf(
          "%0s, entry %0d (%0s) of %0d made opcode %h",
          label,
          entry,
          replaced.name(),
          entries.size(),
          op
      );
    end
    round.push_back(h);
    if (companion) round.push_front(fresh_hyp(label, 1 - h.slot, round, 0, NUM_AL - 1));
    foreach (round[i]) env.queue_hyp(round[i]);
    finish_round(round);
    env.programs.faulty = null;
    $display("tb_engine: %0s: result %0s", h.label, outcome(h));
    next_frame(label, h.slot);
  endtask

  task run_prog_error();
    start("prog_error");
    env.programs.release_on_stream = 1'b1;
    env.vif.uncorr_allowed = 1'b1;
    for (int kind = FAULT_FIRST; kind <= OPCODE_CRC; kind++) begin
      prog_case(kind, 1'b0);
      prog_case(kind, 1'b1);
    end
    finish("prog_error");
  endtask

  // LEAVES THAT NO F OR G PRODUCED
  // A copy of one of the program's own leaf entries replaces the root F, an
  // OP_G (so the copy follows a left leaf) or an OP_C.
  localparam int ORPHAN_KINDS = 3;
  localparam string ORPHAN_NAMES[ORPHAN_KINDS] = '{
      "after the header",
      "after a leaf",
      "after a Comb"
  };

  task orphan_case(int kind, bit companion);
    tb_hyp round[$];
    tb_hyp h;
    string label;
    bit [31:0] entries[$];
    int places[$];
    int zero_leaves[$];
    int split_leaves[$];
    int entry;
    int copy;
    fth_instr_t replaced;
    fth_instr_t leaf;

    label = {"orphan_leaf ", ORPHAN_NAMES[kind]};
    if (companion) label = {label, ", other frame running"};
    h = fresh_hyp(label, env.rng.range(0, NUM_SLOTS - 1), round, 0, NUM_AL - 1);
    h.prog = env.programs.acquire_private(h.code);
    h.expect_kind = EXPECT_ERROR;
    h.error_code = HYP_PROG_ERROR;

    fth_dec_model::compile(h.code, entries);
    foreach (entries[i]) begin
      fth_instr_t ins;
      ins = entries[i];
      if (ins.op == OP_R0) zero_leaves.push_back(i);
      if (ins.op inside {OP_REP, OP_R1, OP_SPC}) split_leaves.push_back(i);
      if ((kind == 1 && ins.op == OP_G) || (kind == 2 && ins.op == OP_C)) places.push_back(i);
    end
    if (kind == 0) places.push_back(1);
    env.board.check(places.size() != 0 && zero_leaves.size() != 0 && split_leaves.size() != 0,
                    $sformatf("%0s: A %0d AL %0d has no place or no leaf to copy", label,
                              h.code.a, h.al));

    // The copy is a rate-0 leaf after the header and a splitting leaf after a
    // leaf, and either after a Comb.
    if (kind == 0 || (kind == 2 && env.rng.chance(50)))
      copy = zero_leaves[env.rng.range(0, zero_leaves.size() - 1)];
    else copy = split_leaves[env.rng.range(0, split_leaves.size() - 1)];
    entry = places[env.rng.range(0, places.size() - 1)];
    replaced = entries[entry];
    leaf = entries[copy];
    env.programs.set_entry(h.prog, entry, entries[copy]);
    h.label = $sformatf(
        "%0s, entry %0d (%0s) of %0d made a copy of entry %0d (%0s at stage %0d)",
        label,
        entry,
        replaced.op.name(),
        entries.size(),
        copy,
        leaf.op.name(),
        leaf.stage
    );

    round.push_back(h);
    if (companion) round.push_front(fresh_hyp(label, 1 - h.slot, round, 0, NUM_AL - 1));
    foreach (round[i]) env.queue_hyp(round[i]);
    finish_round(round);
    $display("tb_engine: %0s: result %0s", h.label, outcome(h));
    next_frame(label, h.slot);
  endtask

  task run_orphan_leaf();
    start("orphan_leaf");
    env.programs.release_on_stream = 1'b1;
    for (int kind = 0; kind < ORPHAN_KINDS; kind++) begin
      orphan_case(kind, 1'b0);
      orphan_case(kind, 1'b1);
    end
    finish("orphan_leaf");
  endtask
