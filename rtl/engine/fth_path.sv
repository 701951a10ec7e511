// Path metrics, live masks and the leaf split loop of both frames of an engine.
module fth_path
  import fth_pkg::*;
#(
    localparam int unsigned PEN_W = 16,
    localparam int unsigned MAG_W = LLR_W - 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [FRAME_W-1:0] i_older,

    input logic               i_init_valid,
    input logic [FRAME_W-1:0] i_init_frame,

    input  logic                                              i_node_valid,
    output logic                                              o_node_ready,
    input  logic    [  FRAME_W-1:0]                           i_node_frame,
    input  fth_op_e                                           i_node_op,
    input  logic    [  LOG_N_W-1:0]                           i_node_stage,
    input  logic    [LIST_SIZE-1:0][    PEN_W-1:0]            i_node_pen0,
    input  logic    [LIST_SIZE-1:0][    PEN_W-1:0]            i_node_pen1,
    input  logic    [LIST_SIZE-1:0][LIST_SIZE-1:0][MAG_W-1:0] i_node_mag,
    input  logic    [LIST_SIZE-1:0]                           i_node_parity,

    output logic                                           o_done_valid,
    output logic [   FRAME_W-1:0]                          o_done_frame,
    output logic [ LIST_SIZE-1:0]                          o_done_live,
    output logic [ LIST_SIZE-1:0][   PATH_W-1:0]           o_done_anc,
    output logic [ LIST_SIZE-1:0][LIST_SIZE-1:0]           o_done_flips,
    output logic [ LIST_SIZE-1:0]                          o_done_parity,
    output logic [ LIST_SIZE-1:0][     PM_W-1:0]           o_done_pm,
    output logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][PM_W-1:0] o_pm,
    output logic [NUM_FRAMES-1:0][LIST_SIZE-1:0]           o_live
);

  localparam int unsigned NUM_CANDS = 2 * LIST_SIZE;
  localparam int unsigned NUM_PAIRS = NUM_CANDS * (NUM_CANDS - 1) / 2;
  localparam int unsigned RANK_W = $clog2(NUM_CANDS);
  localparam int unsigned STEP_W = $clog2(LIST_SIZE);
  localparam int unsigned COUNT_W = $clog2(LIST_SIZE + 1);
  localparam int unsigned SUM_W = PM_W + 2;

  typedef logic [LIST_SIZE-1:0][PM_W-1:0] pm_list_t;
  typedef logic [LIST_SIZE-1:0][PATH_W-1:0] anc_list_t;
  typedef logic [LIST_SIZE-1:0][LIST_SIZE-1:0] flip_list_t;
  typedef logic [LIST_SIZE-1:0][LIST_SIZE-1:0][MAG_W-1:0] mag_table_t;

  if (NUM_FRAMES != 2) begin : g_frame_check
    $error("fth_path: the issue arbiter is written for two frames");
  end

  // SATURATION
  function automatic logic [PM_W-1:0] clamp_pm(input logic signed [SUM_W-1:0] value);
    if (value < 0) return '0;
    if (value > $signed(SUM_W'(PM_MAX))) return PM_W'(PM_MAX);
    return value[PM_W-1:0];
  endfunction

  function automatic logic [PM_W-1:0] clamp_pen(input logic [PEN_W-1:0] value);
    return (value > PEN_W'(PM_MAX)) ? PM_W'(PM_MAX) : value[PM_W-1:0];
  endfunction

  // Splits of a leaf, from the list rules with min(L, M) taken on the stage.
  function automatic logic [COUNT_W-1:0] split_count(input fth_op_e op,
                                                     input logic [LOG_N_W-1:0] stage);
    logic [COUNT_W-1:0] size_cap;
    size_cap = (stage >= LOG_N_W'(PATH_W)) ? COUNT_W'(LIST_SIZE) : COUNT_W'(1) << stage;
    unique case (op)
      OP_REP:  return COUNT_W'(1);
      OP_R1:   return (size_cap == COUNT_W'(LIST_SIZE)) ? COUNT_W'(LIST_SIZE - 1) : size_cap;
      OP_SPC:  return size_cap - COUNT_W'(1);
      default: return '0;
    endcase
  endfunction

  // FRAME STATE
  logic [NUM_FRAMES-1:0] busy_r;
  logic [NUM_FRAMES-1:0] pending_r;  // finished, done not yet sent
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0] live_r;
  logic [NUM_FRAMES-1:0][COUNT_W-1:0] steps_r;  // splits still to issue
  logic [NUM_FRAMES-1:0][STEP_W-1:0] step_t_r;  // t of the next split
  fth_op_e [NUM_FRAMES-1:0] op_r;
  pm_list_t [NUM_FRAMES-1:0] pm_r;
  anc_list_t [NUM_FRAMES-1:0] anc_r;
  flip_list_t [NUM_FRAMES-1:0] flips_r;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0] parity_r;
  pm_list_t [NUM_FRAMES-1:0] pen0_r;
  pm_list_t [NUM_FRAMES-1:0] pen1_r;
  mag_table_t [NUM_FRAMES-1:0] mag_r;  // row of each path, entry 0 is q_t of the next split
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][MAG_W-1:0] least_r;  // |a[q_0]| of each path

  // REQUEST
  logic init_hit[NUM_FRAMES];
  logic accept;
  logic [COUNT_W-1:0] accept_steps;
  pm_list_t accept_pm;
  logic [LIST_SIZE-1:0] accept_parity;

  assign o_node_ready = i_rst_n & ~busy_r[i_node_frame];
  assign accept = i_node_valid & o_node_ready;
  assign accept_steps = split_count(i_node_op, i_node_stage);
  assign accept_parity = (i_node_op == OP_SPC) ? i_node_parity : '0;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_init_hit
    assign init_hit[f] = i_init_valid & (i_init_frame == FRAME_W'(f));
  end

  // R0 penalties and the SPC parity penalty are applied as the request is
  // taken, so they cost no pass through the sorter.
  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      logic [PM_W-1:0] add;
      unique case (i_node_op)
        OP_R0:   add = clamp_pen(i_node_pen0[l]);
        OP_SPC:  add = i_node_parity[l] ? PM_W'(i_node_mag[l][0]) : '0;
        default: add = '0;
      endcase
      accept_pm[l] = clamp_pm($signed(SUM_W'(pm_r[i_node_frame][l])) + $signed(SUM_W'(add)));
      if (!live_r[i_node_frame][l]) accept_pm[l] = pm_r[i_node_frame][l];
    end
  end

  // ISSUE
  // The issuing frame is chosen one cycle ahead from next-state terms, so the
  // wide stage 1 multiplexers start at a flop.
  logic [NUM_FRAMES-1:0] split_left_nxt;
  logic [NUM_FRAMES-1:0] can_issue_nxt;
  logic [   FRAME_W-1:0] issue_pick_nxt;
  logic                  issue_r;
  logic [   FRAME_W-1:0] issue_frame_r;
  logic                  s1_valid_r;
  logic [   FRAME_W-1:0] s1_frame_r;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_can_issue
    logic accept_here;
    logic issue_here;

    assign accept_here = accept & (i_node_frame == FRAME_W'(f));
    assign issue_here = issue_r & (issue_frame_r == FRAME_W'(f));
    assign split_left_nxt[f] = ~init_hit[f] & (accept_here ? (accept_steps != '0) :
        busy_r[f] & (steps_r[f] != (issue_here ? COUNT_W'(1) : COUNT_W'(0))));
    assign can_issue_nxt[f] = split_left_nxt[f] & ~issue_here;
  end

  // The older frame goes first when both are ready. A frame never issues in
  // two cycles in a row, so each still keeps its two-cycle loop.
  assign issue_pick_nxt = can_issue_nxt[i_older] ? i_older : ~i_older;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r       <= 1'b0;
      issue_frame_r <= '0;
    end else begin
      issue_r       <= |can_issue_nxt;
      issue_frame_r <= issue_pick_nxt;
    end
  end

  // STAGE 1: CANDIDATE METRICS AND PAIR COMPARES
  // Both frames form their candidate metrics every cycle and the frame
  // select picks one set before the compares. This keeps the wide frame
  // select in parallel with the adders instead of ahead of them.
  logic [NUM_FRAMES-1:0][NUM_CANDS-1:0][PM_W-1:0] frame_cand_pm;
  logic [ NUM_CANDS-1:0][     PM_W-1:0]           cand_pm;
  logic [ NUM_CANDS-1:0]                          cand_valid;
  logic [ NUM_PAIRS-1:0]                          pair_lt;  // later candidate of the pair is lower

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_candidates
    logic [LIST_SIZE-1:0][MAG_W-1:0] mag_t_col;
    logic [LIST_SIZE-1:0][MAG_W-1:0] mag_0_col;

    always_comb begin
      for (int a = 0; a < LIST_SIZE; a++) begin
        mag_t_col[a] = mag_r[f][a][0];
        mag_0_col[a] = least_r[f][a];
      end

      for (int l = 0; l < LIST_SIZE; l++) begin
        logic [PATH_W-1:0] anc;
        logic [PM_W-1:0] pm;
        logic signed [SUM_W-1:0] mag_t;
        logic signed [SUM_W-1:0] mag_0;
        logic signed [SUM_W-1:0] inc1;
        anc   = anc_r[f][l];
        pm    = pm_r[f][l];
        mag_t = $signed(SUM_W'(mag_t_col[anc]));
        mag_0 = $signed(SUM_W'(mag_0_col[anc]));
        unique case (op_r[f])
          OP_REP:  inc1 = $signed(SUM_W'(pen1_r[f][l]));
          OP_SPC:  inc1 = parity_r[f][l] ? mag_t - mag_0 : mag_t + mag_0;
          default: inc1 = mag_t;
        endcase
        if (op_r[f] == OP_REP) begin
          frame_cand_pm[f][2*l] = clamp_pm($signed(SUM_W'(pm)) + $signed(SUM_W'(pen0_r[f][l])));
        end else begin
          frame_cand_pm[f][2*l] = pm;
        end
        frame_cand_pm[f][2*l+1] = clamp_pm($signed(SUM_W'(pm)) + inc1);
      end
    end
  end

  assign cand_pm = frame_cand_pm[issue_frame_r];

  always_comb begin
    for (int l = 0; l < LIST_SIZE; l++) begin
      cand_valid[2*l]   = live_r[issue_frame_r][l];
      cand_valid[2*l+1] = live_r[issue_frame_r][l];
    end
  end

  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int i = 0; i < NUM_CANDS; i++) begin
      for (int j = i + 1; j < NUM_CANDS; j++) begin
        pair_lt[pair] = cand_pm[j] < cand_pm[i];
        pair++;
      end
    end
  end

  logic [NUM_CANDS-1:0][PM_W-1:0] s1_pm_r;
  logic [NUM_CANDS-1:0]           s1_valid_cand_r;
  logic [NUM_PAIRS-1:0]           s1_lt_r;
  logic [   STEP_W-1:0]           s1_t_r;
  logic                           s1_spc_r;
  logic                           s1_last_r;
  logic                           s1_kill;

  // A start of the same frame drops its splits in flight.
  assign s1_kill = init_hit[s1_frame_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= issue_r & ~init_hit[issue_frame_r];
  end

  always_ff @(posedge i_clk) begin
    if (issue_r) begin
      s1_frame_r      <= issue_frame_r;
      s1_pm_r         <= cand_pm;
      s1_valid_cand_r <= cand_valid;
      s1_lt_r         <= pair_lt;
      s1_t_r          <= step_t_r[issue_frame_r];
      s1_spc_r        <= (op_r[issue_frame_r] == OP_SPC);
      s1_last_r       <= (steps_r[issue_frame_r] == COUNT_W'(1));
    end
  end

  // STAGE 2: RANKS AND SURVIVOR UPDATE
  logic                                      s2_write;
  logic       [NUM_CANDS-1:0][NUM_CANDS-1:0] beats;  // [i][j] candidate j ranks ahead of i
  logic       [NUM_CANDS-1:0][     RANK_W:0] rank;
  logic       [LIST_SIZE-1:0][NUM_CANDS-1:0] select;
  pm_list_t                                  s2_pm;
  anc_list_t                                 s2_anc;
  flip_list_t                                s2_flips;
  logic       [LIST_SIZE-1:0]                s2_parity;
  logic       [LIST_SIZE-1:0]                s2_live;

  assign s2_write = s1_valid_r & ~s1_kill;

  always_comb begin
    int unsigned pair;
    pair  = 0;
    beats = '0;
    for (int i = 0; i < NUM_CANDS; i++) begin
      for (int j = i + 1; j < NUM_CANDS; j++) begin
        beats[i][j] = s1_valid_cand_r[j] & s1_lt_r[pair];
        beats[j][i] = s1_valid_cand_r[i] & ~s1_lt_r[pair];
        pair++;
      end
    end
    for (int i = 0; i < NUM_CANDS; i++) begin
      rank[i] = ($bits(rank[i]))'($countones(beats[i]));
    end
  end

  always_comb begin
    for (int r = 0; r < LIST_SIZE; r++) begin
      for (int i = 0; i < NUM_CANDS; i++) begin
        select[r][i] = s1_valid_cand_r[i] & (rank[i] == ($bits(rank[i]))'(r));
      end
    end

    for (int r = 0; r < LIST_SIZE; r++) begin
      s2_pm[r]     = '0;
      s2_anc[r]    = '0;
      s2_flips[r]  = '0;
      s2_parity[r] = 1'b0;
      s2_live[r]   = |select[r];
      for (int i = 0; i < NUM_CANDS; i++) begin
        logic [LIST_SIZE-1:0] flips;
        logic parity;
        flips  = flips_r[s1_frame_r][i/2];
        parity = parity_r[s1_frame_r][i/2];
        if (i % 2 == 1) begin
          flips[s1_t_r] = 1'b1;
          parity = parity ^ s1_spc_r;
        end
        if (select[r][i]) begin
          s2_pm[r]     = s2_pm[r] | s1_pm_r[i];
          s2_anc[r]    = s2_anc[r] | anc_r[s1_frame_r][i/2];
          s2_flips[r]  = s2_flips[r] | flips;
          s2_parity[r] = s2_parity[r] | parity;
        end
      end
    end
  end

  // DONE
  // A leaf without splits finishes in its request cycle and may meet the last
  // split of the other frame. The younger frame then waits one cycle in
  // pending_r.
  logic [NUM_FRAMES-1:0] finish;
  logic [NUM_FRAMES-1:0] want_done;
  logic                  done_pick;
  logic [   FRAME_W-1:0] done_pick_frame;
  logic                  done_valid_r;
  logic [   FRAME_W-1:0] done_frame_r;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_finish
    assign finish[f] = (s2_write & s1_last_r & (s1_frame_r == FRAME_W'(f))) |
        (accept & (i_node_frame == FRAME_W'(f)) & (accept_steps == '0));
    assign want_done[f] = (finish[f] | pending_r[f]) & ~init_hit[f];
  end

  assign done_pick = |want_done;
  assign done_pick_frame = (pending_r[1] & ~init_hit[1]) ? 1'b1 :
      (pending_r[0] & ~init_hit[0]) ? 1'b0 : (want_done[i_older] ? i_older : ~i_older);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_frame_r <= '0;
    end else begin
      done_valid_r <= done_pick;
      if (done_pick) done_frame_r <= done_pick_frame;
    end
  end

  // CONTROL STATE
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_control
    logic accept_here;
    logic write_here;
    logic issue_here;
    logic done_here;

    assign accept_here = accept & (i_node_frame == FRAME_W'(f));
    assign write_here  = s2_write & (s1_frame_r == FRAME_W'(f));
    assign issue_here  = issue_r & (issue_frame_r == FRAME_W'(f));
    assign done_here   = done_pick & (done_pick_frame == FRAME_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[f]    <= 1'b0;
        pending_r[f] <= 1'b0;
        live_r[f]    <= '0;
        steps_r[f]   <= '0;
        step_t_r[f]  <= '0;
        op_r[f]      <= OP_R0;
      end else if (init_hit[f]) begin
        busy_r[f]    <= 1'b0;
        pending_r[f] <= 1'b0;
        live_r[f]    <= LIST_SIZE'(1);
        steps_r[f]   <= '0;
      end else begin
        if (accept_here) begin
          busy_r[f]   <= 1'b1;
          steps_r[f]  <= accept_steps;
          step_t_r[f] <= (i_node_op == OP_SPC) ? STEP_W'(1) : '0;
          op_r[f]     <= i_node_op;
        end else if (issue_here) begin
          steps_r[f]  <= steps_r[f] - COUNT_W'(1);
          step_t_r[f] <= step_t_r[f] + STEP_W'(1);
        end
        if (write_here) live_r[f] <= s2_live;
        if (done_here) busy_r[f] <= 1'b0;
        pending_r[f] <= want_done[f] & ~done_here;
      end
    end

    // DATAPATH STATE
    always_ff @(posedge i_clk) begin
      if (init_hit[f]) begin
        pm_r[f] <= '0;
      end else if (accept_here) begin
        pm_r[f] <= accept_pm;
      end else if (write_here) begin
        pm_r[f] <= s2_pm;
      end
    end

    always_ff @(posedge i_clk) begin
      if (accept_here) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          anc_r[f][l]  <= PATH_W'(l);
          pen0_r[f][l] <= clamp_pen(i_node_pen0[l]);
          pen1_r[f][l] <= clamp_pen(i_node_pen1[l]);
        end
        flips_r[f]  <= '0;
        parity_r[f] <= accept_parity;
      end else if (write_here) begin
        anc_r[f]    <= s2_anc;
        flips_r[f]  <= s2_flips;
        parity_r[f] <= s2_parity;
      end
    end

    // Each issued split shifts the rows down by one entry, so stage 1 always
    // reads entry 0 and needs no multiplexer on t. SPC rows start at q_1.
    always_ff @(posedge i_clk) begin
      if (accept_here) begin
        for (int l = 0; l < LIST_SIZE; l++) begin
          mag_r[f][l]   <= (i_node_op == OP_SPC) ? i_node_mag[l] >> MAG_W : i_node_mag[l];
          least_r[f][l] <= i_node_mag[l][0];
        end
      end else if (issue_here) begin
        for (int l = 0; l < LIST_SIZE; l++) mag_r[f][l] <= mag_r[f][l] >> MAG_W;
      end
    end
  end

  // OUTPUTS
  assign o_done_valid  = done_valid_r;
  assign o_done_frame  = done_frame_r;
  assign o_done_live   = live_r[done_frame_r];
  assign o_done_anc    = anc_r[done_frame_r];
  assign o_done_flips  = flips_r[done_frame_r];
  assign o_done_parity = parity_r[done_frame_r];
  assign o_done_pm     = pm_r[done_frame_r];
  assign o_pm          = pm_r;
  assign o_live        = live_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_FRAMES-1:0]                outstanding_r;
  logic [NUM_FRAMES-1:0][LIST_SIZE-1:0] start_live_r;
  logic [NUM_FRAMES-1:0][          5:0] age_r;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_check
    logic accept_here;
    logic done_here;

    assign accept_here = accept & (i_node_frame == FRAME_W'(f));
    assign done_here   = done_valid_r & (done_frame_r == FRAME_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || init_hit[f]) begin
        outstanding_r[f] <= 1'b0;
        age_r[f]         <= '0;
      end else begin
        if (accept_here) outstanding_r[f] <= 1'b1;
        else if (done_here) outstanding_r[f] <= 1'b0;
        age_r[f] <= (outstanding_r[f] && !done_here) ? age_r[f] + 6'd1 : '0;
      end
      if (accept_here) start_live_r[f] <= live_r[f];
    end

    a_accept_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept_here |-> !busy_r[f] && (!outstanding_r[f] || done_here) && live_r[f] != '0)
    else
      $error(
          "busy %b outstanding %b done %b live %b",
          busy_r[f],
          outstanding_r[f],
          done_here,
          live_r[f]
      );

    a_done_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done_here |-> outstanding_r[f]);

    a_done_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[f] < 6'd32);

    a_live_prefix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((live_r[f] + LIST_SIZE'(1)) & live_r[f]) == '0);

    a_live_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(live_r[f]) <= LIST_SIZE);

    for (genvar l = 0; l < LIST_SIZE; l++) begin : g_anc
      a_ancestor_live :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          done_here && live_r[f][l] |-> start_live_r[f][anc_r[f][l]]);
    end
  end

  a_init_not_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_init_valid && i_node_valid && i_init_frame == i_node_frame));

  a_op_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_node_valid |-> i_node_op inside {OP_R0, OP_REP, OP_R1, OP_SPC});

  a_issue_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_r |-> busy_r[issue_frame_r] && !pending_r[issue_frame_r]);

  a_survivor_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_write |-> $countones(
      s2_live
  ) == (($countones(
      s1_valid_cand_r
  ) > LIST_SIZE) ? LIST_SIZE : $countones(
      s1_valid_cand_r
  )));

  for (genvar r = 0; r < LIST_SIZE; r++) begin : g_select_row
    a_survivor_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_write |-> $onehot0(select[r]));
  end

  for (genvar i = 0; i < NUM_CANDS; i++) begin : g_select_col
    logic [LIST_SIZE-1:0] column;

    always_comb begin
      for (int r = 0; r < LIST_SIZE; r++) column[r] = select[r][i];
    end

    a_survivor_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_write |-> $onehot0(column));
  end

  a_pending_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&pending_r));
`endif

endmodule
