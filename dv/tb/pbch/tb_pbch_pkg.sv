package tb_pbch_pkg;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_pbch_pkg::*;
  import fth_model_pkg::*;

  typedef virtual tb_pbch_if tb_pbch_vif;

  localparam int SLOTS = 4;
  localparam int WORDS = 32;
  localparam int LANES = 16;
  localparam int HYPS = 16;
  localparam int CODE_BITS = 137;  // 128 data bits and 9 SECDED check bits
  localparam int MACRO_WIDTH = 46;  // fakeram_32x46
  localparam int MASK_LIMIT = 2;  // masks ready after the start
  localparam int STOP_LIMIT = 6;  // o_done_valid after a stop
  localparam int END_LIMIT = 3;  // o_done_valid after the last owed item
  localparam int READ_LIMIT = 1;  // first store read after the trigger
  localparam int SCRUB_CYCLES = 2048;  // STATUS.SCRUB_BUSY after a reset
  localparam int NEVER = 32'h7fff_ffff;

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
  endclass

  // PLANS
  typedef enum int {
    PLAN_STORED,
    PLAN_LLR_ERROR,  // cut short, BURST_LLR_ERROR
    PLAN_MEM_ERROR   // staging error, BURST_MEM_ERROR
  } tb_burst_plan_e;

  typedef enum int {
    STOP_NONE,
    STOP_AT_START,    // with i_job_valid
    STOP_IN_BURST,    // after a number of store writes
    STOP_BURST_END,   // around the burst outcome
    STOP_IN_COMBINE,  // after a number of bank writes
    STOP_AT_CYCLE     // a number of cycles after the start
  } tb_stop_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_SINGLE,        // single flips, before the start and while combining
    FAULT_DOUBLE_EARLY,  // double flip in an older slot before the start
    FAULT_DOUBLE_LATE,   // double flip ahead of the combiner's reads
    FAULT_DOUBLE_TWO,    // double flips in one word of two slots
    FAULT_DOUBLE_EDGE    // double flip in the first or last words of a hypothesis
  } tb_fault_e;

  // What a test asks for. The job itself is drawn when it starts, against
  // the valid bits that the jobs before it left.
  class tb_plan;
    string label;
    bit force_new;
    bit no_new;  // a job without a new burst when a slot is valid
    int max_old = 4;
    int hyp_style = -1;  // 0 one hypothesis, 1 every legal one, 2 random
    tb_burst_plan_e burst = PLAN_STORED;
    tb_stop_e stop = STOP_NONE;
    int stop_at;
    bit closed_first;
    tb_fault_e fault = FAULT_NONE;
    int gap;  // idle cycles before the start
  endclass

  // OBSERVATIONS
  typedef struct {
    int cycle;
    int word;
    int bank;
    int lanes[LANES];
  } tb_bank_wr_t;

  typedef struct {
    int cycle;
    int index;
    bit corr;
  } tb_hyp_ev_t;

  typedef struct {
    int cycle;
    int value;
  } tb_inc_t;

  typedef struct {
    int cycle;
    fth_log_word_t word;
  } tb_log_t;

  typedef struct {
    int cycle;  // first cycle whose reads see it
    bit [3:0] slots;
    int word;
    int bits;
  } tb_flip_t;

  // JOB
  class tb_job;
    fth_pbch_job model;
    string label;

    // Stimulus
    int burst[];  // 512 stored LLRs of the new burst
    int order[$];  // store words in write order
    tb_burst_plan_e burst_plan;
    int cut;  // store writes before a failed outcome
    tb_stop_e stop_plan;
    int stop_at;
    bit closed_first;  // fth_llr sends BURST_CLOSED a cycle ahead of the stop
    tb_fault_e fault;
    int fault_read;  // read index of a flip made while combining
    int trailing_read;  // read after a failing one, which gets a single flip
    bit fault_done;

    // Observations
    int start_cycle;
    int stop_cycle;
    int burst_in_cycle;
    int burst_in_code;
    int scramble_cycle;
    int scramble_count;
    bit [127:0] scramble_value;
    int burst_out_count;
    int burst_out_code;
    int burst_out_cycle;
    int done_cycle;
    int store_writes;
    tb_bank_wr_t writes[$];
    tb_hyp_ev_t hyps[$];
    tb_hyp_ev_t fails[$];
    tb_inc_t corr_incs[$];
    tb_inc_t uncorr_incs[$];
    tb_log_t logs[$];
    tb_flip_t flips[$];  // made while the job ran
    bit [3:0] valid_after_start;
    int idle_high;
    bit log_held;
    fth_log_word_t log_last;
    int log_unstable;

    // Store as the combiner sees it
    fth_pbch_llrs_t store[SLOTS];
    int base_flips[SLOTS][WORDS];

    function new();
      model = new();
      start_cycle = -1;
      stop_cycle = -1;
      burst_in_cycle = -1;
      burst_in_code = -1;
      scramble_cycle = -1;
      burst_out_cycle = -1;
      done_cycle = -1;
      burst_out_code = -1;
    endfunction

    function bit [3:0] combined_slots();
      bit [3:0] slots;
      slots = model.old_mask;
      if (model.new_burst) slots[model.new_slot] = 1'b1;
      return slots;
    endfunction

    function bit combines();
      return !model.new_burst || burst_in_code == int'(BURST_STORED);
    endfunction

    function string describe();
      return $sformatf(
          "%s (%s, stop %s at %0d, fault %s)",
          label,
          model.describe(),
          stop_plan.name(),
          stop_at,
          fault.name()
      );
    endfunction
  endclass

  // SCOREBOARD
  class tb_board;
    int passed;
    int failed;
    string scope;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 200) $display("tb_pbch: FAIL at %0t: %s: %s", $time, scope, what);
      end
    endfunction

    function void checkpoint(string label);
      $display("tb_pbch: %s: %0d passed, %0d failed so far", label, passed, failed);
    endfunction
  endclass

  // STORE STATE
  // Contents, valid bits and flipped bits per word, as the testbench knows them
  class tb_store;
    fth_pbch_store model;
    int flips[SLOTS][WORDS];  // flipped code bits in each word

    function new();
      model = new();
      reset();
    endfunction

    function void reset();
      model.reset();
      foreach (flips[s, w]) flips[s][w] = 0;
    endfunction

    function void write(int slot, int word, int values[LANES]);
      model.write(slot, word, values);
      flips[slot][word] = 0;
    endfunction
  endclass

  `include "tb_pbch_check.svh"

  // ENVIRONMENT
  class tb_env;
    tb_pbch_vif vif;
    tb_rng rng;
    tb_board board;
    tb_store store;
    tb_checker score;
    int cycle;

    tb_job job;  // in the unit, from i_job_valid to o_done_valid
    tb_plan plans[$];
    tb_job finished[$];
    tb_flip_t doors[$];  // flips to make, one a cycle
    tb_job drawn;  // next job, waiting for its early flips
    int gap_left;
    int log_ready_percent;
    bit stop_when_idle;  // stray stops while no job is in the unit
    bit hung;
    int job_limit;
    int reset_left;
    int scrub_left;
    int reset_edge;  // sampled cycle whose next edge is a reset of one edge
    int outcome_reset;  // that edge counted from the next burst outcome, 0 for none
    bit first_cycle;
    int resets;
    int valid_mismatches;

    // fth_llr stand-in
    int write_gap;
    int next_write;
    int outcome_wait;
    bit outcome_owed;
    bit llr_closed;

    // fth_srch stand-in
    bit stop_owed;
    int stop_wait;

    function new(tb_pbch_vif vif, int seed);
      this.vif = vif;
      rng = new(64'(seed));
      board = new();
      store = new();
      score = new(board, store);
      log_ready_percent = 70;
      job_limit = 3000;
      reset_edge = -1;
    endfunction

    function bit quiet();
      return job == null && plans.size() == 0 && doors.size() == 0;
    endfunction

    // JOB GENERATION
    function int pick_slot(bit [3:0] from);
      int choice;
      choice = rng.range(0, $countones(from) - 1);
      for (int s = 0; s < SLOTS; s++) begin
        if (from[s]) begin
          if (choice == 0) return s;
          choice--;
        end
      end
      return -1;
    endfunction

    // A random legal job against the current valid bits. Fields that the
    // job ignores carry noise on the port.
    function tb_job make_job(tb_plan plan);
      tb_job item;
      bit [3:0] valid;
      bit [3:0] usable;
      int largest;
      int style;

      item = new();
      item.label = plan.label;
      valid = store.model.valid;
      item.model.slot = rng.range(0, NUM_SLOTS - 1);
      item.model.bank = rng.range(0, NUM_BANKS - 1);
      item.model.seq = rng.range(0, 65535);
      case (rng.range(
          0, 9
      ))
        0: item.model.cell_id = 0;
        1: item.model.cell_id = PBCH_MODEL_CELL_MAX;
        default: item.model.cell_id = rng.range(0, PBCH_MODEL_CELL_MAX);
      endcase
      item.model.lmax_code = rng.range(0, 2);
      item.model.new_burst = plan.force_new || valid == '0 || (!plan.no_new && rng.chance(75));
      item.model.new_slot = rng.range(0, SLOTS - 1);
      usable = valid;
      if (item.model.new_burst) usable[item.model.new_slot] = 1'b0;

      // Older slots and their distances
      item.model.old_mask = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (usable[s] && $countones(item.model.old_mask) < plan.max_old && rng.chance(60))
          item.model.old_mask[s] = 1'b1;
      end
      if (!item.model.new_burst && item.model.old_mask == '0)
        item.model.old_mask[pick_slot(usable)] = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        case (rng.range(
            0, 5
        ))
          0: item.model.distance[s] = 0;
          1: item.model.distance[s] = 15;
          2: item.model.distance[s] = 4 * rng.range(1, 3);
          default: item.model.distance[s] = rng.range(0, 15);
        endcase
      end
      largest = item.model.max_dist();

      // Hypotheses
      style = (plan.hyp_style >= 0) ? plan.hyp_style : rng.range(0, 3);
      item.model.hyp_mask = '0;
      case (style)
        0: item.model.hyp_mask[rng.range(largest, HYPS-1)] = 1'b1;
        1: for (int p = largest; p < HYPS; p++) item.model.hyp_mask[p] = 1'b1;
        default: begin
          for (int p = largest; p < HYPS; p++) item.model.hyp_mask[p] = rng.chance(40);
          if (item.model.hyp_mask == '0) item.model.hyp_mask[rng.range(largest, HYPS-1)] = 1'b1;
        end
      endcase
      item.model.make_masks();
      if (!item.model.legal(valid)) $fatal(1, "tb_pbch: drew an illegal job for %s", plan.label);

      item.burst = make_burst(item);
      for (int w = 0; w < WORDS; w++) item.order.push_back(w);
      if (rng.chance(30)) item.order.shuffle();
      item.burst_plan = item.model.new_burst ? plan.burst : PLAN_STORED;
      item.stop_plan = plan.stop;
      item.stop_at = plan.stop_at;
      item.closed_first = plan.closed_first;
      item.fault = plan.fault;
      if (!item.model.new_burst && item.stop_plan inside {STOP_IN_BURST, STOP_BURST_END})
        item.stop_plan = STOP_AT_CYCLE;
      if (item.fault == FAULT_DOUBLE_EDGE && item.model.hyp_count() > 1 && rng.chance(50)) begin
        item.fault_read = WORDS * rng.range(1, item.model.hyp_count() - 1) + rng.range(0, 4);
      end else if (item.fault == FAULT_DOUBLE_EDGE) begin
        item.fault_read = WORDS * rng.range(0, item.model.hyp_count() - 1) +
            (rng.chance(50) ? 31 : rng.range(27, 30));
      end
      return item;
    endfunction

    // Stored LLRs of a new burst: a noisy PBCH burst of the job's cell at a
    // legal position, or noise over the whole range
    function fth_pbch_llrs_t make_burst(tb_job item);
      fth_pbch_llrs_t values;
      bit coded[];
      bit [31:0] a_bar;
      bit [31:0] a_prime;
      int p;
      int spread;

      values = new[PBCH_MODEL_N];
      if (rng.chance(30)) begin
        foreach (values[j]) values[j] = rng.range(-LLR_MAX, LLR_MAX);
        return values;
      end
      p = rng.range(item.model.max_dist(), HYPS - 1);
      a_bar = 32'(rng.next());
      a_bar[25] = p[3];
      a_bar[26] = p[2];
      a_bar[27] = p[1];
      a_bar[28] = p[0];
      a_prime = fth_pbch_code::interleave(a_bar) ^ item.model.masks[fth_pbch_code::offset_of(p)];
      fth_pbch_code::transmitted(a_prime, coded);
      spread = rng.range(0, 60);
      foreach (values[j]) begin
        int v;
        v = (coded[j] ? -40 : 40) + rng.range(-spread, spread);
        if (j < PBCH_MODEL_E - PBCH_MODEL_N)
          v += (coded[j] ? -40 : 40) + rng.range(-spread, spread);
        values[j] = (v > LLR_MAX) ? LLR_MAX : ((v < -LLR_MAX) ? -LLR_MAX : v);
      end
      return values;
    endfunction

    // JOB START
    function void begin_job(tb_job item);
      job = item;
      store.model.job_start(item.model);
      next_write = 0;
      write_gap = rng.range(3, 20);
      outcome_owed = item.model.new_burst;
      outcome_wait = -1;
      llr_closed = item.stop_plan == STOP_AT_START;
      stop_owed = item.stop_plan != STOP_NONE && item.stop_plan != STOP_AT_START;
      stop_wait = item.stop_at;
      if (item.burst_plan == PLAN_LLR_ERROR) item.cut = rng.range(0, WORDS - 1);
      if (item.burst_plan == PLAN_MEM_ERROR) item.cut = rng.range(0, WORDS);
    endfunction

    function void drive_job_port();
      tb_job item;
      vif.job_valid = 1'b0;
      vif.job = fth_pbch_job_t'({rng.next(), rng.next(), rng.next()});
      vif.stop_valid = stop_when_idle && job == null && rng.chance(5);
      if (plans.size() == 0 || job != null || !vif.idle || vif.scrub_busy || doors.size() != 0)
        return;
      if (gap_left > 0) begin
        gap_left--;
        return;
      end

      if (drawn == null) begin
        drawn = make_job(plans[0]);
        if (early_faults(drawn)) return;
      end
      item  = drawn;
      drawn = null;
      void'(plans.pop_front());
      if (plans.size() != 0) gap_left = plans[0].gap;
      board.check(
          vif.slot_valid == store.model.valid, $sformatf(
          "o_slot_valid %b before %s, expected %b", vif.slot_valid, item.label, store.model.valid));
      vif.job_valid = 1'b1;
      vif.job = pack_job(item.model);
      vif.stop_valid = item.stop_plan == STOP_AT_START;
      begin_job(item);
    endfunction

    function fth_pbch_job_t pack_job(fth_pbch_job model);
      fth_pbch_job_t value;
      value = fth_pbch_job_t'({rng.next(), rng.next(), rng.next()});
      value.slot = SLOT_W'(model.slot);
      value.bank = BANK_W'(model.bank);
      value.seq = BATCH_SEQ_W'(model.seq);
      value.cell_id = 10'(model.cell_id);
      value.lmax = 2'(model.lmax_code);
      value.new_burst = model.new_burst;
      if (model.new_burst) value.new_slot = 2'(model.new_slot);
      value.old_mask = model.old_mask;
      for (int s = 0; s < SLOTS; s++) begin
        if (model.old_mask[s]) value.distance[s] = 4'(model.distance[s]);
      end
      value.hyp_mask = model.hyp_mask;
      return value;
    endfunction

    // FTH_LLR STAND-IN
    // Store writes of the new burst from the fourth cycle of the job on, then
    // its outcome a few cycles after the last write
    function void drive_llr();
      vif.store_wr_valid = 1'b0;
      vif.store_wr = fth_store_wr_t'({rng.next(), rng.next(), rng.next()});
      vif.burst_in_valid = 1'b0;
      vif.burst_in_code = fth_burst_code_e'(rng.range(0, 3));
      if (job == null || !outcome_owed) return;

      if (outcome_wait > 0) begin
        outcome_wait--;
        return;
      end
      if (outcome_wait == 0) begin
        vif.burst_in_valid = 1'b1;
        vif.burst_in_code = closing_code();
        outcome_owed = 1'b0;
        return;
      end
      if (llr_closed || (job.burst_plan != PLAN_STORED && next_write == job.cut)) begin
        outcome_wait = rng.range(0, 3);
        return;
      end
      if (write_gap > 0) begin
        write_gap--;
        return;
      end

      vif.store_wr_valid = 1'b1;
      vif.store_wr.slot  = 2'(job.model.new_slot);
      vif.store_wr.word  = 5'(job.order[next_write]);
      for (int k = 0; k < LANES; k++) begin
        vif.store_wr.data[k] = LLR_W'(job.burst[LANES*job.order[next_write]+k]);
      end
      next_write++;
      write_gap = rng.chance(70) ? 0 : rng.range(1, 4);
      if (next_write == WORDS) outcome_wait = rng.range(0, 3);
    endfunction

    // A close before the last write fails the burst as closed. After the
    // last write the outcome may fall on either side of the close.
    function fth_burst_code_e closing_code();
      if (llr_closed && next_write < WORDS) return BURST_CLOSED;
      if (llr_closed && rng.chance(50)) return BURST_CLOSED;
      case (job.burst_plan)
        PLAN_LLR_ERROR: return BURST_LLR_ERROR;
        PLAN_MEM_ERROR: return BURST_MEM_ERROR;
        default: return BURST_STORED;
      endcase
    endfunction

    // FTH_SRCH STAND-IN
    function void drive_stop();
      bit fire;
      if (job == null || !stop_owed) return;
      fire = 1'b0;
      case (job.stop_plan)
        STOP_IN_BURST: fire = next_write >= job.stop_at || outcome_wait >= 0 || !outcome_owed;
        STOP_BURST_END: fire = !outcome_owed || (outcome_wait >= 0 && outcome_wait <= job.stop_at);
        STOP_IN_COMBINE:
        fire = job.writes.size() >= job.stop_at || (!outcome_owed && cycle > job.start_cycle + 600);
        STOP_AT_CYCLE: fire = stop_wait-- <= 0;
        default: ;
      endcase
      if (!fire) return;

      // fth_llr can close the burst a cycle ahead of the stop.
      if (job.closed_first && outcome_owed && next_write < WORDS && !llr_closed) begin
        llr_closed   = 1'b1;
        outcome_wait = 0;
        return;
      end
      vif.stop_valid = 1'b1;
      stop_owed = 1'b0;
      llr_closed = 1'b1;
    endfunction

    // BACKDOOR
    function void flip(bit [3:0] slots, int word, int bits, bit [3:0] single = '0);
      int first;
      first = rng.range(0, CODE_BITS - 1);
      if (bits == 2) first = MACRO_WIDTH * (first / MACRO_WIDTH) + rng.range(0, 40);
      if (first + bits > CODE_BITS) first = CODE_BITS - bits;
      vif.door_mask   = slots;
      vif.door_single = single;
      vif.door_word   = word;
      vif.door_first  = first;
      vif.door_count  = bits;
      vif.door_toggle = ~vif.door_toggle;
      for (int s = 0; s < SLOTS; s++) if (slots[s]) store.flips[s][word] += bits;
      for (int s = 0; s < SLOTS; s++) if (single[s]) store.flips[s][word] += 1;
      if (job != null) job.flips.push_back('{cycle + 1, slots, word, bits});
      if (job != null && single != '0) job.flips.push_back('{cycle + 1, single, word, 1});
    endfunction

    // Flips of older slots before the job starts, one a cycle. Returns 1
    // while flips are left.
    function bit early_faults(tb_job item);
      int slot;
      int word;
      if (item.model.old_mask == '0) return 1'b0;
      if (item.fault == FAULT_SINGLE) begin
        repeat (rng.range(
            1, 3
        )) begin
          slot = pick_slot(item.model.old_mask);
          word = rng.range(0, WORDS - 1);
          if (store.flips[slot][word] == 0) doors.push_back('{0, 4'(1 << slot), word, 1});
        end
      end
      if (item.fault == FAULT_DOUBLE_EARLY) begin
        slot = pick_slot(item.model.old_mask);
        word = rng.range(0, WORDS - 1);
        if (store.flips[slot][word] == 0) doors.push_back('{0, 4'(1 << slot), word, 2});
      end
      if (item.fault == FAULT_DOUBLE_EARLY) item.fault_done = 1'b1;
      return doors.size() != 0;
    endfunction

    // Read index of the combiner in a cycle, from the first bank write
    function int read_cycle(int index);
      return job.writes[0].cycle - 4 + index;
    endfunction

    // Flips made while the job combines. Each goes at least three cycles
    // ahead of the read of its word and well after the read before it.
    function void run_faults();
      int index;
      int total;
      bit [3:0] slots;
      int now;
      if (job == null || job.writes.size() == 0) return;

      // A single flip in the word of the read after the failing one, which
      // is made and discarded, so it must not be counted
      if (job.trailing_read > 0) begin
        index = job.trailing_read;
        job.trailing_read = 0;
        slots = job.combined_slots();
        for (int s = 0; s < SLOTS; s++) if (store.flips[s][index%WORDS] != 0) slots[s] = 1'b0;
        if (slots != '0) flip(4'(1 << pick_slot(slots)), index % WORDS, 1);
        return;
      end
      if (job.fault_done) return;
      if (job.fault == FAULT_NONE || job.fault == FAULT_DOUBLE_EARLY) return;
      now   = cycle + 1;
      total = WORDS * job.model.hyp_count();
      slots = job.combined_slots();
      index = int'(now - read_cycle(0)) + rng.range(3, 29);
      if (job.fault == FAULT_DOUBLE_EDGE) begin
        index = job.fault_read;
        if (read_cycle(index) > now + 29) return;
        if (read_cycle(index) < now + 3) index = total;
      end
      if (index >= total) begin
        job.fault_done = 1'b1;
        return;
      end
      case (job.fault)
        FAULT_SINGLE: begin
          slots = 4'(1 << pick_slot(slots));
          if (store.flips[pick_slot(slots)][index%WORDS] == 0) flip(slots, index % WORDS, 1);
          job.fault_done = rng.chance(60);
        end
        FAULT_DOUBLE_TWO: begin
          for (int s = 0; s < SLOTS; s++) if (store.flips[s][index%WORDS] != 0) slots[s] = 1'b0;
          if ($countones(slots) > 2) slots[pick_slot(slots)] = 1'b0;
          if ($countones(slots) > 2) slots[pick_slot(slots)] = 1'b0;
          if (slots != '0) flip(slots, index % WORDS, 2);
          job.fault_done = 1'b1;
        end
        default: begin
          bit [3:0] others;
          others = slots;
          slots  = 4'(1 << pick_slot(slots));
          if (store.flips[pick_slot(slots)][index%WORDS] != 0) return;

          // A single flip in another slot of the failing word, corrected
          // and counted with the failing read
          others &= ~slots;
          for (int s = 0; s < SLOTS; s++) if (store.flips[s][index%WORDS] != 0) others[s] = 1'b0;
          if (others != '0 && rng.chance(50)) others = 4'(1 << pick_slot(others));
          else others = '0;
          flip(slots, index % WORDS, 2, others);
          job.fault_done = 1'b1;
          if (index + 1 < total && rng.chance(50)) job.trailing_read = index + 1;
        end
      endcase
    endfunction

    // MONITOR
    function void sample ();
      cycle++;
      if (!vif.rst_n) return;

      // Inputs
      if (vif.job_valid && job == null) begin
        board.check(1'b0, "i_job_valid with no job drawn");
      end
      if (vif.job_valid && job != null) begin
        job.start_cycle = cycle;
        foreach (job.base_flips[s, w]) job.base_flips[s][w] = store.flips[s][w];
        foreach (job.store[s]) job.store[s] = store.model.llrs[s];
        if (vif.stop_valid) job.stop_cycle = cycle;
      end else if (job != null && vif.stop_valid && job.stop_cycle < 0) begin
        job.stop_cycle = cycle;
      end
      if (vif.store_wr_valid) begin
        int values[LANES];
        for (int k = 0; k < LANES; k++) values[k] = int'($signed(vif.store_wr.data[k]));
        store.write(int'(vif.store_wr.slot), int'(vif.store_wr.word), values);
        if (job != null) begin
          job.store_writes++;
          job.store[int'(vif.store_wr.slot)] = store.model.llrs[int'(vif.store_wr.slot)];
        end
      end
      if (vif.burst_in_valid && job != null) begin
        job.burst_in_cycle = cycle;
        job.burst_in_code  = int'(vif.burst_in_code);
        if (outcome_reset > 0) reset_edge = cycle + outcome_reset - 1;
        outcome_reset = 0;
        if (vif.burst_in_code == BURST_STORED) store.model.burst_stored(job.model);
      end
      if (job != null && job.start_cycle == cycle - 1) job.valid_after_start = vif.slot_valid;

      // Outputs
      if (job == null && vif.slot_valid != store.model.valid) begin
        valid_mismatches++;
        if (valid_mismatches <= 5)
          board.check(1'b0, $sformatf(
                      "o_slot_valid %b with no job in the unit, expected %b",
                      vif.slot_valid,
                      store.model.valid
                      ));
      end
      if (job == null) begin
        if (vif.bank_wr_valid || vif.hyp_valid || vif.fail_valid || vif.scramble_valid ||
            vif.burst_out_valid || vif.done_valid || vif.log_valid || vif.ecc_corr_inc != 0 ||
            vif.ecc_uncorr_inc != 0 || !vif.idle) begin
          board.check(1'b0, $sformatf(
                      "output with no job in the unit: bank %b hyp %b fail %b scramble %b burst %b done %b log %b ecc %0d/%0d idle %b",
                      vif.bank_wr_valid,
                      vif.hyp_valid,
                      vif.fail_valid,
                      vif.scramble_valid,
                      vif.burst_out_valid,
                      vif.done_valid,
                      vif.log_valid,
                      vif.ecc_corr_inc,
                      vif.ecc_uncorr_inc,
                      vif.idle
                      ));
        end
        return;
      end
      if (cycle > job.start_cycle && vif.idle) job.idle_high++;
      if (vif.bank_wr_valid) begin
        tb_bank_wr_t write;
        write.cycle = cycle;
        write.bank  = int'(vif.bank_wr.bank);
        write.word  = int'(vif.bank_wr.word);
        for (int k = 0; k < LANES; k++) write.lanes[k] = int'($signed(vif.bank_wr.data[k]));
        job.writes.push_back(write);
      end
      if (vif.hyp_valid) job.hyps.push_back('{cycle, int'(vif.hyp_index), vif.hyp_corr});
      if (vif.fail_valid) job.fails.push_back('{cycle, int'(vif.fail_index), 1'b0});
      if (vif.scramble_valid) begin
        job.scramble_count++;
        job.scramble_cycle = cycle;
        job.scramble_value = vif.scramble;
      end
      if (vif.burst_out_valid) begin
        job.burst_out_count++;
        job.burst_out_cycle = cycle;
        job.burst_out_code  = int'(vif.burst_out_code);
      end
      if (vif.ecc_corr_inc != 0) job.corr_incs.push_back('{cycle, int'(vif.ecc_corr_inc)});
      if (vif.ecc_uncorr_inc != 0) job.uncorr_incs.push_back('{cycle, int'(vif.ecc_uncorr_inc)});
      if (vif.log_valid) begin
        if (job.log_held && vif.log_word != job.log_last) job.log_unstable++;
        job.log_held = !vif.log_ready;
        job.log_last = vif.log_word;
      end else if (job.log_held) begin
        job.log_unstable++;
        job.log_held = 1'b0;
      end
      if (vif.log_valid && vif.log_ready) job.logs.push_back('{cycle, vif.log_word});
      if (vif.done_valid) begin
        job.done_cycle = cycle;
        score.evaluate(job);
        finished.push_back(job);
        job = null;
        return;
      end
      if (cycle - job.start_cycle > job_limit && !hung) begin
        board.check(1'b0, $sformatf(
                    "%s: no o_done_valid within %0d cycles", job.describe(), job_limit));
        hung = 1'b1;
      end
    endfunction

    function void drive();
      if (doors.size() != 0 && job == null) begin
        tb_flip_t door;
        door = doors.pop_front();
        flip(door.slots, door.word, door.bits);
      end
      drive_job_port();
      drive_llr();
      drive_stop();
      run_faults();
      vif.log_ready = rng.chance(log_ready_percent);
    endfunction

    // Reset for reset_left cycles, then the block scrub for scrub_left
    // cycles. A stop pulse goes out in the first cycle after reset.
    task run();
      forever begin
        @(posedge vif.clk);
        sample ();
        @(negedge vif.clk);
        if (cycle == reset_edge) begin
          reset_edge = -1;
          start_reset(1, SCRUB_CYCLES);
        end
        if (reset_left > 0) begin
          if (vif.rst_n) reset();
          reset_left--;
          vif.rst_n = 1'b0;
          vif.scrub_busy = 1'b1;
          // fth_llr shares the reset and sends nothing in it. Stop pulses
          // are noise that the unit must ignore with no job in it.
          vif.job_valid = 1'b0;
          vif.job = fth_pbch_job_t'({rng.next(), rng.next(), rng.next()});
          vif.stop_valid = rng.chance(50);
          vif.store_wr_valid = 1'b0;
          vif.store_wr = fth_store_wr_t'({rng.next(), rng.next(), rng.next()});
          vif.burst_in_valid = 1'b0;
          vif.log_ready = rng.chance(50);
          continue;
        end
        first_cycle = !vif.rst_n;
        vif.rst_n   = 1'b1;
        if (scrub_left > 0) scrub_left--;
        vif.scrub_busy = scrub_left > 0;
        drive();
        if (first_cycle) vif.stop_valid = 1'b1;
      end
    endtask

    function void start_reset(int hold, int scrub);
      reset_left = hold;
      scrub_left = scrub;
      resets++;
    endfunction

    // A reset ends the job in the unit with no result.
    function void reset();
      job = null;
      plans = {};
      doors = {};
      drawn = null;
      gap_left = 0;
      outcome_owed = 1'b0;
      stop_owed = 1'b0;
      hung = 1'b0;
      store.reset();
    endfunction
  endclass

  `include "tb_pbch_tests.svh"

endpackage
