// Partial sums of one frame, one fth_pe_psum_stage per stage.
module fth_pe_psum
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init,

    // G and GC beats in the PE cycle
    input  logic                        i_beat,
    input  logic                        i_beat_gc,
    input  logic        [  STAGE_W-1:0] i_beat_stage,
    input  logic        [   BEAT_W-1:0] i_beat_chunk,
    input  logic        [LIST_SIZE-1:0] i_beat_live,
    output chunk_bits_t                 o_beta,

    // Comb of a right child at stage i_comb_stage
    input logic                 i_comb,
    input logic [  STAGE_W-1:0] i_comb_stage,
    input logic [LIST_SIZE-1:0] i_comb_live,

    // Leaf decisions of the survivors
    input logic                                    i_leaf,
    input logic      [  STAGE_W-1:0]               i_leaf_stage,
    input logic                                    i_leaf_right,
    input path_map_t                               i_leaf_anc,
    input logic      [LIST_SIZE-1:0]               i_leaf_live,
    input logic      [LIST_SIZE-1:0][NODE_MAX-1:0] i_leaf_beta,

    // Zero sums of a rate-0 leaf
    input logic                 i_zero,
    input logic [  STAGE_W-1:0] i_zero_stage,
    input logic                 i_zero_right,
    input logic [LIST_SIZE-1:0] i_zero_live
);

  localparam int unsigned LEFT_STAGES = NUM_STAGES;  // stages 0 to 8
  localparam int unsigned RIGHT_STAGES = NUM_STAGES - 1;  // stages 0 to 7

  chunk_bits_t [LEFT_STAGES-1:0] g_beta;  // left sums read by a G
  chunk_bits_t [LEFT_STAGES-1:0] gc_beta;  // left sums formed by a GC

  // STAGES
  for (genvar t = 0; t < LEFT_STAGES; t++) begin : g_stage
    localparam int unsigned SIZE = 1 << t;
    localparam int unsigned CHILD_W = (t > 0) ? SIZE / 2 : 1;
    localparam int unsigned OUT_W = (t < RIGHT_STAGES) ? SIZE : 1;

    logic [LIST_SIZE-1:0][CHILD_W-1:0] child_left;
    logic [LIST_SIZE-1:0][CHILD_W-1:0] child_right;
    logic [LIST_SIZE-1:0][  OUT_W-1:0] left;  // by path
    logic [LIST_SIZE-1:0][  OUT_W-1:0] right;

    if (t == 0) begin : g_first
      assign child_left  = '0;
      assign child_right = '0;
    end else begin : g_child
      assign child_left  = g_stage[t-1].left;
      assign child_right = g_stage[t-1].right;
    end

    fth_pe_psum_stage #(
        .STAGE(t)
    ) u_stage (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init       (i_init),
        .i_beat       (i_beat),
        .i_beat_gc    (i_beat_gc),
        .i_beat_stage (i_beat_stage),
        .i_beat_chunk (i_beat_chunk),
        .i_beat_live  (i_beat_live),
        .o_g_beta     (g_beta[t]),
        .o_gc_beta    (gc_beta[t]),
        .i_comb       (i_comb),
        .i_comb_stage (i_comb_stage),
        .i_comb_live  (i_comb_live),
        .i_leaf       (i_leaf),
        .i_leaf_stage (i_leaf_stage),
        .i_leaf_right (i_leaf_right),
        .i_leaf_anc   (i_leaf_anc),
        .i_leaf_live  (i_leaf_live),
        .i_leaf_beta  (i_leaf_beta),
        .i_zero       (i_zero),
        .i_zero_stage (i_zero_stage),
        .i_zero_right (i_zero_right),
        .i_zero_live  (i_zero_live),
        .i_child_left (child_left),
        .i_child_right(child_right),
        .o_left       (left),
        .o_right      (right)
    );
  end

  logic unused_top;
  assign unused_top = ^{g_stage[LEFT_STAGES-1].left, g_stage[LEFT_STAGES-1].right};

  // BEAT OUTPUT
  always_comb begin
    o_beta = '0;
    for (int t = 0; t < LEFT_STAGES; t++) begin
      if (i_beat_stage == STAGE_W'(t + 1)) o_beta = i_beat_gc ? gc_beta[t] : g_beta[t];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_leaf_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf |-> !i_comb && !i_zero && !i_beat);

  a_comb_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comb |-> i_comb_stage >= 1 && i_comb_stage < STAGE_W'(RIGHT_STAGES));

  a_leaf_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf |-> i_leaf_stage <= STAGE_W'(POS_W));

  a_zero_not_gc_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero && !i_zero_right && i_beat && i_beat_gc |-> i_zero_stage != i_beat_stage - 1);
`endif

endmodule
