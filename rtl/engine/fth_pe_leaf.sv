// Leaf statistics gathered from the F or G beats that produce a leaf.
module fth_pe_leaf
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_FRAMES-1:0] i_init,

    // PE outputs of a beat
    input logic                   i_valid,
    input logic   [  FRAME_W-1:0] i_frame,
    input feed_e                  i_feed,
    input logic   [  STAGE_W-1:0] i_stage,
    input logic   [   BEAT_W-1:0] i_chunk,
    input logic                   i_first,
    input logic                   i_last,
    input logic   [LIST_SIZE-1:0] i_live,
    input chunk_t [LIST_SIZE-1:0] i_out,

    // Statistics of the last REP, R1 or SPC leaf of each frame
    output logic        [NUM_FRAMES-1:0] o_busy,
    output logic        [NUM_FRAMES-1:0] o_stats_valid,
    output leaf_stats_t [NUM_FRAMES-1:0] o_stats,
    input  logic        [NUM_FRAMES-1:0] i_stats_clear,

    // Rate-0 penalties in leaf order
    output logic [NUM_FRAMES-1:0]                           o_r0_full,
    output logic [NUM_FRAMES-1:0]                           o_r0_valid,
    output logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][PEN_W-1:0] o_r0_pen,
    input  logic [NUM_FRAMES-1:0]                           i_r0_pop
);

  localparam int unsigned KEY_W = MAG_W + POS_W;
  localparam int unsigned R0_DEPTH = 5;

  typedef logic [CHUNK-1:0][KEY_W-1:0] keys_t;

  // Orders (|a|, i) ascending
  function automatic keys_t compare_swap(input keys_t keys, input int lo, input int hi);
    keys_t result;
    result = keys;
    if (keys[hi] < keys[lo]) begin
      result[lo] = keys[hi];
      result[hi] = keys[lo];
    end
    return result;
  endfunction

  // Batcher odd-even merge sort of eight keys
  function automatic keys_t sort8(input keys_t keys);
    keys_t k;
    k = keys;
    k = compare_swap(k, 0, 1);
    k = compare_swap(k, 2, 3);
    k = compare_swap(k, 4, 5);
    k = compare_swap(k, 6, 7);
    k = compare_swap(k, 0, 2);
    k = compare_swap(k, 1, 3);
    k = compare_swap(k, 4, 6);
    k = compare_swap(k, 5, 7);
    k = compare_swap(k, 1, 2);
    k = compare_swap(k, 5, 6);
    k = compare_swap(k, 0, 4);
    k = compare_swap(k, 1, 5);
    k = compare_swap(k, 2, 6);
    k = compare_swap(k, 3, 7);
    k = compare_swap(k, 2, 4);
    k = compare_swap(k, 3, 5);
    k = compare_swap(k, 1, 2);
    k = compare_swap(k, 3, 4);
    k = compare_swap(k, 5, 6);
    return k;
  endfunction

  // Lowest eight of two sorted lists, by a bitonic merge
  function automatic keys_t merge8(input keys_t a, input keys_t b);
    keys_t k;
    for (int i = 0; i < CHUNK; i++) k[i] = (a[i] < b[CHUNK-1-i]) ? a[i] : b[CHUNK-1-i];
    for (int i = 0; i < 4; i++) k = compare_swap(k, i, i + 4);
    k = compare_swap(k, 0, 2);
    k = compare_swap(k, 1, 3);
    k = compare_swap(k, 4, 6);
    k = compare_swap(k, 5, 7);
    for (int i = 0; i < CHUNK; i += 2) k = compare_swap(k, i, i + 1);
    return k;
  endfunction

  // PE OUTPUTS
  // The PE outputs are registered ahead of the sort, because the partial-sum
  // read, the PE and the sort do not fit one cycle together.
  logic                   s0_valid_r;
  logic   [  FRAME_W-1:0] s0_frame_r;
  feed_e                  s0_feed_r;
  logic   [  STAGE_W-1:0] s0_stage_r;
  logic   [   BEAT_W-1:0] s0_chunk_r;
  logic                   s0_first_r;
  logic                   s0_last_r;
  logic   [LIST_SIZE-1:0] s0_live_r;
  chunk_t [LIST_SIZE-1:0] s0_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s0_valid_r <= 1'b0;
    else s0_valid_r <= i_valid & (i_feed != FEED_NONE) & ~i_init[i_frame];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_frame_r <= i_frame;
      s0_feed_r  <= i_feed;
      s0_stage_r <= i_stage;
      s0_chunk_r <= i_chunk;
      s0_first_r <= i_first;
      s0_last_r  <= i_last;
      s0_live_r  <= i_live;
      s0_out_r   <= i_out;
    end
  end

  // SORT AND CHUNK SUMS
  keys_t [LIST_SIZE-1:0] chunk_keys;
  logic [LIST_SIZE-1:0][PEN_W-1:0] chunk_pen0;
  logic [LIST_SIZE-1:0][PEN_W-1:0] chunk_pen1;
  logic [LIST_SIZE-1:0][CHUNK-1:0] chunk_hard;

  always_comb begin
    int unsigned lanes;
    lanes = (s0_stage_r >= STAGE_W'(4)) ? CHUNK : (1 << (32'(s0_stage_r) - 1));
    for (int p = 0; p < LIST_SIZE; p++) begin
      keys_t keys;
      chunk_pen0[p] = '0;
      chunk_pen1[p] = '0;
      chunk_hard[p] = '0;
      for (int k = 0; k < CHUNK; k++) begin
        logic signed [LLR_W-1:0] value;
        logic [MAG_W-1:0] mag;
        value = s0_out_r[p][k];
        mag   = value[LLR_W-1] ? MAG_W'(-value) : value[MAG_W-1:0];
        if (k < lanes) begin
          keys[k] = {mag, POS_W'(32'(s0_chunk_r) * CHUNK + k)};
          chunk_hard[p][k] = value[LLR_W-1];
          if (value[LLR_W-1]) chunk_pen0[p] = chunk_pen0[p] + PEN_W'(mag);
          else chunk_pen1[p] = chunk_pen1[p] + PEN_W'(mag);
        end else begin
          keys[k] = '1;
        end
      end
      chunk_keys[p] = sort8(keys);
    end
  end

  logic                             s1_valid_r;
  logic  [  FRAME_W-1:0]            s1_frame_r;
  feed_e                            s1_feed_r;
  logic  [   BEAT_W-1:0]            s1_chunk_r;
  logic                             s1_first_r;
  logic                             s1_last_r;
  logic  [LIST_SIZE-1:0]            s1_live_r;
  keys_t [LIST_SIZE-1:0]            s1_keys_r;
  logic  [LIST_SIZE-1:0][PEN_W-1:0] s1_pen0_r;
  logic  [LIST_SIZE-1:0][PEN_W-1:0] s1_pen1_r;
  logic  [LIST_SIZE-1:0][CHUNK-1:0] s1_hard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s0_valid_r & ~i_init[s0_frame_r];
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_frame_r <= s0_frame_r;
      s1_feed_r  <= s0_feed_r;
      s1_chunk_r <= s0_chunk_r;
      s1_first_r <= s0_first_r;
      s1_last_r  <= s0_last_r;
      s1_live_r  <= s0_live_r;
      s1_keys_r  <= chunk_keys;
      s1_pen0_r  <= chunk_pen0;
      s1_pen1_r  <= chunk_pen1;
      s1_hard_r  <= chunk_hard;
    end
  end

  // MERGE WITH THE RUNNING LIST
  leaf_stats_t [NUM_FRAMES-1:0] acc_r;
  leaf_stats_t                  merged;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      logic [PEN_W-1:0] old_pen0;
      logic [PEN_W-1:0] old_pen1;
      logic [NODE_MAX-1:0] old_hard;
      keys_t old_keys;
      keys_t new_keys;
      old_pen0 = acc_r[s1_frame_r][p].pen0;
      old_pen1 = acc_r[s1_frame_r][p].pen1;
      old_hard = acc_r[s1_frame_r][p].hard;
      old_keys = '1;
      for (int t = 0; t < LIST_SIZE; t++) begin
        old_keys[t] = {acc_r[s1_frame_r][p].mag[t], acc_r[s1_frame_r][p].pos[t]};
      end
      if (s1_first_r) begin
        old_pen0 = '0;
        old_pen1 = '0;
        old_hard = '0;
        old_keys = '1;
      end
      new_keys = merge8(old_keys, s1_keys_r[p]);
      merged[p].pen0 = old_pen0 + s1_pen0_r[p];
      merged[p].pen1 = old_pen1 + s1_pen1_r[p];
      merged[p].hard = old_hard;
      for (int k = 0; k < CHUNK; k++) begin
        if (32'(s1_chunk_r) * CHUNK + k < NODE_MAX) begin
          merged[p].hard[32'(s1_chunk_r)*CHUNK+k] = s1_hard_r[p][k];
        end
      end
      merged[p].parity = ^merged[p].hard;
      for (int t = 0; t < LIST_SIZE; t++) begin
        merged[p].mag[t] = new_keys[t][KEY_W-1:POS_W];
        merged[p].pos[t] = new_keys[t][POS_W-1:0];
      end
    end
  end

  // Penalties and statistics are data and need no reset.
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) acc_r[s1_frame_r] <= merged;
  end

  // FRAME OUTPUTS
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    logic here;
    logic done_leaf;
    logic done_r0;
    logic [LIST_SIZE-1:0][PEN_W-1:0] r0_pen;

    assign here      = s1_valid_r & s1_last_r & (s1_frame_r == FRAME_W'(f));
    assign done_leaf = here & (s1_feed_r == FEED_LEAF);
    assign done_r0   = here & (s1_feed_r == FEED_R0);

    logic stats_valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_init[f]) stats_valid_r <= 1'b0;
      else if (done_leaf) stats_valid_r <= 1'b1;
      else if (i_stats_clear[f]) stats_valid_r <= 1'b0;
    end

    // fth_path and the decisions take the registered statistics, because the
    // merge and the metric update of fth_path do not fit one cycle together.
    assign o_stats_valid[f] = stats_valid_r;
    assign o_stats[f] = acc_r[f];
    assign o_busy[f] = (s0_valid_r & (s0_frame_r == FRAME_W'(f))) |
        (s1_valid_r & (s1_frame_r == FRAME_W'(f)));

    // Dead paths offer no penalty.
    always_comb begin
      for (int p = 0; p < LIST_SIZE; p++) r0_pen[p] = s1_live_r[p] ? merged[p].pen0 : '0;
    end

    // A penalty lands four cycles after its op checks o_r0_full, when the next
    // rate-0 op may already have checked, so the flag rises one entry early.
    fth_pe_fifo #(
        .WIDTH(LIST_SIZE * PEN_W),
        .DEPTH(R0_DEPTH),
        .SPARE(1)
    ) u_r0_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_init[f]),
        .i_push (done_r0),
        .i_data (r0_pen),
        .o_full (o_r0_full[f]),
        .o_valid(o_r0_valid[f]),
        .o_data (o_r0_pen[f]),
        .i_pop  (i_r0_pop[f])
    );

    // ASSERTIONS
`ifndef SYNTHESIS
    a_stats_consumed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done_leaf |-> !stats_valid_r);

    a_stats_held_at_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stats_clear[f] |-> stats_valid_r);
`endif
  end

endmodule
