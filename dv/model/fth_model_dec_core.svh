// LIST DECODER
class fth_dec_model;

  localparam int STAGES = DEC_LOG_N_MAX + 1;
  localparam int LEAF_MAX = DEC_N_MAX / 2;  // rate-0 leaves have no size limit

  typedef struct {
    int llr[STAGES][DEC_N_MAX];
    bit beta_left[STAGES][DEC_N_MAX];  // partial sums of the last left child at each stage
    bit beta_right[STAGES][DEC_N_MAX];
    bit cbits[DCI_K_MAX];
    bit [DCI_CRC_LEN-1:0] syndrome;
    bit [MAX_RNTIS-1:0] mask;
    bit failed;
    int metric;
  } path_t;

  path_t path[LIST_SIZE];
  path_t next[LIST_SIZE];
  int live;

  // Split state of the current leaf, indexed by current path
  int anc[LIST_SIZE];  // node-start path
  int pm[LIST_SIZE];
  bit parity[LIST_SIZE];
  bit decision[LIST_SIZE][LEAF_MAX];

  // Leaf inputs, indexed by node-start path
  int mag[LIST_SIZE][LEAF_MAX];
  bit hard[LIST_SIZE][LEAF_MAX];
  int order[LIST_SIZE][LEAF_MAX];

  bit [RNTI_W-1:0] rnti_list[MAX_RNTIS];
  fth_dec_result result;
  bit early_stop = 1'b1;  // cleared by studies that need every final path

  // PROGRAM
  static function void compile(fth_code c, output bit [31:0] entries[$]);
    fth_dec_walk walk;
    walk = new(c);
    walk.run();
    entries = walk.entries;
  endfunction

  // Static counts of a code for reporting
  static function void code_counts(fth_code c, output int leaves, output int internal_nodes,
                                   output int split_steps, output int length);
    fth_dec_walk walk;
    walk = new(c);
    walk.run();
    leaves = walk.leaves;
    internal_nodes = walk.internal_nodes;
    split_steps = walk.split_steps;
    length = walk.entries.size();
  endfunction

  // SPLIT SELECTION
  // Ranks the 2 * live candidates by (metric, index) and keeps the best L.
  function void select(int metric0[LIST_SIZE], int metric1[LIST_SIZE], output int parent[LIST_SIZE],
                       output bit choice[LIST_SIZE], output int metric[LIST_SIZE]);
    int candidates;
    int keep;
    int rank[2*LIST_SIZE];
    int cand_metric[2*LIST_SIZE];
    int kept_children[LIST_SIZE];
    int pairs;

    candidates = 2 * live;
    keep = (candidates < LIST_SIZE) ? candidates : LIST_SIZE;
    for (int l = 0; l < live; l++) begin
      cand_metric[2*l]   = metric0[l];
      cand_metric[2*l+1] = metric1[l];
    end

    // Insertion sort keeps equal metrics in index order
    for (int i = 0; i < candidates; i++) begin
      int j;
      j = i;
      while (j > 0 && cand_metric[rank[j-1]] > cand_metric[i]) begin
        rank[j] = rank[j-1];
        j--;
      end
      rank[j] = i;
    end

    kept_children = '{default: 0};
    for (int r = 0; r < keep; r++) begin
      parent[r] = rank[r] >> 1;
      choice[r] = rank[r][0];
      metric[r] = cand_metric[rank[r]];
      kept_children[parent[r]]++;
    end
    pairs = 0;
    foreach (kept_children[l]) pairs += int'(kept_children[l] == 2);
    if (live == LIST_SIZE && pairs == LIST_SIZE / 2) result.pair_splits++;

    result.split_steps++;
    live = keep;
  endfunction

  // Moves the split state of the current paths to the survivors.
  function void regroup(int parent[LIST_SIZE], int metric[LIST_SIZE]);
    int old_anc[LIST_SIZE];
    bit old_parity[LIST_SIZE];
    bit old_decision[LIST_SIZE][LEAF_MAX];
    old_anc = anc;
    old_parity = parity;
    old_decision = decision;
    for (int r = 0; r < live; r++) begin
      anc[r] = old_anc[parent[r]];
      parity[r] = old_parity[parent[r]];
      decision[r] = old_decision[parent[r]];
      pm[r] = metric[r];
    end
  endfunction

  // LEAF
  function void run_leaf(fth_instr_t ins, bit [31:0] crc[$]);
    int size;
    int steps;
    int metric0[LIST_SIZE];
    int metric1[LIST_SIZE];
    int parent [LIST_SIZE];
    bit choice [LIST_SIZE];
    int metric [LIST_SIZE];

    size = 1 << ins.stage;
    result.leaves++;

    // Leaf LLRs of every live path
    for (int l = 0; l < live; l++) begin
      anc[l] = l;
      pm[l] = path[l].metric;
      parity[l] = 1'b0;
      for (int i = 0; i < size; i++) begin
        mag[l][i] = magnitude(path[l].llr[int'(ins.stage)][i]);
        hard[l][i] = path[l].llr[int'(ins.stage)][i] < 0;
        decision[l][i] = (ins.op == OP_R1 || ins.op == OP_SPC) ? hard[l][i] : 1'b0;
        parity[l] ^= hard[l][i];
      end

      // Ascending (|a|, i)
      for (int i = 0; i < size; i++) begin
        int j;
        j = i;
        while (j > 0 && mag[l][order[l][j-1]] > mag[l][i]) begin
          order[l][j] = order[l][j-1];
          j--;
        end
        order[l][j] = i;
      end
    end

    case (ins.op)
      OP_R0: begin
        for (int l = 0; l < live; l++) begin
          int penalty;
          penalty = 0;
          for (int i = 0; i < size; i++) if (hard[l][i]) penalty += mag[l][i];
          pm[l] = limit_metric(pm[l] + penalty);
        end
      end

      OP_REP: begin
        for (int l = 0; l < live; l++) begin
          int zeros_penalty;
          int ones_penalty;
          zeros_penalty = 0;
          ones_penalty  = 0;
          for (int i = 0; i < size; i++) begin
            if (hard[l][i]) zeros_penalty += mag[l][i];
            else ones_penalty += mag[l][i];
          end
          metric0[l] = limit_metric(pm[l] + zeros_penalty);
          metric1[l] = limit_metric(pm[l] + ones_penalty);
        end
        select(metric0, metric1, parent, choice, metric);
        regroup(parent, metric);
        for (int r = 0; r < live; r++) begin
          for (int i = 0; i < size; i++) decision[r][i] = choice[r];
        end
      end

      OP_R1: begin
        steps = (size < LIST_SIZE - 1) ? size : LIST_SIZE - 1;
        for (int t = 0; t < steps; t++) begin
          for (int l = 0; l < live; l++) begin
            metric0[l] = pm[l];
            metric1[l] = limit_metric(pm[l] + mag[anc[l]][order[anc[l]][t]]);
          end
          select(metric0, metric1, parent, choice, metric);
          regroup(parent, metric);
          for (int r = 0; r < live; r++) begin
            if (choice[r]) decision[r][order[anc[r]][t]] ^= 1'b1;
          end
        end
      end

      OP_SPC: begin
        steps = ((size < LIST_SIZE) ? size : LIST_SIZE) - 1;
        for (int l = 0; l < live; l++) begin
          if (parity[l]) pm[l] = limit_metric(pm[l] + mag[l][order[l][0]]);
        end
        for (int t = 1; t <= steps; t++) begin
          for (int l = 0; l < live; l++) begin
            int least;
            int current;
            least = mag[anc[l]][order[anc[l]][0]];
            current = mag[anc[l]][order[anc[l]][t]];
            metric0[l] = pm[l];
            metric1[l] = limit_metric(pm[l] + (parity[l] ? current - least : current + least));
          end
          select(metric0, metric1, parent, choice, metric);
          regroup(parent, metric);
          for (int r = 0; r < live; r++) begin
            if (choice[r]) begin
              decision[r][order[anc[r]][t]] ^= 1'b1;
              parity[r] ^= 1'b1;
            end
          end
        end
        for (int r = 0; r < live; r++) begin
          decision[r][order[anc[r]][0]] = hard[anc[r]][order[anc[r]][0]] ^ parity[r];
        end
      end

      default: $fatal(1, "fth_dec_model: %0s is not a leaf", ins.op.name());
    endcase

    finish_leaf(ins, crc);
  endfunction

  // Survivors take their node-start path's state, then the leaf's decisions.
  function void finish_leaf(fth_instr_t ins, bit [31:0] crc[$]);
    int size;
    int count;
    bit u[LEAF_MAX];

    size = 1 << ins.stage;
    for (int r = 0; r < live; r++) begin
      next[r] = path[anc[r]];
      next[r].metric = pm[r];

      // Partial sums, then u bits by the node's own transform
      for (int i = 0; i < size; i++) begin
        if (ins.is_right) next[r].beta_right[int'(ins.stage)][i] = decision[r][i];
        else next[r].beta_left[int'(ins.stage)][i] = decision[r][i];
        u[i] = decision[r][i];
      end
      for (int half = 1; half < size; half *= 2) begin
        for (int i = 0; i < size; i++) if ((i & half) == 0) u[i] ^= u[i+half];
      end

      // Information bits in ascending u order
      count = 0;
      for (int i = 0; i < size; i++) begin
        bit is_info;
        case (ins.op)
          OP_REP:  is_info = (i == size - 1);
          OP_R1:   is_info = 1'b1;
          OP_SPC:  is_info = (i != 0);
          default: is_info = 1'b0;
        endcase
        if (is_info) begin
          next[r].cbits[int'(ins.info_base)+count] = u[i];
          count++;
        end else if (u[i]) begin
          $fatal(1, "fth_dec_model: frozen u bit %0d of leaf %0d decided as 1", i, ins.leaf);
        end
      end
      if (count != crc.size()) begin
        $fatal(1, "fth_dec_model: leaf %0d has %0d information bits and %0d CRC entries", ins.leaf,
               count, crc.size());
      end

      check_crc(r, int'(ins.info_base), crc);
    end

    for (int r = 0; r < live; r++) path[r] = next[r];
  endfunction

  // Payload bits first, then the parity checks of the leaf.
  function void check_crc(int r, int info_base, bit [31:0] crc[$]);
    foreach (crc[i]) begin
      fth_crc_entry_t entry;
      entry = crc[i];
      if (entry.op == OP_CRC_PAY && next[r].cbits[info_base+i]) begin
        next[r].syndrome ^= entry.value[DCI_CRC_LEN-1:0];
      end
    end
    foreach (crc[i]) begin
      fth_crc_entry_t entry;
      int m;
      bit value;
      entry = crc[i];
      if (entry.op != OP_CRC_CHK) continue;
      m = int'(entry.value[4:0]);
      value = next[r].cbits[info_base+i];
      if (m < int'(DCI_CRC_LEN - DCI_MASK_LEN)) begin
        if (value != next[r].syndrome[m]) next[r].failed = 1'b1;
      end else begin
        for (int index = 0; index < MAX_RNTIS; index++) begin
          bit expected;
          expected = next[r].syndrome[m] ^ fth_code::rnti_bit(rnti_list[index], m);
          if (expected != value) next[r].mask[index] = 1'b0;
        end
        if (next[r].mask == '0) next[r].failed = 1'b1;
      end
    end
  endfunction

  // TREE OPERATIONS
  function void op_f(int stage);
    int half;
    half = 1 << (stage - 1);
    for (int l = 0; l < live; l++) begin
      for (int i = 0; i < half; i++) begin
        path[l].llr[stage-1][i] = f_op(path[l].llr[stage][i], path[l].llr[stage][i+half]);
      end
    end
  endfunction

  function void op_g(int stage);
    int half;
    half = 1 << (stage - 1);
    for (int l = 0; l < live; l++) begin
      for (int i = 0; i < half; i++) begin
        path[l].llr[stage-1][i] =
            g_op(path[l].llr[stage][i], path[l].llr[stage][i+half], path[l].beta_left[stage-1][i]);
      end
    end
  endfunction

  // Partial sums of a node at the given stage from its two children
  function void comb(int stage, bit is_right);
    int half;
    half = 1 << (stage - 1);
    for (int l = 0; l < live; l++) begin
      for (int i = 0; i < half; i++) begin
        bit left_bit;
        bit right_bit;
        left_bit  = path[l].beta_left[stage-1][i];
        right_bit = path[l].beta_right[stage-1][i];
        if (is_right) begin
          path[l].beta_right[stage][i] = left_bit ^ right_bit;
          path[l].beta_right[stage][i+half] = right_bit;
        end else begin
          path[l].beta_left[stage][i] = left_bit ^ right_bit;
          path[l].beta_left[stage][i+half] = right_bit;
        end
      end
    end
  endfunction

  // DECODE
  function fth_dec_result decode(fth_code c, int llr[], bit [15:0] rnti[8], bit [7:0] rnti_en,
                                 int threshold);
    bit [31:0] entries[$];
    int pc;
    int winner;

    result = new();
    rnti_list = rnti;
    if (llr.size() != c.n) $fatal(1, "fth_dec_model: %0d LLRs for N = %0d", llr.size(), c.n);
    compile(c, entries);
    if (entries[0][31:28] != OP_HEADER) $fatal(1, "fth_dec_model: program has no header");

    // Frame start
    live = 1;
    path[0].metric = 0;
    path[0].failed = 1'b0;
    path[0].mask = rnti_en;
    path[0].syndrome = entries[0][DCI_CRC_LEN-1:0];
    foreach (llr[i]) path[0].llr[c.n_log][i] = llr[i];

    // Program walk
    pc = 1;
    forever begin
      fth_instr_t ins;
      ins = entries[pc];
      pc++;
      case (ins.op)
        OP_F: begin
          result.internal_nodes++;
          op_f(int'(ins.stage));
        end
        OP_G: op_g(int'(ins.stage));
        OP_GC: begin
          comb(int'(ins.stage) - 1, 1'b0);
          op_g(int'(ins.stage));
        end
        OP_C: comb(int'(ins.stage), 1'b1);
        OP_R0, OP_REP, OP_R1, OP_SPC: begin
          bit [31:0] crc[$];
          bit all_failed;
          while (entries[pc][31:28] == OP_CRC_PAY || entries[pc][31:28] == OP_CRC_CHK) begin
            crc.push_back(entries[pc]);
            pc++;
          end
          run_leaf(ins, crc);

          // Early stop, except after the last leaf where the final choice decides
          all_failed = 1'b1;
          for (int l = 0; l < live; l++) all_failed &= path[l].failed;
          if (early_stop && all_failed && entries[pc][31:28] != OP_END) begin
            result.code = HYP_EARLY_STOP;
            result.stop_leaf = int'(ins.leaf);
            result.cbits = new[c.k];
            result.payload = new[c.a];
            return result;
          end
        end
        OP_END: break;
        default: $fatal(1, "fth_dec_model: unexpected entry %h at %0d", entries[pc-1], pc - 1);
      endcase
    end

    // Final choice
    winner = -1;
    for (int l = 0; l < live; l++) begin
      if (!path[l].failed && (winner < 0 || path[l].metric < path[winner].metric)) winner = l;
    end
    result.cbits   = new[c.k];
    result.payload = new[c.a];
    if (winner < 0) begin
      result.code = HYP_CRC_FAIL;
      return result;
    end

    result.code   = (path[winner].metric <= threshold) ? HYP_DETECTED : HYP_THRESHOLD;
    result.metric = path[winner].metric;
    for (int r = MAX_RNTIS - 1; r >= 0; r--) if (path[winner].mask[r]) result.rnti_idx = r;
    foreach (result.cbits[i]) result.cbits[i] = path[winner].cbits[i];
    deinterleave(c, result.cbits, result.payload);
    return result;
  endfunction

endclass
