// Shared beat pipeline of an engine: issue arbiter, operand crossbar, PE array and writes.
module fth_pe_core
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter string WIDE_MACRO = "fakeram7_64x256"
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [FRAME_W-1:0] i_older,

    // Beat requests of the frames
    input  logic  [NUM_FRAMES-1:0] i_beat_valid,
    input  beat_t [NUM_FRAMES-1:0] i_beat,
    output logic  [NUM_FRAMES-1:0] o_beat_grant,
    input  logic  [NUM_FRAMES-1:0] i_parked,
    output logic  [NUM_FRAMES-1:0] o_drained,
    output logic  [NUM_FRAMES-1:0] o_settled,

    // Frame memories in the issue cycle
    output logic      [NUM_FRAMES-1:0]                o_rd_en,
    output mem_kind_e                                 o_rd_src,
    output logic      [   STAGE_W-1:0]                o_rd_stage,
    output logic      [    BEAT_W-1:0]                o_rd_chunk,
    output logic      [ LIST_SIZE-1:0]                o_rd_slots,
    input  chunk_t    [NUM_FRAMES-1:0][LIST_SIZE-1:0] i_slot_a,
    input  chunk_t    [NUM_FRAMES-1:0][LIST_SIZE-1:0] i_slot_b,
    input  chunk_t    [NUM_FRAMES-1:0]                i_ch_a,
    input  chunk_t    [NUM_FRAMES-1:0]                i_ch_b,
    output logic      [NUM_FRAMES-1:0]                o_wide_rd_check,

    // Frame memories in the PE cycle
    output logic        [NUM_FRAMES-1:0] o_pe_valid,
    output fth_op_e                      o_pe_op,
    output logic        [   STAGE_W-1:0] o_pe_stage,
    output logic        [    BEAT_W-1:0] o_pe_chunk,
    output logic        [ LIST_SIZE-1:0] o_pe_live,
    input  chunk_bits_t [NUM_FRAMES-1:0] i_beta,
    output logic        [NUM_FRAMES-1:0] o_wr_en,
    output logic        [ LIST_SIZE-1:0] o_wr_slots,
    output chunk_t      [ LIST_SIZE-1:0] o_wr_data,
    output logic        [NUM_FRAMES-1:0] o_wide_wr_check,

    // Leaf statistics
    input  logic        [NUM_FRAMES-1:0]                           i_leaf_init,
    output logic        [NUM_FRAMES-1:0]                           o_stats_valid,
    output leaf_stats_t [NUM_FRAMES-1:0]                           o_stats,
    input  logic        [NUM_FRAMES-1:0]                           i_stats_clear,
    output logic        [NUM_FRAMES-1:0]                           o_r0_full,
    output logic        [NUM_FRAMES-1:0]                           o_r0_valid,
    output logic        [NUM_FRAMES-1:0][LIST_SIZE-1:0][PEN_W-1:0] o_r0_pen,
    input  logic        [NUM_FRAMES-1:0]                           i_r0_pop,

    // Memory errors by frame
    output logic [NUM_FRAMES-1:0] o_wide_err_corr,
    output logic [NUM_FRAMES-1:0] o_wide_err_uncorr
);

  // ISSUE RULES
  // A flop read lands in the operand register one cycle before a macro read
  // issued in the same cycle, so a flop beat never follows a macro beat
  // directly. Macro beats of the two frames never interleave, because a
  // stage 8 read of one frame could meet a stage 7 write of the other.
  //
  // The younger frame touches the macros only while the older one is parked,
  // so its macro beats never hold an older beat in the next cycle. A younger
  // beat with a flop or channel source may also write the macros while the
  // older frame runs an F, G or GC away from them. The older frame takes the
  // macros over from an open op of the younger one once that op's beats have
  // landed and its last word is whole. A younger op cut off in the middle of a
  // word may finish the word when the older frame waits on it, which avoids a
  // deadlock.
  logic                        x_valid_r;
  beat_t                       x_beat_r;
  logic  [NUM_FRAMES-1:0]      wide_open_r;  // frame is inside an op that touches the macros
  logic  [NUM_FRAMES-1:0][2:0] wide_beats_r;  // macro beats of the frame in flight
  logic  [NUM_FRAMES-1:0]      half_word_r;  // first chunk of the frame's macro word in asm_r
  logic  [NUM_FRAMES-1:0]      wide_lock;
  logic  [NUM_FRAMES-1:0]      younger_held;
  logic  [NUM_FRAMES-1:0]      allowed;
  logic  [NUM_FRAMES-1:0]      touches_wide;
  logic  [   FRAME_W-1:0]      younger;
  logic                        grant_any;
  logic  [   FRAME_W-1:0]      grant_frame;
  beat_t                       beat;

  assign younger = ~i_older;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_allow
    localparam int OTHER = NUM_FRAMES - 1 - f;
    logic is_younger;

    assign is_younger = younger == FRAME_W'(f);
    assign touches_wide[f] = (i_beat[f].src == MEM_WIDE) | (i_beat[f].dst == MEM_WIDE);
    assign wide_lock[f] = (wide_beats_r[f] != '0) |
        (wide_open_r[f] & (~is_younger | half_word_r[f]));
    assign younger_held[f] = is_younger & touches_wide[f] & ~i_parked[OTHER] &
        ~((i_beat[f].src != MEM_WIDE) & ~touches_wide[OTHER] &
          (i_beat[OTHER].op inside {OP_F, OP_G, OP_GC})) &
        ~(half_word_r[f] & i_beat_valid[OTHER] & touches_wide[OTHER]);
    assign allowed[f] = i_beat_valid[f] & ~(x_valid_r & (i_beat[f].src != MEM_WIDE)) &
        (~touches_wide[f] | ~wide_lock[OTHER]) & ~younger_held[f];
  end

  always_comb begin
    grant_any   = 1'b0;
    grant_frame = i_older;
    if (allowed[i_older]) begin
      grant_any = 1'b1;
    end else if (allowed[~i_older]) begin
      grant_any   = 1'b1;
      grant_frame = ~i_older;
    end
  end

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_grant
    assign o_beat_grant[f] = grant_any & (grant_frame == FRAME_W'(f));
  end

  assign beat = i_beat[grant_frame];

  // SLOTS OF LIVE PATHS
  function automatic logic [LIST_SIZE-1:0] slot_mask(input path_map_t map,
                                                     input logic [LIST_SIZE-1:0] live);
    logic [LIST_SIZE-1:0] mask;
    mask = '0;
    for (int p = 0; p < LIST_SIZE; p++) if (live[p]) mask[map[p]] = 1'b1;
    return mask;
  endfunction

  // ISSUE CYCLE READS
  logic grant_wide_src;

  assign grant_wide_src = grant_any & (beat.src == MEM_WIDE);
  assign o_rd_src = beat.src;
  assign o_rd_stage = beat.stage;
  assign o_rd_chunk = beat.chunk;
  assign o_rd_slots = slot_mask(beat.rslot, beat.live);

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_rd
    assign o_rd_en[f] = o_beat_grant[f] & (beat.src != MEM_WIDE);
    assign o_wide_rd_check[f] = o_beat_grant[f] & (beat.src == MEM_WIDE);
  end

  // WIDE MEMORY
  logic                        pe_valid_r;
  beat_t                       pe_beat_r;
  chunk_t [LIST_SIZE-1:0]      wide_a;
  chunk_t [LIST_SIZE-1:0]      wide_b;
  logic                        wide_corr;
  logic                        wide_uncorr;
  logic                        wide_wr;
  logic   [   BEAT_W-1:0]      wide_wr_word;
  chunk_t [LIST_SIZE-1:0][1:0] wide_wr_data;

  fth_pe_wide_mem #(
      .MACRO(WIDE_MACRO)
  ) u_wide (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_en     (grant_wide_src),
      .i_rd_stage  (beat.stage),
      .i_rd_frame  (grant_frame),
      .i_rd_word   (beat.chunk),
      .i_rd_slots  (o_rd_slots),
      .o_slot_a    (wide_a),
      .o_slot_b    (wide_b),
      .o_err_corr  (wide_corr),
      .o_err_uncorr(wide_uncorr),
      .i_wr_en     (wide_wr),
      .i_wr_stage  (pe_beat_r.stage - 1'b1),
      .i_wr_frame  (pe_beat_r.frame),
      .i_wr_word   (wide_wr_word),
      .i_wr_slots  (o_wr_slots),
      .i_wr_data   (wide_wr_data)
  );

  // The SECDED check of a macro word ends late in the cycle after the read,
  // so its flags are registered and the frame fails in the PE cycle of the
  // beat, as it does for a parity error of the flops.
  logic [NUM_FRAMES-1:0] wide_err_corr_r;
  logic [NUM_FRAMES-1:0] wide_err_uncorr_r;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_wide_err
    logic checked;

    assign checked = x_valid_r & (x_beat_r.frame == FRAME_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wide_err_corr_r[f]   <= 1'b0;
        wide_err_uncorr_r[f] <= 1'b0;
      end else begin
        wide_err_corr_r[f]   <= checked & wide_corr;
        wide_err_uncorr_r[f] <= checked & wide_uncorr;
      end
    end
  end

  assign o_wide_err_corr   = wide_err_corr_r;
  assign o_wide_err_uncorr = wide_err_uncorr_r;

  // OPERANDS
  // Paths that share a slot read the same bank word, so the crossbar only
  // selects by slot.
  chunk_t [LIST_SIZE-1:0] issue_a;
  chunk_t [LIST_SIZE-1:0] issue_b;
  chunk_t [LIST_SIZE-1:0] wide_path_a;
  chunk_t [LIST_SIZE-1:0] wide_path_b;

  always_comb begin
    for (int p = 0; p < LIST_SIZE; p++) begin
      if (beat.src == MEM_CHANNEL) begin
        issue_a[p] = i_ch_a[grant_frame];
        issue_b[p] = i_ch_b[grant_frame];
      end else begin
        issue_a[p] = i_slot_a[grant_frame][beat.rslot[p]];
        issue_b[p] = i_slot_b[grant_frame][beat.rslot[p]];
      end
      wide_path_a[p] = wide_a[x_beat_r.rslot[p]];
      wide_path_b[p] = wide_b[x_beat_r.rslot[p]];
    end
  end

  chunk_t [LIST_SIZE-1:0] a_r;
  chunk_t [LIST_SIZE-1:0] b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r  <= 1'b0;
      pe_valid_r <= 1'b0;
    end else begin
      x_valid_r  <= grant_wide_src;
      pe_valid_r <= x_valid_r | (grant_any & (beat.src != MEM_WIDE));
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_wide_src) x_beat_r <= beat;
    if (x_valid_r) begin
      pe_beat_r <= x_beat_r;
      a_r       <= wide_path_a;
      b_r       <= wide_path_b;
    end else if (grant_any) begin
      pe_beat_r <= beat;
      a_r       <= issue_a;
      b_r       <= issue_b;
    end
  end

  // PE CYCLE
  // Source slots were used in the issue cycle.
  logic unused_rslot;
  assign unused_rslot = ^pe_beat_r.rslot;

  chunk_t      [LIST_SIZE-1:0] out;
  chunk_bits_t                 beta;

  assign beta = i_beta[pe_beat_r.frame];

  fth_pe_array u_array (
      .i_g   (pe_beat_r.op != OP_F),
      .i_a   (a_r),
      .i_b   (b_r),
      .i_beta(beta),
      .o_out (out)
  );

  assign o_pe_op = pe_beat_r.op;
  assign o_pe_stage = pe_beat_r.stage;
  assign o_pe_chunk = pe_beat_r.chunk;
  assign o_pe_live = pe_beat_r.live;
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_pe
    assign o_pe_valid[f] = pe_valid_r & (pe_beat_r.frame == FRAME_W'(f));
  end

  // WRITES
  // Each written slot takes the output of the one live path that owns it.
  path_map_t owner;
  logic [LIST_SIZE-1:0] written;
  chunk_t [LIST_SIZE-1:0] asm_r;  // first chunk of a macro word

  assign written = slot_mask(pe_beat_r.wslot, pe_beat_r.live);
  assign o_wr_slots = written;

  always_comb begin
    owner = '0;
    for (int s = 0; s < LIST_SIZE; s++) begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        if (pe_beat_r.live[p] && pe_beat_r.wslot[p] == PATH_W'(s)) owner[s] = PATH_W'(p);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < LIST_SIZE; s++) begin
      o_wr_data[s] = out[owner[s]];
      wide_wr_data[s][0] = asm_r[owner[s]];
      wide_wr_data[s][1] = out[owner[s]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pe_valid_r && pe_beat_r.dst == MEM_WIDE && !pe_beat_r.pair_hi) asm_r <= out;
  end

  // The second chunk of a word sits half a slot above the first.
  assign wide_wr = pe_valid_r & (pe_beat_r.dst == MEM_WIDE) & pe_beat_r.pair_hi;
  assign wide_wr_word = pe_beat_r.chunk - BEAT_W'(1 << (32'(pe_beat_r.stage) - 5));

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_wr
    assign o_wr_en[f] = o_pe_valid[f] & (pe_beat_r.dst == MEM_FLOP);
    assign o_wide_wr_check[f] = wide_wr & (pe_beat_r.frame == FRAME_W'(f));
  end

  // LEAF STATISTICS
  logic [NUM_FRAMES-1:0] leaf_busy;

  fth_pe_leaf u_leaf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_leaf_init),
      .i_valid      (pe_valid_r),
      .i_frame      (pe_beat_r.frame),
      .i_feed       (pe_beat_r.feed),
      .i_stage      (pe_beat_r.stage),
      .i_chunk      (pe_beat_r.chunk),
      .i_first      (pe_beat_r.first),
      .i_last       (pe_beat_r.last),
      .i_live       (pe_beat_r.live),
      .i_out        (out),
      .o_busy       (leaf_busy),
      .o_stats_valid(o_stats_valid),
      .o_stats      (o_stats),
      .i_stats_clear(i_stats_clear),
      .o_r0_full    (o_r0_full),
      .o_r0_valid   (o_r0_valid),
      .o_r0_pen     (o_r0_pen),
      .i_r0_pop     (i_r0_pop)
  );

  // BEATS IN FLIGHT
  // A beat counts from its grant through its PE cycle, when its writes land.
  // Its leaf statistics land two cycles later. An op left unfinished by an
  // aborted frame releases the macros as soon as the frame stops asking.
  logic [NUM_FRAMES-1:0][5:0] inflight_r;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_inflight
    logic up;
    logic down;
    logic wide_up;
    logic wide_down;

    assign up        = o_beat_grant[f];
    assign down      = pe_valid_r & (pe_beat_r.frame == FRAME_W'(f));
    assign wide_up   = up & touches_wide[f];
    assign wide_down = down & ((pe_beat_r.src == MEM_WIDE) | (pe_beat_r.dst == MEM_WIDE));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        inflight_r[f]   <= '0;
        wide_beats_r[f] <= '0;
        wide_open_r[f]  <= 1'b0;
        half_word_r[f]  <= 1'b0;
      end else begin
        inflight_r[f]   <= inflight_r[f] + 6'(up) - 6'(down);
        wide_beats_r[f] <= wide_beats_r[f] + 3'(wide_up) - 3'(wide_down);
        if (wide_up) wide_open_r[f] <= ~i_beat[f].last;
        else if (!i_beat_valid[f]) wide_open_r[f] <= 1'b0;
        if (up && i_beat[f].dst == MEM_WIDE) half_word_r[f] <= ~i_beat[f].pair_hi;
        else if (!i_beat_valid[f]) half_word_r[f] <= 1'b0;
      end
    end

    assign o_drained[f] = (inflight_r[f] == '0);
    assign o_settled[f] = o_drained[f] & ~leaf_busy[f];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_beat_grant));

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_err_check
    a_wide_err_in_pe_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wide_err_corr[f] || o_wide_err_uncorr[f] |-> o_pe_valid[f] && pe_beat_r.src == MEM_WIDE);
  end

  a_no_operand_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> !(grant_any && beat.src != MEM_WIDE));

  a_wide_single_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&wide_lock));

  a_written_slots_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pe_valid_r |-> $countones(
      written
  ) == $countones(
      pe_beat_r.live
  ));

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_check
    a_inflight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r[f] <= 6'd4);

    a_wide_after_landed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_beat_grant[f] && touches_wide[f] |->
        wide_beats_r[NUM_FRAMES-1-f] == '0 && !half_word_r[NUM_FRAMES-1-f]);
  end
`endif

endmodule
