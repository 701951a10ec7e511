// Chunk sort, sums and running leaf statistics of one path.
module fth_pe_leaf_path
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_FRAMES-1:0] i_init,

    // PE output of this path in a beat
    input logic                 i_valid,
    input logic   [FRAME_W-1:0] i_frame,
    input feed_e                i_feed,
    input logic   [STAGE_W-1:0] i_stage,
    input logic   [ BEAT_W-1:0] i_chunk,
    input logic                 i_first,
    input logic                 i_live,
    input chunk_t               i_out,

    // Statistics of this path for each frame
    output leaf_stat_t [NUM_FRAMES-1:0] o_stats,
    output logic       [     PEN_W-1:0] o_r0_pen
);

  localparam int unsigned KEY_W = MAG_W + POS_W;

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
  // read, the PE and the sort do not fit one cycle together. Every path keeps
  // its own copy of the beat fields, so that no port lies on the sort or the
  // merge and the frame select of the running list fans out within the path.
  logic                 s0_valid_r;
  logic   [FRAME_W-1:0] s0_frame_r;
  logic   [STAGE_W-1:0] s0_stage_r;
  logic   [ BEAT_W-1:0] s0_chunk_r;
  logic                 s0_first_r;
  logic                 s0_live_r;
  chunk_t               s0_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s0_valid_r <= 1'b0;
    else s0_valid_r <= i_valid & (i_feed != FEED_NONE) & ~i_init[i_frame];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_frame_r <= i_frame;
      s0_stage_r <= i_stage;
      s0_chunk_r <= i_chunk;
      s0_first_r <= i_first;
      s0_live_r  <= i_live;
      s0_out_r   <= i_out;
    end
  end

  // SORT AND CHUNK SUMS
  keys_t             chunk_keys;
  logic  [PEN_W-1:0] chunk_pen0;
  logic  [PEN_W-1:0] chunk_pen1;
  logic  [CHUNK-1:0] chunk_hard;

  always_comb begin
    int unsigned lanes;
    keys_t keys;
    lanes = (s0_stage_r >= STAGE_W'(4)) ? CHUNK : (1 << (32'(s0_stage_r) - 1));
    chunk_pen0 = '0;
    chunk_pen1 = '0;
    chunk_hard = '0;
    for (int k = 0; k < CHUNK; k++) begin
      logic signed [LLR_W-1:0] value;
      logic [MAG_W-1:0] mag;
      value = s0_out_r[k];
      mag   = value[LLR_W-1] ? MAG_W'(-value) : value[MAG_W-1:0];
      if (k < lanes) begin
        keys[k] = {mag, POS_W'(32'(s0_chunk_r) * CHUNK + k)};
        chunk_hard[k] = value[LLR_W-1];
        if (value[LLR_W-1]) chunk_pen0 = chunk_pen0 + PEN_W'(mag);
        else chunk_pen1 = chunk_pen1 + PEN_W'(mag);
      end else begin
        keys[k] = '1;
      end
    end
    chunk_keys = sort8(keys);
  end

  logic                s1_valid_r;
  logic  [FRAME_W-1:0] s1_frame_r;
  logic  [ BEAT_W-1:0] s1_chunk_r;
  logic                s1_first_r;
  logic                s1_live_r;
  keys_t               s1_keys_r;
  logic  [  PEN_W-1:0] s1_pen0_r;
  logic  [  PEN_W-1:0] s1_pen1_r;
  logic  [  CHUNK-1:0] s1_hard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s0_valid_r & ~i_init[s0_frame_r];
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_frame_r <= s0_frame_r;
      s1_chunk_r <= s0_chunk_r;
      s1_first_r <= s0_first_r;
      s1_live_r  <= s0_live_r;
      s1_keys_r  <= chunk_keys;
      s1_pen0_r  <= chunk_pen0;
      s1_pen1_r  <= chunk_pen1;
      s1_hard_r  <= chunk_hard;
    end
  end

  // MERGE WITH THE RUNNING LIST
  leaf_stat_t [NUM_FRAMES-1:0] acc_r;
  leaf_stat_t                  merged;

  always_comb begin
    logic [PEN_W-1:0] old_pen0;
    logic [PEN_W-1:0] old_pen1;
    logic [NODE_MAX-1:0] old_hard;
    keys_t old_keys;
    keys_t new_keys;
    old_pen0 = acc_r[s1_frame_r].pen0;
    old_pen1 = acc_r[s1_frame_r].pen1;
    old_hard = acc_r[s1_frame_r].hard;
    old_keys = '1;
    for (int t = 0; t < LIST_SIZE; t++) begin
      old_keys[t] = {acc_r[s1_frame_r].mag[t], acc_r[s1_frame_r].pos[t]};
    end
    if (s1_first_r) begin
      old_pen0 = '0;
      old_pen1 = '0;
      old_hard = '0;
      old_keys = '1;
    end
    new_keys = merge8(old_keys, s1_keys_r);
    merged.pen0 = old_pen0 + s1_pen0_r;
    merged.pen1 = old_pen1 + s1_pen1_r;
    merged.hard = old_hard;
    for (int k = 0; k < CHUNK; k++) begin
      if (32'(s1_chunk_r) * CHUNK + k < NODE_MAX) begin
        merged.hard[32'(s1_chunk_r)*CHUNK+k] = s1_hard_r[k];
      end
    end
    merged.parity = ^merged.hard;
    for (int t = 0; t < LIST_SIZE; t++) begin
      merged.mag[t] = new_keys[t][KEY_W-1:POS_W];
      merged.pos[t] = new_keys[t][POS_W-1:0];
    end
  end

  // Penalties and statistics are data and need no reset.
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) acc_r[s1_frame_r] <= merged;
  end

  // fth_path and the decisions take the registered statistics, because the
  // merge and the metric update of fth_path do not fit one cycle together.
  assign o_stats  = acc_r;

  // Dead paths offer no penalty.
  assign o_r0_pen = s1_live_r ? merged.pen0 : '0;

endmodule
