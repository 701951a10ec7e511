// Unit testbench of fth_crc against a behavioural model of the CRC rules.
module tb_crc;
  import fth_pkg::*;

  localparam int L = LIST_SIZE;
  localparam int LANES = PROG_WORD_ENTRIES;
  localparam int TAKE_W = $clog2(NODE_MAX + 1);
  localparam int CYCLE_LIMIT = 400000;
  localparam int ENTRY_DEPTH = NODE_MAX + LANES;
  localparam int ENTRY_BITS = DCI_CRC_LEN + 2;  // value, check flag and parity
  localparam int UNMASKED = DCI_CRC_LEN - DCI_MASK_LEN;
  localparam int SYNDROME_MAX = (1 << DCI_CRC_LEN) - 1;
  localparam int LIVE_ALL = (1 << L) - 1;

  // STIMULUS ITEMS
  class leaf_c;
    int count;
    bit check[NODE_MAX];
    int value[NODE_MAX];
    int live;
    int anc[L];
    bit bits[L][NODE_MAX];
    bit has_bits;
    bit corrupt;  // one of its entries has a flipped bit in the buffer
  endclass

  class program_c;
    int    syndrome;
    int    rnti_en;
    int    rnti                                                               [MAX_RNTIS];
    leaf_c leaves                                                             [        $];
    int    wrong_percent;  // chance that a check bit is decided wrong
    int    finals;
    bit    tie_finals;
    int    abort_at;  // restart the frame right after this many updates
    bit    flipped;
    bit    fixed_final;  // code cases: metrics, live mask and threshold below
    int    final_pm                                                           [        L];
    int    final_live;
    int    final_threshold;
  endclass

  class node_result_c;
    int frame;
    bit flags[L];
    int live;
    bit all_failed;
    bit error;
    bit unchecked;  // flags follow a corrupted entry and are not compared
    bit stop_point;  // a code leaf before the last one
    int accept_cycle;
  endclass

  class final_result_c;
    fth_hyp_code_e code;
    int path;
    int rnti_idx;
    int metric;
    int accept_cycle;
  endclass

  // REFERENCE MODEL
  // One frame: syndrome, failed flag and RNTI mask per path, updated leaf by
  // leaf from the text of the CRC rules.
  class crc_model;
    int syndrome[L];
    bit flag[L];
    int mask[L];
    int rnti[MAX_RNTIS];
    bit erred;

    function void start(program_c prog);
      erred = 1'b0;
      for (int l = 0; l < L; l++) begin
        syndrome[l] = prog.syndrome;
        flag[l] = 1'b0;
        mask[l] = prog.rnti_en;
      end
      foreach (rnti[r]) rnti[r] = prog.rnti[r];
    endfunction

    // Syndrome of path l after the leaf's payload bits.
    function int leaf_syndrome(leaf_c leaf, int l);
      int value;
      value = syndrome[leaf.anc[l]];
      for (int k = 0; k < leaf.count; k++) begin
        if (!leaf.check[k] && leaf.bits[l][k]) value = value ^ leaf.value[k];
      end
      return value;
    endfunction

    function node_result_c update(leaf_c leaf);
      node_result_c res;
      int new_syndrome[L];
      bit new_flag[L];
      int new_mask[L];
      res = new();
      for (int l = 0; l < L; l++) begin
        int s;
        bit f;
        int msk;
        bit masked_seen;
        s = leaf_syndrome(leaf, l);
        f = flag[leaf.anc[l]];
        msk = mask[leaf.anc[l]];
        masked_seen = 1'b0;
        for (int k = 0; k < leaf.count; k++) begin
          int m;
          bit p;
          if (!leaf.check[k]) continue;
          m = leaf.value[k];
          p = leaf.bits[l][k];
          if (m < UNMASKED) begin
            if (p != s[m]) f = 1'b1;
          end else begin
            masked_seen = 1'b1;
            for (int r = 0; r < MAX_RNTIS; r++) begin
              if (msk[r] && ((s[m] ^ rnti[r][DCI_MASK_LEN-1-(m-UNMASKED)]) != p)) msk[r] = 1'b0;
            end
          end
        end
        if (masked_seen && msk == 0) f = 1'b1;
        new_syndrome[l] = s;
        new_flag[l] = f;
        new_mask[l] = msk;
      end
      res.all_failed = 1'b1;
      for (int l = 0; l < L; l++) begin
        syndrome[l] = new_syndrome[l];
        flag[l] = new_flag[l];
        mask[l] = new_mask[l];
        res.flags[l] = new_flag[l];
        if (l < leaf.live && !new_flag[l]) res.all_failed = 1'b0;
      end
      res.live  = leaf.live;
      res.error = leaf.corrupt;
      if (leaf.corrupt) erred = 1'b1;
      res.unchecked = erred;
      return res;
    endfunction

    function final_result_c choose(int pm[L], int live, int threshold);
      final_result_c res;
      int best;
      res  = new();
      best = -1;
      for (int l = 0; l < L; l++) begin
        if (!live[l] || flag[l]) continue;
        if (best < 0 || pm[l] < pm[best]) best = l;
      end
      res.path = 0;
      res.rnti_idx = 0;
      res.metric = 0;
      if (erred) begin
        res.code = HYP_MEM_ERROR;
        return res;
      end
      if (best < 0) begin
        res.code = HYP_CRC_FAIL;
        return res;
      end
      res.code   = (pm[best] <= threshold) ? HYP_DETECTED : HYP_THRESHOLD;
      res.path   = best;
      res.metric = pm[best];
      for (int r = MAX_RNTIS - 1; r >= 0; r--) begin
        if (mask[best][r]) res.rnti_idx = r;
      end
      return res;
    endfunction
  endclass

  // DUT
  logic                                           clk;
  logic                                           rst_n;
  logic                                           init_valid;
  logic           [    FRAME_W-1:0]               init_frame;
  logic           [DCI_CRC_LEN-1:0]               init_syndrome;
  logic           [  MAX_RNTIS-1:0]               init_rnti_en;
  logic           [  MAX_RNTIS-1:0][  RNTI_W-1:0] init_rnti;
  logic           [      LANES-1:0]               entry_valid;
  logic           [    FRAME_W-1:0]               entry_frame;
  fth_crc_entry_t [      LANES-1:0]               entry;
  logic                                           entry_ready;
  logic                                           node_valid;
  logic                                           node_ready;
  logic           [    FRAME_W-1:0]               node_frame;
  logic           [     TAKE_W-1:0]               node_count;
  logic           [  LIST_SIZE-1:0]               node_live;
  logic           [  LIST_SIZE-1:0][  PATH_W-1:0] node_anc;
  logic           [  LIST_SIZE-1:0][NODE_MAX-1:0] node_bits;
  logic                                           node_done;
  logic           [  LIST_SIZE-1:0]               node_flags;
  logic                                           node_all_failed;
  logic                                           node_err;
  logic                                           final_valid;
  logic           [    FRAME_W-1:0]               final_frame;
  logic           [  LIST_SIZE-1:0][    PM_W-1:0] final_pm;
  logic           [  LIST_SIZE-1:0]               final_live;
  logic           [       PM_W-1:0]               final_threshold;
  logic                                           final_out_valid;
  fth_hyp_code_e                                  final_code;
  logic           [     PATH_W-1:0]               final_path;
  logic           [ RNTI_IDX_W-1:0]               final_rnti_idx;
  logic           [       PM_W-1:0]               final_metric;

  fth_crc u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_valid     (init_valid),
      .i_init_frame     (init_frame),
      .i_init_syndrome  (init_syndrome),
      .i_init_rnti_en   (init_rnti_en),
      .i_init_rnti      (init_rnti),
      .i_entry_valid    (entry_valid),
      .i_entry_frame    (entry_frame),
      .i_entry          (entry),
      .o_entry_ready    (entry_ready),
      .i_node_valid     (node_valid),
      .o_node_ready     (node_ready),
      .i_node_frame     (node_frame),
      .i_node_count     (node_count),
      .i_node_live      (node_live),
      .i_node_anc       (node_anc),
      .i_node_bits      (node_bits),
      .o_node_done      (node_done),
      .o_node_flags     (node_flags),
      .o_node_all_failed(node_all_failed),
      .o_node_err       (node_err),
      .i_final_valid    (final_valid),
      .i_final_frame    (final_frame),
      .i_final_pm       (final_pm),
      .i_final_live     (final_live),
      .i_final_threshold(final_threshold),
      .o_final_valid    (final_out_valid),
      .o_final_code     (final_code),
      .o_final_path     (final_path),
      .o_final_rnti_idx (final_rnti_idx),
      .o_final_metric   (final_metric)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // FRAME DRIVER STATE
  typedef enum int {
    FRAME_IDLE,
    FRAME_RUN,
    FRAME_FINAL
  } frame_phase_e;

  crc_model      model                                        [NUM_FRAMES];
  program_c      program_q                                    [NUM_FRAMES] [$];
  program_c      current                                      [NUM_FRAMES];
  frame_phase_e  phase                                        [NUM_FRAMES];
  int            entry_q                                      [NUM_FRAMES] [$];  // {check, value}
  int            leaf_next                                    [NUM_FRAMES];
  int            in_flight                                    [NUM_FRAMES];
  int            finals_left                                  [NUM_FRAMES];
  node_result_c  node_expect_q                                [         $];
  final_result_c final_expect_q                               [         $];
  leaf_c         node_presented;
  int            entry_lanes;  // entries presented this cycle
  bit            entry_presented;
  int            cycle;
  int            passed;
  int            failed;
  int            idle_percent;
  int            entries_pushed;
  int            node_latency;
  int            final_latency;
  int            all_failed_seen;
  int            detected_seen;
  int            threshold_seen;
  int            crc_fail_seen;
  bit            release_start;
  int            entry_stalls;
  int            node_stalls;
  int            back_to_back;
  int            full_leaves;
  int            last_accept                                  [NUM_FRAMES];
  int            aborts;
  int            last_any_accept;
  int            queued_flips;
  int            free_flips;
  int            errors_seen;
  int            mem_error_seen;
  int            early_stop_seen;
  int            code_cases;

  task automatic fail(input string what);
    failed++;
    $display("tb_crc: FAIL at cycle %0d: %s", cycle, what);
  endtask

  function automatic bit all_idle();
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (program_q[f].size() != 0 || phase[f] != FRAME_IDLE) return 1'b0;
    end
    return node_expect_q.size() == 0 && final_expect_q.size() == 0;
  endfunction

  // Check bits are decided right most of the time, so paths live long
  // enough to reach the masked bits.
  function automatic void decide_bits(int f, leaf_c leaf);
    for (int l = 0; l < L; l++) begin
      int s;
      int target;
      int set_bits[$];
      for (int k = 0; k < leaf.count; k++) begin
        if (!leaf.check[k]) leaf.bits[l][k] = 1'($urandom_range(1));
      end
      s = model[f].leaf_syndrome(leaf, l);
      for (int r = 0; r < MAX_RNTIS; r++) begin
        if (model[f].mask[leaf.anc[l]][r]) set_bits.push_back(r);
      end
      target = (set_bits.size() != 0) ? set_bits[$urandom_range(set_bits.size()-1)] : 0;
      for (int k = 0; k < leaf.count; k++) begin
        int m;
        bit right;
        if (!leaf.check[k]) continue;
        m = leaf.value[k];
        right = (m < UNMASKED) ? s[m] : s[m] ^ model[f].rnti[target][DCI_MASK_LEN-1-(m-UNMASKED)];
        if ($urandom_range(99) < current[f].wrong_percent) right = !right;
        leaf.bits[l][k] = right;
      end
    end
    leaf.has_bits = 1'b1;
  endfunction

  task automatic start_program(input int f);
    program_c prog;
    prog = program_q[f].pop_front();
    current[f] = prog;
    model[f].start(prog);
    init_valid <= 1'b1;
    init_frame <= FRAME_W'(f);
    init_syndrome <= DCI_CRC_LEN'(prog.syndrome);
    init_rnti_en <= MAX_RNTIS'(prog.rnti_en);
    for (int r = 0; r < MAX_RNTIS; r++) init_rnti[r] <= RNTI_W'(prog.rnti[r]);
    entry_q[f].delete();
    foreach (prog.leaves[n]) begin
      for (int k = 0; k < prog.leaves[n].count; k++) begin
        entry_q[f].push_back((int'(prog.leaves[n].check[k]) << 24) | prog.leaves[n].value[k]);
      end
    end
    leaf_next[f] = 0;
    phase[f] = FRAME_RUN;
  endtask

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_crc: cycle limit");
    if (!rst_n) begin
      if (entry_ready || node_ready) fail("a port is ready in reset");
      init_valid <= 1'b0;
      if (release_start) begin
        start_program(0);
        release_start = 1'b0;
      end
      entry_valid <= '0;
      node_valid  <= 1'b0;
      final_valid <= 1'b0;
      entry_presented = 1'b0;
      node_presented  = null;
    end else begin
      // results
      if (node_done) begin
        node_result_c exp;
        bit ok;
        if (node_expect_q.size() == 0) begin
          fail("unexpected node done");
        end else begin
          exp = node_expect_q.pop_front();
          ok  = node_err == exp.error;
          if (!exp.unchecked) begin
            if (node_all_failed != exp.all_failed) ok = 1'b0;
            for (int l = 0; l < exp.live; l++) begin
              if (node_flags[l] != exp.flags[l]) ok = 1'b0;
            end
            if (exp.all_failed) all_failed_seen++;
          end
          if (cycle - exp.accept_cycle != 2) ok = 1'b0;
          node_latency = cycle - exp.accept_cycle;
          if (node_err) errors_seen++;
          if (ok) passed++;
          if (ok && exp.stop_point && exp.all_failed) early_stop_seen++;
          if (!ok)
            fail($sformatf(
                 "frame %0d update: flags %b all %b error %b, expected all %b error %b after %0d cycles",
                 exp.frame,
                 node_flags,
                 node_all_failed,
                 node_err,
                 exp.all_failed,
                 exp.error,
                 node_latency
                 ));
          in_flight[exp.frame]--;
        end
      end

      if (final_out_valid) begin
        final_result_c exp;
        if (final_expect_q.size() == 0) begin
          fail("unexpected final");
        end else begin
          exp = final_expect_q.pop_front();
          final_latency = cycle - exp.accept_cycle;
          case (exp.code)
            HYP_DETECTED: detected_seen++;
            HYP_THRESHOLD: threshold_seen++;
            HYP_MEM_ERROR: mem_error_seen++;
            default: crc_fail_seen++;
          endcase
          if (final_code == exp.code && final_path == PATH_W'(exp.path) &&
              final_rnti_idx == RNTI_IDX_W'(exp.rnti_idx) && final_metric == PM_W'(exp.metric) &&
              final_latency == 2) begin
            passed++;
          end else begin
            fail($sformatf(
                 "final: code %s path %0d rnti %0d metric %0d, expected %s %0d %0d %0d",
                 final_code.name(),
                 final_path,
                 final_rnti_idx,
                 final_metric,
                 exp.code.name(),
                 exp.path,
                 exp.rnti_idx,
                 exp.metric
                 ));
          end
        end
      end

      // accepted transfers
      if (entry_presented && !entry_ready) entry_stalls++;
      if (node_valid && !node_ready) node_stalls++;
      if (entry_presented && entry_ready) begin
        for (int k = 0; k < entry_lanes; k++) void'(entry_q[entry_frame].pop_front());
        entries_pushed += entry_lanes;
      end
      if (node_valid && node_ready) begin
        node_result_c exp;
        int f;
        f = int'(node_frame);
        if (last_any_accept == cycle - 1) back_to_back++;
        last_any_accept = cycle;
        if (node_presented.count == NODE_MAX) full_leaves++;
        last_accept[f] = cycle;
        exp = model[f].update(node_presented);
        exp.stop_point = current[f].fixed_final && leaf_next[f] < current[f].leaves.size() - 1;
        exp.frame = f;
        exp.accept_cycle = cycle;
        node_expect_q.push_back(exp);
        in_flight[f]++;
        leaf_next[f]++;
      end
      init_valid  <= 1'b0;
      final_valid <= 1'b0;
      entry_valid <= '0;
      entry_presented = 1'b0;
      node_valid <= 1'b0;
      node_presented = null;

      // frame phases: start, finals
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (phase[f] == FRAME_RUN && leaf_next[f] == current[f].leaves.size() &&
            in_flight[f] == 0) begin
          phase[f] = FRAME_FINAL;
          finals_left[f] = current[f].finals;
        end
      end
      begin
        int order[NUM_FRAMES];
        bit started;
        int started_frame;
        bit finaled;
        order[0] = $urandom_range(1);
        order[1] = 1 - order[0];
        started = 1'b0;
        started_frame = -1;
        finaled = 1'b0;
        foreach (order[k]) begin
          int f;
          f = order[k];
          // a start in the cycle after an update request drops that update
          if (phase[f] == FRAME_RUN && leaf_next[f] == current[f].abort_at &&
              last_accept[f] == cycle && program_q[f].size() != 0 && !started) begin
            node_result_c dropped;
            dropped = node_expect_q.pop_back();
            if (dropped.frame != f) fail("testbench lost track of the dropped update");
            in_flight[f]--;
            aborts++;
            start_program(f);
            started = 1'b1;
            started_frame = f;
            continue;
          end
          if (phase[f] == FRAME_IDLE && program_q[f].size() != 0 && !started && $urandom_range(
                  99
              ) >= idle_percent) begin
            start_program(f);
            started = 1'b1;
            started_frame = f;
          end else if (phase[f] == FRAME_FINAL && !finaled) begin
            if (finals_left[f] == 0) begin
              phase[f] = FRAME_IDLE;
            end else if ($urandom_range(99) >= idle_percent) begin
              int pm[L];
              int live;
              int threshold;
              final_result_c exp;
              if (current[f].fixed_final) begin
                pm = current[f].final_pm;
                live = current[f].final_live;
                threshold = current[f].final_threshold;
              end else begin
                live = 0;
                while (live == 0) live = $urandom_range(LIVE_ALL);
                if ($urandom_range(3) == 0) live = LIVE_ALL;
                for (int l = 0; l < L; l++) begin
                  pm[l] = current[f].tie_finals ? 100 + $urandom_range(2) : $urandom_range(4095);
                end
                threshold = $urandom_range(4095);
                begin
                  final_result_c probe;
                  probe = model[f].choose(pm, live, 0);
                  case ($urandom_range(
                      3
                  ))
                    0: threshold = probe.metric;
                    1: threshold = (probe.metric > 0) ? probe.metric - 1 : 0;
                    default: ;
                  endcase
                end
              end
              exp = model[f].choose(pm, live, threshold);
              exp.accept_cycle = cycle + 1;  // sampled at the next edge
              final_expect_q.push_back(exp);
              final_valid <= 1'b1;
              final_frame <= FRAME_W'(f);
              final_live <= LIST_SIZE'(live);
              final_threshold <= PM_W'(threshold);
              for (int l = 0; l < L; l++) final_pm[l] <= PM_W'(pm[l]);
              finals_left[f]--;
              finaled = 1'b1;
            end
          end
        end

        // entries: a random lane pattern carries the next entries in order
        foreach (order[k]) begin
          int f;
          f = order[k];
          if (phase[f] != FRAME_RUN || entry_q[f].size() == 0 || entry_presented) continue;
          if ($urandom_range(99) < idle_percent) continue;
          begin
            logic [LANES-1:0] valid;
            int taken;
            valid = LANES'($urandom_range(15));
            if (valid == '0) valid = LANES'(1);
            taken = 0;
            for (int i = 0; i < LANES; i++) begin
              entry[i] <= {OP_F, 28'($urandom())};
              if (valid[i] && taken < entry_q[f].size()) begin
                int item;
                item = entry_q[f][taken];
                entry[i] <= '{
                    op: item[24] ? OP_CRC_CHK : OP_CRC_PAY,
                    rsvd: '0,
                    value: item[23:0]
                };
                taken++;
              end else begin
                valid[i] = 1'b0;
              end
            end
            entry_valid <= valid;
            entry_frame <= FRAME_W'(f);
            entry_lanes = taken;
            entry_presented = 1'b1;
          end
        end

        // node updates, in leaf order per frame
        foreach (order[k]) begin
          int f;
          leaf_c leaf;
          f = order[k];
          if (phase[f] != FRAME_RUN || leaf_next[f] >= current[f].leaves.size()) continue;
          if (node_presented != null || started_frame == f) continue;
          if ($urandom_range(99) < idle_percent) continue;
          leaf = current[f].leaves[leaf_next[f]];
          // the model has already taken every earlier leaf at its acceptance
          if (!leaf.has_bits) decide_bits(f, leaf);
          node_presented = leaf;
          node_valid <= 1'b1;
          node_frame <= FRAME_W'(f);
          node_count <= TAKE_W'(leaf.count);
          node_live  <= LIST_SIZE'((1 << leaf.live) - 1);
          for (int l = 0; l < L; l++) begin
            node_anc[l] <= PATH_W'(leaf.anc[l]);
            for (int k = 0; k < NODE_MAX; k++) node_bits[l][k] <= leaf.bits[l][k];
          end
        end
      end
    end
  end

  // PROGRAM GENERATORS
  function automatic int random_count();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return 32;
      3: return 1 << $urandom_range(5);
      default: return $urandom_range(32);
    endcase
  endfunction

  // Leaves take payload columns and the 24 check indices in a random order
  // until every check has been placed.
  function automatic program_c make_program(input int wrong_percent, input int rnti_en);
    program_c prog;
    int checks[$];
    int live;
    prog = new();
    prog.syndrome = $urandom_range(SYNDROME_MAX);
    prog.rnti_en = rnti_en;
    prog.rnti[0] = $urandom_range(32'hffff);
    for (int r = 1; r < MAX_RNTIS; r++) begin
      // neighbours differ in one masked bit, so masks often keep two RNTIs
      prog.rnti[r] = ($urandom_range(1) == 1) ?
          prog.rnti[r-1] ^ (1 << $urandom_range(DCI_MASK_LEN - 1)) : $urandom_range(32'hffff);
    end
    prog.wrong_percent = wrong_percent;
    prog.finals = 3;
    prog.tie_finals = 1'($urandom_range(1));
    prog.abort_at = -1;
    prog.flipped = 1'b0;
    for (int m = 0; m < DCI_CRC_LEN; m++) checks.push_back(m);
    checks.shuffle();
    live = 1;
    while (checks.size() != 0) begin
      leaf_c leaf;
      int previous;
      leaf = new();
      leaf.count = random_count();
      for (int k = 0; k < leaf.count; k++) begin
        leaf.check[k] = (checks.size() != 0) && ($urandom_range(3) == 0);
        if (leaf.check[k]) leaf.value[k] = checks.pop_front();
        else leaf.value[k] = $urandom_range(SYNDROME_MAX);
      end
      previous = live;
      case ($urandom_range(
          3
      ))
        0: live = previous;
        1: live = (2 * previous > L) ? L : 2 * previous;
        default: live = $urandom_range(L, 1);
      endcase
      leaf.live = live;
      for (int l = 0; l < L; l++) leaf.anc[l] = $urandom_range(previous - 1);
      leaf.has_bits = 1'b0;
      leaf.corrupt  = 1'b0;
      prog.leaves.push_back(leaf);
    end
    return prog;
  endfunction

`ifdef FTH_PROOF_SIZE
  // CODES OF N = 16
  // A code case is a DCI on a code of N = 16: frozen set from the polar
  // sequence, leaves by the node rules, c' order by the DCI interleaver. The
  // sent bits ride on one line of survivors and the other paths carry copies
  // with random errors.
  localparam int N = DEC_N_MAX;
  localparam int LOG_N = DEC_LOG_N_MAX;
  localparam int ILV_K_MAX = 164;
  localparam int RNTI_MASKED = (1 << DCI_MASK_LEN) - 1;  // RNTI bits that reach the mask

  typedef enum int {
    CASE_DETECTED,
    CASE_OTHER_PATH,
    CASE_THRESHOLD,
    CASE_UNDETECTED,
    CASE_EARLY_STOP
  } code_case_e;

  // CRC parity of a message, p_m in bit m.
  function automatic int crc_parity(input bit message[$]);
    int poly;
    int state;
    int parity;
    case (DCI_CRC_LEN)
      6: poly = int'(fth_tables_pkg::CRC6_POLY);
      11: poly = int'(fth_tables_pkg::CRC11_POLY);
      default: poly = int'(fth_tables_pkg::CRC24C_POLY);
    endcase
    state = 0;
    foreach (message[i]) begin
      bit feedback;
      feedback = message[i] ^ state[DCI_CRC_LEN-1];
      state = (state << 1) & SYNDROME_MAX;
      if (feedback) state = state ^ poly;
    end
    parity = 0;
    for (int m = 0; m < DCI_CRC_LEN; m++) parity[m] = state[DCI_CRC_LEN-1-m];
    return parity;
  endfunction

  // Information bits of each leaf in decode order.
  function automatic void leaf_sizes(input int k, ref int counts[$]);
    bit frozen[N];
    int seen;
    int stack_stage[$];
    int stack_base[$];
    foreach (frozen[i]) frozen[i] = 1'b1;
    seen = 0;
    for (int r = 1023; r >= 0 && seen < k; r--) begin
      int q;
      q = int'(fth_tables_pkg::REL_SEQ[r]);
      if (q < N) begin
        frozen[q] = 1'b0;
        seen++;
      end
    end
    counts.delete();
    stack_stage.push_back(LOG_N);
    stack_base.push_back(0);
    while (stack_stage.size() != 0) begin
      int stage;
      int base;
      int size;
      int info;
      bit leaf;
      stage = stack_stage.pop_back();
      base  = stack_base.pop_back();
      size  = 1 << stage;
      info  = 0;
      for (int i = 0; i < size; i++) info += !frozen[base+i];
      leaf = (info == 0) || (size == 1) ||
          (info == 1 && !frozen[base+size-1] && size <= REP_MAX) ||
          (info == size && size <= R1_MAX) ||
          (info == size - 1 && frozen[base] && size <= SPC_MAX);
      if (stage == LOG_N) leaf = 1'b0;  // the compiler always splits the root
      if (leaf) begin
        counts.push_back(info);
      end else begin
        stack_stage.push_back(stage - 1);
        stack_base.push_back(base + size / 2);
        stack_stage.push_back(stage - 1);
        stack_base.push_back(base);
      end
    end
  endfunction

  function automatic program_c build_code_case(input code_case_e kind, input int a_len,
                                               output int true_path);
    program_c prog;
    int k;
    int counts[$];
    int interleaver[$];
    bit payload[$];
    bit message[$];
    bit sent[$];  // c in transmission order
    int column[$];
    int parity;
    int rnti_sent;
    int sent_index;
    int previous;
    int line;
    int ordinal;
    k = a_len + DCI_CRC_LEN;
    leaf_sizes(k, counts);
    for (int m = 0; m < ILV_K_MAX; m++) begin
      int value;
      value = int'(fth_tables_pkg::DCI_ILV_MAX[m]);
      if (value >= ILV_K_MAX - k) interleaver.push_back(value - (ILV_K_MAX - k));
    end

    // payload, columns, initial syndrome and the masked parity
    for (int j = 0; j < a_len; j++) payload.push_back(1'($urandom_range(1)));
    for (int j = 0; j < a_len; j++) begin
      bit unit[$];
      for (int i = 0; i < a_len; i++) unit.push_back(i == j);
      column.push_back(crc_parity(unit));
    end
    for (int i = 0; i < DCI_CRC_LEN; i++) message.push_back(1'b1);
    for (int j = 0; j < a_len; j++) message.push_back(1'b0);
    prog = new();
    prog.syndrome = crc_parity(message);
    for (int j = 0; j < a_len; j++) message[DCI_CRC_LEN+j] = payload[j];
    parity = crc_parity(message);
    rnti_sent = $urandom_range(32'hffff);
    sent = payload;
    for (int m = 0; m < DCI_CRC_LEN; m++) begin
      bit p;
      p = parity[m];
      if (m >= UNMASKED) p = p ^ rnti_sent[DCI_MASK_LEN-1-(m-UNMASKED)];
      sent.push_back(p);
    end

    // RNTIs: the sent one enabled, or left out with no alias in the mask
    sent_index = $urandom_range(MAX_RNTIS - 1);
    for (int r = 0; r < MAX_RNTIS; r++) begin
      prog.rnti[r] = $urandom_range(32'hffff);
      if (((prog.rnti[r] ^ rnti_sent) & RNTI_MASKED) == 0) prog.rnti[r] ^= 1;
    end
    prog.rnti_en = $urandom_range(255) | 1;
    if (kind inside {CASE_DETECTED, CASE_OTHER_PATH, CASE_THRESHOLD}) begin
      prog.rnti[sent_index] = rnti_sent;
      prog.rnti_en |= 1 << sent_index;
    end

    // leaves and survivors
    previous = 1;
    line = 0;
    ordinal = 0;
    foreach (counts[n]) begin
      leaf_c leaf;
      int line_next;
      leaf = new();
      leaf.count = counts[n];
      for (int k_leaf = 0; k_leaf < leaf.count; k_leaf++) begin
        int j;
        j = interleaver[ordinal+k_leaf];
        leaf.check[k_leaf] = j >= a_len;
        leaf.value[k_leaf] = (j < a_len) ? column[j] : j - a_len;
      end
      leaf.live = (leaf.count == 0) ? previous : ((2 * previous > L) ? L : 2 * previous);
      line_next = (kind == CASE_OTHER_PATH && leaf.live > 1) ? 1 : 0;
      for (int l = 0; l < L; l++) begin
        leaf.anc[l] = (l == line_next) ? line : $urandom_range(previous - 1);
        for (int k_leaf = 0; k_leaf < leaf.count; k_leaf++) begin
          bit value;
          value = sent[interleaver[ordinal+k_leaf]];
          if (l != line_next && $urandom_range(2) == 0) value = !value;
          leaf.bits[l][k_leaf] = value;
        end
      end
      leaf.has_bits = 1'b1;
      leaf.corrupt  = 1'b0;
      prog.leaves.push_back(leaf);
      ordinal += leaf.count;
      previous = leaf.live;
      line = line_next;
    end
    true_path = line;

    // final choice: the sent line at the second lowest metric or lower
    prog.wrong_percent = 0;
    prog.finals = 1;
    prog.tie_finals = 1'b0;
    prog.abort_at = -1;
    prog.flipped = 1'b0;
    prog.fixed_final = 1'b1;
    prog.final_live = (1 << previous) - 1;
    for (int l = 0; l < L; l++) prog.final_pm[l] = $urandom_range(900, 200);
    prog.final_pm[line] = $urandom_range(190, 20);
    if (kind == CASE_OTHER_PATH) prog.final_pm[0] = 10;
    prog.final_threshold = (kind == CASE_THRESHOLD) ? prog.final_pm[line] - 1 :
        (kind == CASE_DETECTED) ? prog.final_pm[line] : PM_MAX;
    return prog;
  endfunction

  // The case is redrawn until the reference gives the outcome it stands for.
  task automatic push_code_case(input int f, input code_case_e kind, input int a_len);
    for (int attempt = 0; attempt < 200; attempt++) begin
      program_c prog;
      crc_model scratch;
      final_result_c choice;
      int true_path;
      bit stopped;
      bit met;
      prog = build_code_case(kind, a_len, true_path);
      scratch = new();
      scratch.start(prog);
      stopped = 1'b0;
      foreach (prog.leaves[n]) begin
        node_result_c res;
        res = scratch.update(prog.leaves[n]);
        if (res.all_failed && n < prog.leaves.size() - 1) stopped = 1'b1;
      end
      choice = scratch.choose(prog.final_pm, prog.final_live, prog.final_threshold);
      case (kind)
        CASE_DETECTED, CASE_OTHER_PATH:
        met = !stopped && choice.code == HYP_DETECTED && choice.path == true_path;
        CASE_THRESHOLD: met = !stopped && choice.code == HYP_THRESHOLD && choice.path == true_path;
        CASE_UNDETECTED: met = !stopped && choice.code == HYP_CRC_FAIL;
        default: met = stopped && choice.code == HYP_CRC_FAIL;
      endcase
      if (met) begin
        program_q[f].push_back(prog);
        code_cases++;
        return;
      end
    end
    fail($sformatf("no %s case found for A = %0d", kind.name(), a_len));
  endtask
`endif

  // BACKDOOR
  // Generate blocks take constant indices, hence the choice on the frame.
  localparam int INDEX_W = $clog2(ENTRY_DEPTH);
  localparam int BIT_W = $clog2(ENTRY_BITS);

  function automatic void buffer_state(input int f, output int count, output int take);
    if (f == 0) begin
      count = int'(u_dut.g_buffer[0].u_buffer.count_r);
      take  = int'(u_dut.g_buffer[0].u_buffer.take);
    end else begin
      count = int'(u_dut.g_buffer[1].u_buffer.count_r);
      take  = int'(u_dut.g_buffer[1].u_buffer.take);
    end
  endfunction

  function automatic void flip_entry(input int f, input int index, input int bit_index);
    if (f == 0) u_dut.g_buffer[0].u_buffer.flip_bit(INDEX_W'(index), BIT_W'(bit_index));
    else u_dut.g_buffer[1].u_buffer.flip_bit(INDEX_W'(index), BIT_W'(bit_index));
  endfunction

  // Flips one bit of an entry that a later update of frame f reads, and marks
  // that leaf, or one bit of a free slot, which must do no harm. Entries below
  // the pending pop are skipped, since they are already read.
  task automatic try_flip(input int f, input bit queued);
    int count;
    int take;
    int index;
    int ordinal;
    bit found;
    if (phase[f] != FRAME_RUN) return;
    buffer_state(f, count, take);
    if (queued) begin
      if (current[f].flipped || count <= take) return;
      index   = $urandom_range(count - 1, take);
      ordinal = index - take;
      for (int n = 0; n < leaf_next[f]; n++) ordinal += current[f].leaves[n].count;
      found = 1'b0;
      foreach (current[f].leaves[n]) begin
        if (!found && ordinal < current[f].leaves[n].count) begin
          if (n < leaf_next[f]) fail("flipped entry belongs to a leaf already taken");
          current[f].leaves[n].corrupt = 1'b1;
          found = 1'b1;
        end
        if (!found) ordinal -= current[f].leaves[n].count;
      end
      if (!found) fail("flipped entry belongs to no leaf");
      current[f].flipped = 1'b1;
      queued_flips++;
    end else begin
      if (count >= ENTRY_DEPTH) return;
      index = $urandom_range(ENTRY_DEPTH - 1, count);
      free_flips++;
    end
    flip_entry(f, index, $urandom_range(ENTRY_BITS - 1));
  endtask

  task automatic run_until_idle(input int limit);
    int start;
    start = cycle;
    while (!all_idle()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("phase did not drain");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // PHASES
  initial begin
    int seed;
    program_c prog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_crc: seed %0d", seed);
    for (int f = 0; f < NUM_FRAMES; f++) begin
      model[f] = new();
      phase[f] = FRAME_IDLE;
      leaf_next[f] = 0;
      in_flight[f] = 0;
    end
    passed = 0;
    failed = 0;
    cycle = 0;
    idle_percent = 0;
    entries_pushed = 0;
    all_failed_seen = 0;
    detected_seen = 0;
    threshold_seen = 0;
    crc_fail_seen = 0;
    release_start = 1'b0;
    aborts = 0;
    last_any_accept = -10;
    queued_flips = 0;
    free_flips = 0;
    errors_seen = 0;
    mem_error_seen = 0;
    early_stop_seen = 0;
    code_cases = 0;
    node_presented = null;
    entry_presented = 1'b0;
    init_valid = 1'b0;
    entry_valid = '0;
    node_valid = 1'b0;
    final_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // clean programs: every check right, so the final choice detects
    for (int f = 0; f < NUM_FRAMES; f++) program_q[f].push_back(make_program(0, 32'hff));
    run_until_idle(5000);

    // every live path fails part-way
    for (int f = 0; f < NUM_FRAMES; f++) program_q[f].push_back(make_program(100, 32'hff));
    run_until_idle(5000);

    // no RNTI enabled: the first masked check empties the mask
    for (int f = 0; f < NUM_FRAMES; f++) program_q[f].push_back(make_program(0, 32'h00));
    run_until_idle(5000);

    // one RNTI, masked and unmasked mismatches, ties in the final choice
    for (int f = 0; f < NUM_FRAMES; f++) begin
      prog = make_program(3, 32'h01 << $urandom_range(7));
      prog.tie_finals = 1'b1;
      prog.finals = 8;
      program_q[f].push_back(prog);
    end
    run_until_idle(5000);

`ifdef FTH_PROOF_SIZE
    // codes of N = 16 with CRC6 and the RNTI mask
    begin
      int detected_before;
      int threshold_before;
      int crc_fail_before;
      detected_before  = detected_seen;
      threshold_before = threshold_seen;
      crc_fail_before  = crc_fail_seen;
      for (int a_len = DCI_A_MIN; a_len <= DCI_A_MAX; a_len++) begin
        push_code_case(a_len % NUM_FRAMES, CASE_DETECTED, a_len);
      end
      push_code_case(0, CASE_OTHER_PATH, 4);
      push_code_case(1, CASE_OTHER_PATH, 7);
      push_code_case(0, CASE_THRESHOLD, 6);
      push_code_case(0, CASE_UNDETECTED, 8);
      push_code_case(1, CASE_UNDETECTED, 3);
      push_code_case(1, CASE_EARLY_STOP, 1);
      push_code_case(0, CASE_EARLY_STOP, 2);
      run_until_idle(20000);
      $display("tb_crc: %0d code cases: %0d detected, %0d threshold, %0d crc fail, %0d early stops",
               code_cases, detected_seen - detected_before, threshold_seen - threshold_before,
               crc_fail_seen - crc_fail_before, early_stop_seen);
      if (code_cases == DCI_A_MAX - DCI_A_MIN + 8 && detected_seen - detected_before == 12 &&
          threshold_seen - threshold_before == 1 && crc_fail_seen - crc_fail_before == 4 &&
          early_stop_seen >= 2) begin
        passed++;
      end else begin
        fail("code cases did not give their outcomes");
      end
    end

`endif
    // a start drops the update taken in the cycle before it
    for (int k = 0; k < 6; k++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        // a restart needs a leaf after the dropped one, which short CRCs may lack
        do prog = make_program(2, 32'hff); while (prog.leaves.size() <= 1 + k % 3);
        prog.abort_at = 1 + k % 3;
        program_q[f].push_back(prog);
      end
    end
    for (int f = 0; f < NUM_FRAMES; f++) program_q[f].push_back(make_program(2, 32'hff));
    run_until_idle(20000);
    if (aborts == 2 * 6) passed++;
    else fail($sformatf("%0d of 12 restarts in mid-program", aborts));

    // random programs on both frames, with and without gaps
    for (int round = 0; round < 4; round++) begin
      idle_percent = (round % 2) * 30;
      for (int f = 0; f < NUM_FRAMES; f++) begin
        for (int k = 0; k < 40; k++) begin
          program_q[f].push_back(make_program(
                                 $urandom_range(4) * $urandom_range(3), $urandom_range(255)));
        end
      end
      run_until_idle(100000);
    end
    idle_percent = 0;

    // flipped bits in queued entries and in free slots
    for (int f = 0; f < NUM_FRAMES; f++) begin
      for (int k = 0; k < 12; k++) program_q[f].push_back(make_program(2, 32'hff));
    end
    begin
      int start;
      start = cycle;
      while (!all_idle() && cycle - start <= 40000) begin
        @(negedge clk);
        if ($urandom_range(7) == 0) begin
          try_flip($urandom_range(NUM_FRAMES - 1), $urandom_range(2) != 0);
        end
      end
    end
    run_until_idle(5000);
    if (queued_flips >= NUM_FRAMES && free_flips != 0 && errors_seen == queued_flips &&
        mem_error_seen == 3 * queued_flips) begin
      passed++;
    end else begin
      fail($sformatf(
           "%0d queued and %0d free flips gave %0d error updates and %0d HYP_MEM_ERROR finals",
           queued_flips,
           free_flips,
           errors_seen,
           mem_error_seen
           ));
    end

    // reset in mid-traffic, then a start in the first cycle after it
    for (int f = 0; f < NUM_FRAMES; f++) begin
      for (int k = 0; k < 4; k++) program_q[f].push_back(make_program(2, 32'hff));
    end
    repeat (57) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int f = 0; f < NUM_FRAMES; f++) begin
      program_q[f].delete();
      phase[f] = FRAME_IDLE;
      in_flight[f] = 0;
    end
    node_expect_q.delete();
    final_expect_q.delete();
    for (int f = 0; f < NUM_FRAMES; f++) program_q[f].push_back(make_program(1, 32'hff));
    // the first cycle after the reset carries a start of frame 0
    @(negedge clk);
    release_start = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (u_dut.g_buffer[0].u_buffer.count_r == '0 && u_dut.g_buffer[1].u_buffer.count_r == '0 &&
        !u_dut.upd_valid_r && !u_dut.node_done_r && !u_dut.final_valid_r) begin
      passed++;
    end else begin
      fail("state survived the reset");
    end
    run_until_idle(20000);

    $display("tb_crc: %0d entries, update latency %0d, final latency %0d cycles", entries_pushed,
             node_latency, final_latency);
    $display(
        "tb_crc: %0d entry stalls, %0d update stalls, %0d back-to-back updates, %0d full leaves",
        entry_stalls, node_stalls, back_to_back, full_leaves);
    $display(
        "tb_crc: outcomes %0d detected, %0d threshold, %0d crc fail, %0d mem error, %0d all-failed updates",
        detected_seen, threshold_seen, crc_fail_seen, mem_error_seen, all_failed_seen);
    $display("tb_crc: %0d flips in queued entries, %0d in free slots, %0d error updates",
             queued_flips, free_flips, errors_seen);
    $display("tb_crc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_crc: %0d checks failed", failed);
    $finish;
  end

endmodule
