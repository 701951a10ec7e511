// Unit testbench of fth_path against a behavioural model of the list rules.
module tb_path;
  import fth_pkg::*;

  localparam int L = LIST_SIZE;
  localparam int PEN_W = 16;
  localparam int MAG_W = LLR_W - 1;
  localparam int CYCLE_LIMIT = 400000;

  // STIMULUS ITEMS
  class leaf_c;
    bit      is_init;  // a frame start instead of a leaf
    fth_op_e op;
    int      stage;
    int      pen0                                                     [L];
    int      pen1                                                     [L];
    int      mag                                                      [L] [L];
    bit      parity                                                   [L];
    bit      early;  // may be presented while the frame is still busy

    function new();
      is_init = 1'b0;
      early   = 1'b0;
      op      = OP_R0;
      stage   = 0;
      foreach (pen0[l]) begin
        pen0[l]   = 0;
        pen1[l]   = 0;
        parity[l] = 1'b0;
        foreach (mag[l][t]) mag[l][t] = 0;
      end
    endfunction
  endclass

  class result_c;
    int      live;
    int      pm           [L];
    int      anc          [L];
    int      flips        [L];
    bit      parity       [L];
    int      splits;
    fth_op_e op;
    int      accept_cycle;
  endclass

  // REFERENCE MODEL
  // Written from the list rules: a candidate list is built, sorted by
  // (metric, index) and cut to L, once per split.
  class path_model;
    int pm[L];
    int live;
    int anc[L];
    int flips[L];
    bit par[L];
    int splits;

    function new();
      start();
    endfunction

    function void start();
      live = 1;
      foreach (pm[l]) pm[l] = 0;
    endfunction

    static function int clamp(int value);
      if (value < 0) return 0;
      if (value > PM_MAX) return PM_MAX;
      return value;
    endfunction

    function void split(leaf_c leaf, int t);
      int metric[2*L];
      int order[2*L];
      int count;
      int keep;
      int new_pm[L];
      int new_anc[L];
      int new_flips[L];
      bit new_par[L];
      count = 2 * live;
      for (int l = 0; l < live; l++) begin
        int a;
        a = anc[l];
        case (leaf.op)
          OP_REP: begin
            metric[2*l]   = clamp(pm[l] + leaf.pen0[l]);
            metric[2*l+1] = clamp(pm[l] + leaf.pen1[l]);
          end
          OP_R1: begin
            metric[2*l]   = pm[l];
            metric[2*l+1] = clamp(pm[l] + leaf.mag[a][t]);
          end
          default: begin
            metric[2*l] = pm[l];
            if (par[l]) metric[2*l+1] = clamp(pm[l] + leaf.mag[a][t] - leaf.mag[a][0]);
            else metric[2*l+1] = clamp(pm[l] + leaf.mag[a][t] + leaf.mag[a][0]);
          end
        endcase
      end
      for (int i = 0; i < count; i++) order[i] = i;
      for (int i = 1; i < count; i++) begin
        int j;
        int item;
        item = order[i];
        j = i - 1;
        while (j >= 0 && (metric[order[j]] > metric[item] ||
                          (metric[order[j]] == metric[item] && order[j] > item))) begin
          order[j+1] = order[j];
          j--;
        end
        order[j+1] = item;
      end
      keep = (count < L) ? count : L;
      for (int r = 0; r < keep; r++) begin
        int c;
        int p;
        c = order[r];
        p = c / 2;
        new_pm[r] = metric[c];
        new_anc[r] = anc[p];
        new_flips[r] = flips[p];
        new_par[r] = par[p];
        if (c % 2 == 1) begin
          new_flips[r] = new_flips[r] | (1 << t);
          if (leaf.op == OP_SPC) new_par[r] = !new_par[r];
        end
      end
      for (int r = 0; r < keep; r++) begin
        pm[r] = new_pm[r];
        anc[r] = new_anc[r];
        flips[r] = new_flips[r];
        par[r] = new_par[r];
      end
      live = keep;
      splits++;
    endfunction

    function result_c apply(leaf_c leaf);
      result_c res;
      int size;
      size   = 1 << leaf.stage;
      splits = 0;
      for (int l = 0; l < L; l++) begin
        anc[l]   = l;
        flips[l] = 0;
        par[l]   = 1'b0;
      end
      case (leaf.op)
        OP_R0: begin
          for (int l = 0; l < live; l++) pm[l] = clamp(pm[l] + leaf.pen0[l]);
        end
        OP_REP: split(leaf, 0);
        OP_R1: begin
          int steps;
          steps = (size < L - 1) ? size : L - 1;
          for (int t = 0; t < steps; t++) split(leaf, t);
        end
        default: begin
          int steps;
          steps = (size < L) ? size : L;
          for (int l = 0; l < live; l++) begin
            par[l] = leaf.parity[l];
            if (par[l]) pm[l] = clamp(pm[l] + leaf.mag[l][0]);
          end
          for (int t = 1; t < steps; t++) split(leaf, t);
        end
      endcase
      res = new();
      res.live = live;
      res.splits = splits;
      res.op = leaf.op;
      for (int l = 0; l < L; l++) begin
        res.pm[l] = pm[l];
        res.anc[l] = anc[l];
        res.flips[l] = flips[l];
        res.parity[l] = par[l];
      end
      return res;
    endfunction
  endclass

  // DUT
  logic                                               clk;
  logic                                               rst_n;
  logic                                               init_valid;
  logic    [   FRAME_W-1:0]                           init_frame;
  logic                                               node_valid;
  logic                                               node_ready;
  logic    [   FRAME_W-1:0]                           node_frame;
  logic    [   FRAME_W-1:0]                           older;  // any frame, redrawn every cycle
  fth_op_e                                            node_op;
  logic    [   LOG_N_W-1:0]                           node_stage;
  logic    [ LIST_SIZE-1:0][    PEN_W-1:0]            node_pen0;
  logic    [ LIST_SIZE-1:0][    PEN_W-1:0]            node_pen1;
  logic    [ LIST_SIZE-1:0][LIST_SIZE-1:0][MAG_W-1:0] node_mag;
  logic    [ LIST_SIZE-1:0]                           node_parity;
  logic                                               done_valid;
  logic    [   FRAME_W-1:0]                           done_frame;
  logic    [ LIST_SIZE-1:0]                           done_live;
  logic    [ LIST_SIZE-1:0][   PATH_W-1:0]            done_anc;
  logic    [ LIST_SIZE-1:0][LIST_SIZE-1:0]            done_flips;
  logic    [ LIST_SIZE-1:0]                           done_parity;
  logic    [ LIST_SIZE-1:0][     PM_W-1:0]            done_pm;
  logic    [NUM_FRAMES-1:0][LIST_SIZE-1:0][ PM_W-1:0] pm;
  logic    [NUM_FRAMES-1:0][LIST_SIZE-1:0]            live;

  fth_path u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_older      (older),
      .i_init_valid (init_valid),
      .i_init_frame (init_frame),
      .i_node_valid (node_valid),
      .o_node_ready (node_ready),
      .i_node_frame (node_frame),
      .i_node_op    (node_op),
      .i_node_stage (node_stage),
      .i_node_pen0  (node_pen0),
      .i_node_pen1  (node_pen1),
      .i_node_mag   (node_mag),
      .i_node_parity(node_parity),
      .o_done_valid (done_valid),
      .o_done_frame (done_frame),
      .o_done_live  (done_live),
      .o_done_anc   (done_anc),
      .o_done_flips (done_flips),
      .o_done_parity(done_parity),
      .o_done_pm    (done_pm),
      .o_pm         (pm),
      .o_live       (live)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SCOREBOARD STATE
  path_model model            [NUM_FRAMES];
  leaf_c     frame_q          [NUM_FRAMES] [$];
  result_c   expected         [NUM_FRAMES];
  bit        outstanding      [NUM_FRAMES];
  leaf_c     presented;
  int        cycle;
  int        passed;
  int        failed;
  int        idle_percent;
  bit        check_latency;
  bit        expect_silence;
  int        last_done_cycle;
  int        latency_max;
  int        latency_by_splits[       L+1];

  task automatic fail(input string what);
    failed++;
    $display("tb_path: FAIL at cycle %0d: %s", cycle, what);
  endtask

  function automatic bit queues_empty();
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (frame_q[f].size() != 0 || outstanding[f]) return 1'b0;
    end
`ifdef FTH_PROOF_SIZE
    if (!codes_idle()) return 1'b0;
`endif
    return presented == null;
  endfunction

  // CHECK ONE DONE
  task automatic check_done(input int f);
    result_c exp;
    bit ok;
    int latency;
    exp = expected[f];
    ok  = 1'b1;
    if (done_live != LIST_SIZE'((1 << exp.live) - 1)) ok = 1'b0;
    if (live[f] != done_live) ok = 1'b0;
    for (int l = 0; l < exp.live; l++) begin
      if (done_pm[l] != PM_W'(exp.pm[l])) ok = 1'b0;
      if (pm[f][l] != PM_W'(exp.pm[l])) ok = 1'b0;
      if (done_anc[l] != PATH_W'(exp.anc[l])) ok = 1'b0;
      if (done_flips[l] != LIST_SIZE'(exp.flips[l])) ok = 1'b0;
      if (exp.op == OP_SPC && done_parity[l] != exp.parity[l]) ok = 1'b0;
    end
    latency = cycle - exp.accept_cycle;
    if (latency > latency_max) latency_max = latency;
    latency_by_splits[exp.splits] = latency;
    if (check_latency && latency != 1 + 2 * exp.splits) begin
      ok = 1'b0;
      $display("tb_path: latency %0d for %0d splits", latency, exp.splits);
    end
    if (ok) begin
      passed++;
    end else begin
      fail($sformatf("frame %0d op %s: live %b/%0d", f, exp.op.name(), done_live, exp.live));
      for (int l = 0; l < L; l++) begin
        $display("  path %0d: pm %0d/%0d anc %0d/%0d flips %b/%b parity %0d/%0d", l, done_pm[l],
                 exp.pm[l], done_anc[l], exp.anc[l], done_flips[l], LIST_SIZE'(exp.flips[l]),
                 done_parity[l], exp.parity[l]);
      end
    end
    outstanding[f]  = 1'b0;
    last_done_cycle = cycle;
`ifdef FTH_PROOF_SIZE
    code_done(f, exp);
`endif
  endtask

  // DRIVER AND MONITOR
  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) $fatal(1, "tb_path: cycle limit");
    if (!rst_n) begin
      if (node_ready) fail("request port ready in reset");
      init_valid <= 1'b0;
      node_valid <= 1'b0;
      presented = null;
    end else begin
      older <= FRAME_W'($urandom_range(1));
      // done first, so a request taken in the done cycle sees the frame free
      if (done_valid) begin
        if (!outstanding[done_frame] || expect_silence) begin
          fail($sformatf("unexpected done on frame %0d", done_frame));
        end else begin
          check_done(int'(done_frame));
        end
      end

      if (node_valid && node_ready) begin
        int f;
        f = int'(node_frame);
        if (outstanding[f]) fail("request taken while the frame was busy");
        expected[f] = model[f].apply(presented);
        expected[f].accept_cycle = cycle;
        outstanding[f] = 1'b1;
        presented = null;
        node_valid <= 1'b0;
      end
      init_valid <= 1'b0;

      if (presented == null && $urandom_range(99) >= idle_percent) begin
        int order[NUM_FRAMES];
        order[0] = $urandom_range(1);
        order[1] = 1 - order[0];
        foreach (order[k]) begin
          int f;
          leaf_c item;
          f = order[k];
`ifdef FTH_PROOF_SIZE
          if (frame_q[f].size() == 0 && !outstanding[f]) code_refill(f);
`endif
          if (frame_q[f].size() == 0) continue;
          item = frame_q[f][0];
          if (item.is_init) begin
            if (outstanding[f] && !item.early) continue;
            void'(frame_q[f].pop_front());
            init_valid <= 1'b1;
            init_frame <= FRAME_W'(f);
            model[f].start();
            outstanding[f] = 1'b0;
            break;
          end
          if (outstanding[f] && !item.early) continue;
          void'(frame_q[f].pop_front());
          presented = item;
          node_valid <= 1'b1;
          node_frame <= FRAME_W'(f);
          node_op <= item.op;
          node_stage <= LOG_N_W'(item.stage);
          node_parity <= '0;
          for (int l = 0; l < L; l++) begin
            node_pen0[l]   <= PEN_W'(item.pen0[l]);
            node_pen1[l]   <= PEN_W'(item.pen1[l]);
            node_parity[l] <= item.parity[l];
            for (int t = 0; t < L; t++) node_mag[l][t] <= MAG_W'(item.mag[l][t]);
          end
          break;
        end
      end
    end
  end

  // LEAF GENERATORS
  function automatic leaf_c make_init();
    leaf_c item;
    item = new();
    item.is_init = 1'b1;
    return item;
  endfunction

  function automatic int random_mag();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(7);
      1: return $urandom_range(31);
      default: return $urandom_range(127);
    endcase
  endfunction

  function automatic int random_pen();
    case ($urandom_range(
        9
    ))
      0: return $urandom_range(65535);
      1: return 0;
      2: return $urandom_range(4064, 3900);
      default: return $urandom_range(600);
    endcase
  endfunction

  // Leaf stages stop at the root stage of the largest code.
  function automatic int stage_cap(input int stage);
    return (stage < DEC_LOG_N_MAX) ? stage : DEC_LOG_N_MAX;
  endfunction

  // Rows of magnitudes come sorted, as the least-reliable search sends them.
  function automatic leaf_c make_leaf(input fth_op_e op, input int stage);
    leaf_c item;
    item = new();
    item.op = op;
    item.stage = stage_cap(stage);
    for (int l = 0; l < L; l++) begin
      int row[L];
      item.pen0[l]   = random_pen();
      item.pen1[l]   = random_pen();
      item.parity[l] = 1'($urandom_range(1));
      foreach (row[t]) row[t] = random_mag();
      row.sort();
      foreach (row[t]) item.mag[l][t] = row[t];
    end
    return item;
  endfunction

  function automatic leaf_c random_leaf();
    case ($urandom_range(
        3
    ))
      0: return make_leaf(OP_R0, $urandom_range(9));
      1: return make_leaf(OP_REP, $urandom_range(5, 1));
      2: return make_leaf(OP_R1, $urandom_range(5));
      default: return make_leaf(OP_SPC, $urandom_range(5, 2));
    endcase
  endfunction

  function automatic leaf_c flat_leaf(input fth_op_e op, input int stage, input int pen,
                                      input int mag);
    leaf_c item;
    item = new();
    item.op = op;
    item.stage = stage_cap(stage);
    for (int l = 0; l < L; l++) begin
      item.pen0[l] = pen;
      item.pen1[l] = pen;
      for (int t = 0; t < L; t++) item.mag[l][t] = mag;
    end
    return item;
  endfunction

`ifdef FTH_PROOF_SIZE
  // CODES OF N = 16
  // A code of N = 16 is decoded leaf by leaf. Each leaf's statistics come
  // from the survivors' own LLRs and decisions, which are updated from the
  // reference result, so the run never reads the unit's outputs.
  localparam int N = DEC_N_MAX;
  localparam int LOG_N = DEC_LOG_N_MAX;

  function automatic int sat_llr(input int value);
    if (value > LLR_MAX) return LLR_MAX;
    if (value < -LLR_MAX) return -LLR_MAX;
    return value;
  endfunction

  function automatic int abs_int(input int value);
    return (value < 0) ? -value : value;
  endfunction

  class code_run;
    int      k;
    bit      noisy;
    bit      frozen       [N];
    bit      u_sent       [N];
    int      channel      [N];
    fth_op_e node_op      [$];
    int      node_stage   [$];
    int      node_base    [$];
    int      next_node;
    bit      leaf_pending;
    bit      finished;
    bit      decoded;
    int      live;
    bit      u            [L] [N];
    bit      hard         [L] [N];
    int      order        [L] [N];  // q_t of each node-start path
    int      splits;
    int      best_metric;

    // Frozen set from the polar sequence, then the leaves by the node rules.
    function new(input int k_info, input bit with_noise, input int mag_max);
      int seen;
      int stack_stage[$];
      int stack_base [$];
      k = k_info;
      noisy = with_noise;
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

      stack_stage.push_back(LOG_N);
      stack_base.push_back(0);
      while (stack_stage.size() != 0) begin
        int stage;
        int base;
        int size;
        int info;
        fth_op_e op;
        bit leaf;
        stage = stack_stage.pop_back();
        base  = stack_base.pop_back();
        size  = 1 << stage;
        info  = 0;
        for (int i = 0; i < size; i++) info += !frozen[base+i];
        leaf = 1'b1;
        if (info == 0) op = OP_R0;
        else if (size == 1) op = OP_R1;
        else if (info == 1 && !frozen[base+size-1] && size <= REP_MAX) op = OP_REP;
        else if (info == size && size <= R1_MAX) op = OP_R1;
        else if (info == size - 1 && frozen[base] && size <= SPC_MAX) op = OP_SPC;
        else leaf = 1'b0;
        if (stage == LOG_N) leaf = 1'b0;  // the compiler always splits the root
        if (leaf) begin
          node_op.push_back(op);
          node_stage.push_back(stage);
          node_base.push_back(base);
        end else begin
          stack_stage.push_back(stage - 1);
          stack_base.push_back(base + size / 2);
          stack_stage.push_back(stage - 1);
          stack_base.push_back(base);
        end
      end

      // noiseless LLRs agree with the code word, noisy ones flip a few weak signs
      foreach (u_sent[i]) u_sent[i] = frozen[i] ? 1'b0 : 1'($urandom_range(1));
      begin
        bit word[N];
        word = u_sent;
        transform(word, N);
        foreach (channel[i]) begin
          int magnitude;
          magnitude  = $urandom_range(mag_max, 1);
          channel[i] = word[i] ? -magnitude : magnitude;
          if (noisy && magnitude < mag_max / 2 && $urandom_range(99) < 25) begin
            channel[i] = -channel[i];
          end
        end
      end

      next_node = 0;
      leaf_pending = 1'b0;
      finished = 1'b0;
      decoded = 1'b0;
      live = 1;
      splits = 0;
      foreach (u[l, i]) u[l][i] = 1'b0;
    endfunction

    // In-place polar transform, its own inverse.
    static function void transform(ref bit bits[N], input int size);
      for (int half = 1; half < size; half *= 2) begin
        for (int i = 0; i < size; i++) begin
          if ((i & half) == 0) bits[i] = bits[i] ^ bits[i+half];
        end
      end
    endfunction

    // LLRs of the node at (stage, base) along path l, by F and G from the root.
    function void node_llrs(input int l, input int stage, input int base, output int a[N]);
      a = channel;
      for (int s = LOG_N; s > stage; s--) begin
        int half;
        int parent;
        int child  [N];
        half   = 1 << (s - 1);
        parent = base & ~((1 << s) - 1);
        if ((base & half) == 0) begin
          for (int i = 0; i < half; i++) begin
            int least;
            least = (abs_int(a[i]) < abs_int(a[i+half])) ? abs_int(a[i]) : abs_int(a[i+half]);
            child[i] = ((a[i] < 0) != (a[i+half] < 0)) ? -least : least;
          end
        end else begin
          bit beta[N];
          foreach (beta[i]) beta[i] = 1'b0;
          for (int i = 0; i < half; i++) beta[i] = u[l][parent+i];
          transform(beta, half);
          for (int i = 0; i < half; i++) begin
            child[i] = sat_llr(beta[i] ? a[i+half] - a[i] : a[i+half] + a[i]);
          end
        end
        for (int i = 0; i < N; i++) a[i] = (i < half) ? child[i] : 0;
      end
    endfunction

    function leaf_c next_leaf();
      leaf_c item;
      int size;
      item = new();
      item.op = node_op[next_node];
      item.stage = node_stage[next_node];
      size = 1 << item.stage;
      for (int l = 0; l < live; l++) begin
        int a[N];
        int magnitude[N];
        bit parity;
        node_llrs(l, item.stage, node_base[next_node], a);
        parity = 1'b0;
        for (int i = 0; i < size; i++) begin
          magnitude[i] = abs_int(a[i]);
          hard[l][i] = a[i] < 0;
          parity = parity ^ hard[l][i];
          if (a[i] < 0) item.pen0[l] += magnitude[i];
          else item.pen1[l] += magnitude[i];
          order[l][i] = i;
        end
        // order by (|a|, i)
        for (int i = 1; i < size; i++) begin
          int j;
          int pos;
          pos = order[l][i];
          j   = i - 1;
          while (j >= 0 && magnitude[order[l][j]] > magnitude[pos]) begin
            order[l][j+1] = order[l][j];
            j--;
          end
          order[l][j+1] = pos;
        end
        for (int t = 0; t < L; t++) item.mag[l][t] = (t < size) ? magnitude[order[l][t]] : 0;
        item.parity[l] = parity;
      end
      leaf_pending = 1'b1;
      return item;
    endfunction

    // Survivors take their node-start path's decisions and then their own.
    function void apply(input result_c res);
      bit next_u[L][N];
      int size;
      int base;
      size = 1 << node_stage[next_node];
      base = node_base[next_node];
      for (int r = 0; r < res.live; r++) begin
        int p;
        bit beta[N];
        p = res.anc[r];
        next_u[r] = u[p];
        foreach (beta[i]) beta[i] = 1'b0;
        for (int i = 0; i < size; i++) begin
          case (res.op)
            OP_R0:   beta[i] = 1'b0;
            OP_REP:  beta[i] = res.flips[r][0];
            default: beta[i] = hard[p][i];
          endcase
        end
        if (res.op == OP_R1 || res.op == OP_SPC) begin
          for (int t = 0; t < L && t < size; t++) begin
            if (res.flips[r][t]) beta[order[p][t]] = !beta[order[p][t]];
          end
        end
        if (res.op == OP_SPC) beta[order[p][0]] = hard[p][order[p][0]] ^ res.parity[r];
        transform(beta, size);
        for (int i = 0; i < size; i++) next_u[r][base+i] = beta[i];
      end
      for (int r = 0; r < res.live; r++) u[r] = next_u[r];
      live = res.live;
      splits += res.splits;
      leaf_pending = 1'b0;
      next_node++;
      if (next_node == node_op.size()) begin
        int best;
        best = 0;
        for (int r = 1; r < live; r++) if (res.pm[r] < res.pm[best]) best = r;
        best_metric = res.pm[best];
        decoded = 1'b1;
        for (int i = 0; i < N; i++) if (!frozen[i] && u[best][i] != u_sent[i]) decoded = 1'b0;
        finished = 1'b1;
      end
    endfunction
  endclass

  code_run code_q        [NUM_FRAMES] [$];
  code_run code_active   [NUM_FRAMES];
  int      codes_run;
  int      codes_decoded;
  int      code_leaves;
  int      code_splits;
  int      code_dones;

  function automatic bit codes_idle();
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (code_q[f].size() != 0) return 1'b0;
      if (code_active[f] != null && !code_active[f].finished) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic code_refill(input int f);
    code_run run;
    run = code_active[f];
    if (run == null) begin
      if (code_q[f].size() == 0) return;
      code_active[f] = code_q[f].pop_front();
      push(f, make_init());
    end else if (!run.leaf_pending) begin
      push(f, run.next_leaf());
    end
  endtask

  // A finished code is scored and leaves the frame free for the next one.
  task automatic code_done(input int f, input result_c res);
    code_run run;
    int leaves;
    int splits;
    run = code_active[f];
    if (run == null || !run.leaf_pending) return;
    run.apply(res);
    code_dones++;
    if (!run.finished) return;
    code_counts(run, leaves, splits);
    code_leaves += leaves;
    code_splits += splits;
    if (splits != run.splits)
      fail($sformatf("code K = %0d: %0d splits, %0d by the rules", run.k, run.splits, splits));
    codes_run++;
    if (run.decoded) codes_decoded++;
    if (!run.noisy && !(run.decoded && run.best_metric == 0)) begin
      fail($sformatf("noiseless code K = %0d decoded wrong, metric %0d", run.k, run.best_metric));
    end
    code_active[f] = null;
  endtask

  // Reference counts of a code: leaves and splits.
  function automatic void code_counts(input code_run run, output int leaves, output int splits);
    leaves = run.node_op.size();
    splits = 0;
    foreach (run.node_op[n]) begin
      int size;
      size = 1 << run.node_stage[n];
      case (run.node_op[n])
        OP_REP:  splits += 1;
        OP_R1:   splits += (size < L - 1) ? size : L - 1;
        OP_SPC:  splits += ((size < L) ? size : L) - 1;
        default: ;
      endcase
    end
  endfunction
`endif

  task automatic run_until_empty(input int limit);
    int start;
    start = cycle;
    while (!queues_empty()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("phase did not drain");
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic push(input int f, input leaf_c item);
    frame_q[f].push_back(item);
  endtask

  // PATH_W REP splits with zero penalties fill the list at metric zero.
  task automatic push_fill(input int f);
    repeat (PATH_W) push(f, flat_leaf(OP_REP, 1, 0, 0));
  endtask

  // The first cycle after the reset carries a start of frame 0.
  task automatic do_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int f = 0; f < NUM_FRAMES; f++) begin
      frame_q[f].delete();
      outstanding[f] = 1'b0;
      model[f].start();
    end
    @(negedge clk);
    rst_n = 1'b1;
    init_valid = 1'b1;
    init_frame = '0;
  endtask

  // PHASES
  initial begin
    int seed;
    int start;
    int single_cycles;
    int dual_cycles;
    leaf_c item;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_path: seed %0d", seed);
    for (int f = 0; f < NUM_FRAMES; f++) model[f] = new();
    passed = 0;
`ifdef FTH_PROOF_SIZE
    codes_run = 0;
    codes_decoded = 0;
    code_leaves = 0;
    code_splits = 0;
    code_dones = 0;
`endif
    failed = 0;
    cycle = 0;
    idle_percent = 0;
    check_latency = 1'b0;
    expect_silence = 1'b0;
    latency_max = 0;
    presented = null;
    init_valid = 1'b0;
    node_valid = 1'b0;
    init_frame = '0;
    node_frame = '0;
    older = '0;
    node_op = OP_R0;
    node_stage = '0;
    node_pen0 = '0;
    node_pen1 = '0;
    node_mag = '0;
    node_parity = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // latency of every leaf shape on one frame
    check_latency = 1'b1;
    idle_percent  = 0;
    push(0, make_init());
    push(0, make_leaf(OP_R0, 4));
    push(0, make_leaf(OP_REP, 1));
    push(0, make_leaf(OP_REP, 5));
    for (int s = 0; s <= 5; s++) push(0, make_leaf(OP_R1, s));
    for (int s = 2; s <= 5; s++) push(0, make_leaf(OP_SPC, s));
    run_until_empty(2000);
    $display("tb_path: leaf latency R0 %0d, 1 split %0d, %0d splits %0d cycles",
             latency_by_splits[0], latency_by_splits[1], L - 1, latency_by_splits[L-1]);
    check_latency = 1'b0;

    // equal metrics among all 2L candidates
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push_fill(f);
      push(f, flat_leaf(OP_R1, 5, 0, 0));
      push(f, flat_leaf(OP_REP, 3, 17, 0));
      push(f, flat_leaf(OP_SPC, 4, 0, 0));
      item = flat_leaf(OP_SPC, 5, 0, 9);
      foreach (item.parity[l]) item.parity[l] = 1'($urandom_range(1));
      push(f, item);
      push(f, flat_leaf(OP_R1, 2, 0, 0));
      push(f, flat_leaf(OP_R0, 6, 5, 0));
      push(f, flat_leaf(OP_R1, 5, 0, 3));
    end
    run_until_empty(2000);

    // saturation at 4095
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push(f, flat_leaf(OP_R0, 9, 65535, 0));
      push(f, flat_leaf(OP_REP, 2, 5000, 0));
      push_fill(f);
      push(f, flat_leaf(OP_R1, 5, 0, 127));
      item = flat_leaf(OP_SPC, 5, 0, 127);
      foreach (item.parity[l]) item.parity[l] = 1'b1;
      push(f, item);
      push(f, make_init());
      push(f, flat_leaf(OP_R0, 3, 4090, 0));
      push_fill(f);
      item = make_leaf(OP_R1, 5);
      push(f, item);
      item = make_leaf(OP_SPC, 5);
      push(f, item);
      push(f, make_leaf(OP_REP, 4));
    end
    run_until_empty(2000);

    // SPC subtraction near zero
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push_fill(f);
      for (int k = 0; k < 6; k++) begin
        item = new();
        item.op = OP_SPC;
        item.stage = stage_cap(2 + (k % 4));
        for (int l = 0; l < L; l++) begin
          item.parity[l] = (k < 3) ? 1'b1 : 1'($urandom_range(1));
          item.mag[l][0] = $urandom_range(3);
          for (int t = 1; t < L; t++) item.mag[l][t] = item.mag[l][t-1] + $urandom_range(1);
        end
        push(f, item);
      end
      push(f, flat_leaf(OP_SPC, 3, 0, 0));
    end
    run_until_empty(2000);

    // all-pairs splits where half the paths die
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push_fill(f);
      item = flat_leaf(OP_REP, 2, 0, 0);
      for (int l = L / 2; l < L; l++) begin
        item.pen0[l] = 1000;
        item.pen1[l] = 1000;
      end
      push(f, item);
      item = flat_leaf(OP_R1, 5, 0, 0);
      for (int l = L / 2; l < L; l++) begin
        for (int t = 0; t < L; t++) item.mag[l][t] = 100;
      end
      push(f, item);
      item = make_leaf(OP_REP, 1);
      for (int l = 0; l < L; l++) begin
        item.pen0[l] = (l % 2 == 0) ? 0 : 300;
        item.pen1[l] = (l % 2 == 0) ? 0 : 300;
      end
      push(f, item);
      push(f, make_leaf(OP_R1, 4));
    end
    run_until_empty(2000);

`ifdef FTH_PROOF_SIZE
    // codes of N = 16 on one frame, every leaf latency checked
    check_latency = 1'b1;
    for (int k = DCI_A_MIN + DCI_CRC_LEN; k <= DCI_K_MAX; k++) begin
      code_run run;
      run = new(k, 1'b0, 31);
      code_q[0].push_back(run);
    end
    run_until_empty(20000);
    check_latency = 1'b0;

    // codes on both frames with gaps, noisy and saturating ones among them
    idle_percent  = 20;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      for (int n = 0; n < 30; n++) begin
        code_run run;
        run = new($urandom_range(DCI_K_MAX, 2), 1'(n % 2), (n % 3 == 0) ? LLR_MAX : 31);
        code_q[f].push_back(run);
      end
    end
    run_until_empty(40000);
    idle_percent = 0;
    $display("tb_path: %0d codes of N = %0d, %0d decoded right, %0d leaves, %0d splits", codes_run,
             N, codes_decoded, code_leaves, code_splits);
    if (code_dones == code_leaves && codes_run == 10 + 60) passed++;
    else fail($sformatf("%0d code leaves done of %0d", code_dones, code_leaves));
`endif

    // random leaves on both frames, with gaps and early requests
    for (int round = 0; round < 6; round++) begin
      idle_percent = (round % 3) * 20;
      for (int f = 0; f < NUM_FRAMES; f++) begin
        push(f, make_init());
        for (int k = 0; k < 150; k++) begin
          item = random_leaf();
          item.early = 1'($urandom_range(1));
          push(f, item);
          if ($urandom_range(40) == 0) push(f, make_init());
        end
      end
      run_until_empty(40000);
    end
    idle_percent = 0;

    // interleaving: one frame alone against two frames of (L - 1)-split leaves
    push(0, make_init());
    push_fill(0);
    run_until_empty(1000);
    start = cycle;
    for (int k = 0; k < 40; k++) begin
      push(0, make_leaf(OP_R1, 5));
    end
    run_until_empty(4000);
    single_cycles = cycle - start - 4;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push_fill(f);
    end
    run_until_empty(1000);
    start = cycle;
    for (int k = 0; k < 40; k++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        push(f, make_leaf(OP_R1, 5));
      end
    end
    run_until_empty(8000);
    dual_cycles = cycle - start - 4;
    $display("tb_path: 40 leaves of %0d splits take %0d cycles on one frame, %0d on two", L - 1,
             single_cycles, dual_cycles);
    if (dual_cycles * 100 <= single_cycles * 110) passed++;
    else fail("second frame does not fill the split loop");

    // a frame start in mid-leaf drops the leaf without a done
    push(0, make_init());
    push_fill(0);
    run_until_empty(1000);
    push(0, make_leaf(OP_R1, 5));
    // At L = 4 the leaf ends after 7 cycles and the start can wait behind two
    // items of frame 1, so it is queued sooner there.
    while (!outstanding[0]) @(posedge clk);
    repeat ((L > 4) ? 3 : 1) @(posedge clk);
    item = make_init();
    item.early = 1'b1;
    push(0, item);
    push(0, make_leaf(OP_SPC, 5));
    push(1, make_init());
    push(1, make_leaf(OP_REP, 1));
    run_until_empty(1000);

    // reset in mid-traffic, then a start in the first cycle after it
    for (int f = 0; f < NUM_FRAMES; f++) begin
      push(f, make_init());
      push_fill(f);
      for (int k = 0; k < 10; k++) push(f, make_leaf(OP_R1, 5));
    end
    repeat (37) @(posedge clk);
    do_reset(3);
    push(0, make_leaf(OP_REP, 3));
    push(1, make_init());
    push(1, make_leaf(OP_SPC, 4));
    for (int k = 0; k < 20; k++) begin
      push(0, random_leaf());
      push(1, random_leaf());
    end
    @(posedge clk);
    if (!u_dut.busy_r[0] && !u_dut.busy_r[1] && u_dut.live_r == '0) passed++;
    else fail("state survived the reset");
    run_until_empty(4000);

    $display("tb_path: longest leaf %0d cycles", latency_max);
    $display("tb_path: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_path: %0d checks failed", failed);
    $finish;
  end

endmodule
