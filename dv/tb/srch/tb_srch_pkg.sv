package tb_srch_pkg;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
  import fth_tables_pkg::*;

  typedef virtual tb_srch_if tb_srch_vif;
  typedef bit [AXI_DATA_W-1:0] tb_beat_t;

  localparam int RING_ENTRIES = 8;
  localparam int SUMMARY_BYTES = 2048;
  localparam int K_MAX_ILV = 164;

  // Candidate event planned for fth_llr
  typedef enum int {
    EV_OK,
    EV_LLR,  // malformed, CAND_LLR_ERROR
    EV_MEM,  // staging error, CAND_MEM_ERROR
    EV_WALK  // never complete, failed when the next batch ends ingest
  } tb_event_e;

  // Legality rules of the interface specification
  typedef enum int {
    RULE_CAND_COUNT,
    RULE_HYP_COUNT,
    RULE_SIZE_A,
    RULE_CAND_SIZE,
    RULE_CAND_AL,
    RULE_CODE_RATE,
    RULE_RNTI_REPEAT,
    RULE_MASK,
    RULE_ALIGN
  } tb_rule_e;

  // LEVELS AND CODES
  function automatic int al_of(int code);
    return 1 << code;
  endfunction

  function automatic int e_of(int code);
    return E_PER_CCE * al_of(code);
  endfunction

  // Mother code sizes 128, 256, 512, 512 and 512 for AL 1 to 16
  function automatic int n_log_of(int code);
    return (code == 0) ? 7 : ((code == 1) ? 8 : 9);
  endfunction

  // TS 38.212 section 5.4.1.1
  function automatic int mode_of(int code, int k);
    int e;
    int n;
    e = e_of(code);
    n = 1 << n_log_of(code);
    if (e >= n) return int'(RM_REPEAT);
    if (16 * k <= 7 * e) return int'(RM_PUNCTURE);
    return int'(RM_SHORTEN);
  endfunction

  // DCI input interleaver for K (TS 38.212 section 5.3.1.1): c'_i = c_pattern[i]
  function automatic void dci_pattern(int k, ref int pattern[$]);
    pattern = {};
    for (int m = 0; m < K_MAX_ILV; m++) begin
      if (int'(DCI_ILV_MAX[m]) >= K_MAX_ILV - k)
        pattern.push_back(int'(DCI_ILV_MAX[m]) - (K_MAX_ILV - k));
    end
  endfunction

  function automatic bit is_error(fth_hyp_code_e code);
    return code >= HYP_ABORTED;
  endfunction

  function automatic bit has_payload(fth_hyp_code_e code);
    return code == HYP_DETECTED || code == HYP_THRESHOLD;
  endfunction

  // RANDOM SOURCE
  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h6a09_e667_f3bc_c908;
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

  // HYPOTHESIS
  class tb_hyp;
    int index;
    int cand;
    int size;
    int al_code;
    int a;
    int k;
    bit [MAX_RNTIS-1:0] rnti_en;

    // Engine answer prepared by the test
    fth_hyp_code_e code;
    int metric;
    int rnti_idx;
    bit [DCI_A_MAX-1:0] payload;
    bit [DCI_CRC_LEN-1:0] crc;
    bit corr;
    int delay;
    int requeue_plan;  // dispatches answered with a requeue result

    // Observed
    bit dispatched;  // cleared again by a requeue result
    int requeues;
    longint disp_cycle;
    int engine;
    bit returned;
    longint ret_cycle;
    int ret_records;  // record requests seen when the result was taken
    longint req_cycle;  // cycle of the record request
    fth_hyp_code_e ret_code;
    bit ret_corr;
    int records;
    tb_beat_t rec0;
    tb_beat_t rec1;

    function bit [DCI_K_MAX-1:0] cbits();
      int pattern[$];
      bit [DCI_K_MAX-1:0] value;
      value = '0;
      dci_pattern(k, pattern);
      foreach (pattern[i]) begin
        int j;
        j = pattern[i];
        value[i] = (j < a) ? payload[j] : crc[j-a];
      end
      return value;
    endfunction

    function string describe();
      return
          $sformatf("hyp %0d cand %0d size %0d AL %0d A %0d", index, cand, size, al_of(al_code), a);
    endfunction
  endclass

  // SEARCH BATCH
  class tb_batch;
    int id;
    int seq;
    int ring_idx;

    // Descriptor as written, so illegal values can be carried
    bit [6:0] cand_count;
    bit cand_et;
    bit [MAX_SIZES-1:0] size_valid;
    bit [MAX_RNTIS-1:0] rnti_valid;
    bit [31:0] deadline;
    bit [7:0] a[MAX_SIZES];
    bit [MAX_RNTIS-1:0] rnti_mask[MAX_SIZES];
    bit [RNTI_W-1:0] rnti[MAX_RNTIS];
    bit [AXI_ADDR_W-1:0] cand_addr;
    bit [AXI_ADDR_W-1:0] result_addr;
    bit [15:0] table_entries[$];  // memory image, past CAND_COUNT too

    // Read faults
    bit axi_err;
    int mem_err_beat = -1;

    // Ingest plan
    tb_event_e cand_event[];
    int cand_delay[];
    int walk_delay;

    // Write faults
    int wr_err_hyp = -1;
    bit sum_err;

    tb_hyp hyps[$];

    // Observed
    longint header_cycle;
    longint bind_cycle;
    int slot = -1;
    bit bound;
    bit abort_seen;  // a host abort while the batch was bound
    bit abort_maybe;  // a host abort while it waited for a bank
    longint abort_cycle;
    bit flushed;
    bit status_seen;
    fth_status_t status;
    longint status_cycle;
    int summaries;
    tb_beat_t summary[$];
    bit summary_after_records;
    int writes_open;
    bit write_failed;
    tb_event_e seen_event[];
    bit event_seen[];
    longint event_cycle[];

    function new(int id, int seq, bit [AXI_ADDR_W-1:0] region);
      this.id = id;
      this.seq = seq;
      this.ring_idx = seq % RING_ENTRIES;
      cand_count = '0;
      cand_et = 1'b0;
      size_valid = '0;
      rnti_valid = '0;
      deadline = '0;
      foreach (a[s]) a[s] = '0;
      foreach (rnti_mask[s]) rnti_mask[s] = '0;
      foreach (rnti[r]) rnti[r] = '0;
      cand_addr   = region;
      result_addr = region + 40'h400;
      walk_delay  = 0;
    endfunction

    function int entry_al(int c);
      return int'(table_entries[c][2:0]);
    endfunction

    function bit [MAX_SIZES-1:0] entry_sizes(int c);
      return table_entries[c][13:10];
    endfunction

    function void add_candidate(int al_code, bit [MAX_SIZES-1:0] sizes, tb_rng rng);
      bit [15:0] value;
      value = '0;
      value[2:0] = 3'(al_code);
      value[9:3] = 7'(rng.range(0, 127));
      value[13:10] = sizes;
      value[15:14] = 2'(rng.range(0, 3));
      table_entries.push_back(value);
      cand_count = 7'(table_entries.size());
    endfunction

    // Random entries past CAND_COUNT in the last table beat
    function void pad_table(tb_rng rng);
      while (table_entries.size() % CANDS_PER_BEAT != 0) table_entries.push_back(16'(rng.next()));
    endfunction

    // Candidates read from the table, none when CAND_COUNT is out of range
    function int table_count();
      int count;
      count = int'(cand_count);
      if (count > MAX_CANDS) return 0;
      return (count < table_entries.size()) ? count : table_entries.size();
    endfunction

    function int hypothesis_count();
      int count;
      count = 0;
      for (int c = 0; c < table_count(); c++) count += $countones(entry_sizes(c));
      return count;
    endfunction

    // LEGALITY
    function bit [8:0] violations();
      bit [8:0] rules;
      int count;
      rules = '0;
      if (cand_count == 0 || cand_count > 64) rules[RULE_CAND_COUNT] = 1'b1;
      count = hypothesis_count();
      if ((count == 0 || count > 64) && cand_count <= 64) rules[RULE_HYP_COUNT] = 1'b1;
      for (int s = 0; s < MAX_SIZES; s++) begin
        if (!size_valid[s]) continue;
        if (int'(a[s]) < DCI_A_MIN || int'(a[s]) > DCI_A_MAX) rules[RULE_SIZE_A] = 1'b1;
        if (rnti_mask[s] == '0 || (rnti_mask[s] & ~rnti_valid) != '0) rules[RULE_MASK] = 1'b1;
      end
      for (int r = 0; r < MAX_RNTIS; r++) begin
        for (int t = r + 1; t < MAX_RNTIS; t++) begin
          if (rnti_valid[r] && rnti_valid[t] && rnti[r] == rnti[t]) rules[RULE_RNTI_REPEAT] = 1'b1;
        end
      end
      for (int c = 0; c < table_count(); c++) begin
        if ((entry_sizes(c) & ~size_valid) != '0) rules[RULE_CAND_SIZE] = 1'b1;
        if (entry_al(c) > 4) begin
          rules[RULE_CAND_AL] = 1'b1;
          continue;
        end
        for (int s = 0; s < MAX_SIZES; s++) begin
          if (entry_sizes(c) [s] && int'(a[s]) + DCI_CRC_LEN > e_of(entry_al(c)))
            rules[RULE_CODE_RATE] = 1'b1;
        end
      end
      if (cand_addr[3:0] != 0 || result_addr[3:0] != 0) rules[RULE_ALIGN] = 1'b1;
      return rules;
    endfunction

    function bit legal();
      return violations() == '0;
    endfunction

    // Batches that take a slot and a bank
    function bit accepted();
      return !axi_err && mem_err_beat < 0 && legal();
    endfunction

    function fth_job_code_e fail_code();
      if (axi_err) return JOB_AXI_ERROR;
      if (mem_err_beat >= 0) return JOB_MEM_ERROR;
      return JOB_ILLEGAL;
    endfunction

    // EXPANSION, candidate-major
    function void expand();
      hyps = {};
      for (int c = 0; c < table_count(); c++) begin
        for (int s = 0; s < MAX_SIZES; s++) begin
          tb_hyp h;
          if (!entry_sizes(c) [s]) continue;
          h = new();
          h.index = hyps.size();
          h.cand = c;
          h.size = s;
          h.al_code = entry_al(c);
          h.a = int'(a[s]);
          h.k = h.a + DCI_CRC_LEN;
          h.rnti_en = rnti_mask[s];
          h.code = HYP_CRC_FAIL;
          h.delay = 50;
          hyps.push_back(h);
        end
      end
      cand_event  = new[table_count()];
      cand_delay  = new[table_count()];
      seen_event  = new[table_count()];
      event_seen  = new[table_count()];
      event_cycle = new[table_count()];
      foreach (cand_event[c]) begin
        cand_event[c] = EV_OK;
        cand_delay[c] = 5 * c;
      end
    endfunction

    // ENGINE ANSWERS
    function void set_answer(tb_hyp h, fth_hyp_code_e code, int metric, tb_rng rng);
      int pick[$];
      h.code = code;
      h.metric = 0;
      h.rnti_idx = 0;
      h.payload = '0;
      h.crc = '0;
      if (has_payload(code)) begin
        h.metric = metric;
        for (int r = 0; r < MAX_RNTIS; r++) if (h.rnti_en[r]) pick.push_back(r);
        h.rnti_idx = pick[rng.range(0, pick.size()-1)];
        for (int j = 0; j < h.a; j++) h.payload[j] = rng.chance(50);
        h.crc = DCI_CRC_LEN'(rng.next());
      end
    endfunction

    function void plan_answers(tb_rng rng, int detect_pct, int error_pct, int delay_low,
                               int delay_high);
      foreach (hyps[i]) begin
        fth_hyp_code_e code;
        int draw;
        draw = rng.range(0, 99);
        if (draw < detect_pct) code = HYP_DETECTED;
        else if (draw < detect_pct + error_pct) begin
          case (rng.range(
              0, 2
          ))
            0: code = HYP_MEM_ERROR;
            1: code = HYP_ENGINE_ERROR;
            default: code = HYP_PROG_ERROR;
          endcase
        end else begin
          case (rng.range(
              0, 2
          ))
            0: code = HYP_CRC_FAIL;
            1: code = HYP_EARLY_STOP;
            default: code = HYP_THRESHOLD;
          endcase
        end
        set_answer(hyps[i], code, rng.range(0, PM_MAX), rng);
        hyps[i].corr  = rng.chance(10);
        hyps[i].delay = rng.range(delay_low, delay_high);
      end
    endfunction

    // OUTCOME RULES
    function bit sibling_detected(int h);
      foreach (hyps[g]) begin
        if (g != h && hyps[g].cand == hyps[h].cand && hyps[g].records != 0 &&
            hyps[g].rec0[3:0] == HYP_DETECTED) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit abort_possible();
      return abort_seen || abort_maybe || write_failed ||
          (deadline != 0 && status_seen && status.cycles >= deadline);
    endfunction

    function string check_outcome(int h, fth_hyp_code_e code);
      tb_hyp hyp;
      hyp = hyps[h];
      if (hyp.dispatched) begin
        if (!hyp.returned) return $sformatf("%0s: record before its engine result", hyp.describe());
        if (code != hyp.ret_code) begin
          return $sformatf(
              "%0s: outcome %0s, engine returned %0s",
              hyp.describe(),
              code.name(),
              hyp.ret_code.name()
          );
        end
        return "";
      end
      case (code)
        HYP_LLR_ERROR: if (event_seen[hyp.cand] && seen_event[hyp.cand] == EV_LLR) return "";
        HYP_MEM_ERROR: if (event_seen[hyp.cand] && seen_event[hyp.cand] == EV_MEM) return "";
        HYP_SKIPPED: if (cand_et && sibling_detected(h)) return "";
        HYP_ABORTED: if (abort_possible()) return "";
        default: ;
      endcase
      return $sformatf(
          "%0s: outcome %0s for a hypothesis never dispatched (event %0s, abort %0d)",
          hyp.describe(),
          code.name(),
          event_seen[hyp.cand] ? seen_event[hyp.cand].name() : "none",
          abort_possible()
      );
    endfunction

    // Record of hypothesis h with the outcome it reported
    function void build_record(int h, output tb_beat_t beat0, output tb_beat_t beat1);
      tb_hyp hyp;
      fth_hyp_code_e code;
      hyp = hyps[h];
      code = fth_hyp_code_e'(hyp.rec0[3:0]);
      beat0 = '0;
      beat1 = '0;
      beat0[3:0] = code;
      beat0[4] = hyp.dispatched ? hyp.ret_corr : 1'b0;
      beat0[13:8] = 6'(h);
      beat0[19:14] = 6'(hyp.cand);
      beat0[21:20] = 2'(hyp.size);
      beat0[24:22] = 3'(hyp.al_code);
      beat0[39:32] = 8'(hyp.a);
      if (has_payload(code)) begin
        beat0[27:25] = 3'(hyp.rnti_idx);
        beat0[51:40] = 12'(hyp.metric);
        for (int j = 0; j < hyp.a; j++) begin
          if (j < 64) beat0[64+j] = hyp.payload[j];
          else beat1[j-64] = hyp.payload[j];
        end
      end
    endfunction

    function int detections();
      int count;
      count = 0;
      foreach (hyps[h]) if (hyps[h].records != 0 && hyps[h].rec0[3:0] == HYP_DETECTED) count++;
      return count;
    endfunction

    function int error_outcomes();
      int count;
      count = 0;
      foreach (hyps[h]) begin
        if (hyps[h].records != 0 && is_error(fth_hyp_code_e'(hyps[h].rec0[3:0]))) count++;
      end
      return count;
    endfunction

    function bit any_aborted();
      foreach (hyps[h]) if (hyps[h].records != 0 && hyps[h].rec0[3:0] == HYP_ABORTED) return 1'b1;
      return 1'b0;
    endfunction

    // SUMMARY
    function void build_summary(output tb_beat_t beats[$]);
      int order[$];
      foreach (hyps[h]) begin
        int pos;
        if (hyps[h].rec0[3:0] != HYP_DETECTED) continue;
        pos = order.size();
        while (pos > 0 && hyps[order[pos-1]].metric > hyps[h].metric) pos--;
        order.insert(pos, h);
      end
      beats = {};
      beats.push_back('0);
      beats[0][6:0]   = 7'(order.size());
      beats[0][14:8]  = 7'(hyps.size());
      beats[0][31:16] = 16'(seq);
      foreach (order[i]) begin
        bit [31:0] entry;
        bit duplicate;
        tb_hyp hyp;
        hyp = hyps[order[i]];
        duplicate = 1'b0;
        for (int j = 0; j < i; j++) begin
          tb_hyp better;
          better = hyps[order[j]];
          if (better.a == hyp.a && better.rnti_idx == hyp.rnti_idx && better.crc == hyp.crc) begin
            duplicate = 1'b1;
          end
        end
        entry = '0;
        entry[5:0] = 6'(hyp.index);
        entry[6] = duplicate;
        entry[19:8] = 12'(hyp.metric);
        entry[22:20] = 3'(hyp.rnti_idx);
        if (i % 4 == 0) beats.push_back('0);
        beats[1+i/4][32*(i%4)+:32] = entry;
      end
    endfunction

    function int duplicates();
      tb_beat_t beats[$];
      int count;
      build_summary(beats);
      count = 0;
      for (int i = 0; i < int'(beats[0][6:0]); i++) count += int'(beats[1+i/4][32*(i%4)+6]);
      return count;
    endfunction

    function string describe();
      return $sformatf(
          "batch %0d (seq %0d ring %0d, %0d cands, %0d hyps, et %0d, deadline %0d)",
          id,
          seq,
          ring_idx,
          cand_count,
          hyps.size(),
          cand_et,
          deadline
      );
    endfunction
  endclass

  `include "tb_srch_agents.svh"
  `include "tb_srch_tests.svh"

endpackage
