// Partial sums of one stage of a frame, left sums by slot and right sums by path.
module fth_pe_psum_stage
  import fth_pkg::*;
  import fth_pe_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    localparam int unsigned SIZE = 1 << STAGE,
    localparam int unsigned CHILD_W = (STAGE > 0) ? SIZE / 2 : 1,  // stage 0 has no child stage
    localparam int unsigned OUT_W = (STAGE + 1 < NUM_STAGES) ? SIZE : 1  // top stage feeds none
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init,

    // G and GC beats in the PE cycle
    input  logic                        i_beat,
    input  logic                        i_beat_gc,
    input  logic        [  STAGE_W-1:0] i_beat_stage,
    input  logic        [   BEAT_W-1:0] i_beat_chunk,
    input  logic        [LIST_SIZE-1:0] i_beat_live,
    output chunk_bits_t                 o_g_beta,
    output chunk_bits_t                 o_gc_beta,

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
    input logic [LIST_SIZE-1:0] i_zero_live,

    // Sums of the stage below, by path
    input logic [LIST_SIZE-1:0][CHILD_W-1:0] i_child_left,
    input logic [LIST_SIZE-1:0][CHILD_W-1:0] i_child_right,

    // Sums for the stage above, by path
    output logic [LIST_SIZE-1:0][OUT_W-1:0] o_left,
    output logic [LIST_SIZE-1:0][OUT_W-1:0] o_right
);

  localparam int unsigned LANES = (SIZE < CHUNK) ? SIZE : CHUNK;

  logic      [LIST_SIZE-1:0][SIZE-1:0] left_r;  // by slot
  path_map_t                           bptr_r;
  logic      [LIST_SIZE-1:0][SIZE-1:0] left;  // by path, through the pointers
  logic      [      K_W-1:0]           base;  // first bit of the beat
  logic                                beat_here;
  logic                                gc_here;
  logic                                leaf_here;
  logic                                zero_here;
  logic                                comb_here;

  assign base = (STAGE >= 3) ? K_W'(i_beat_chunk) * K_W'(CHUNK) : '0;
  assign beat_here = i_beat & (i_beat_stage == STAGE_W'(STAGE + 1));
  assign gc_here = beat_here & i_beat_gc;
  assign leaf_here = i_leaf & (i_leaf_stage == STAGE_W'(STAGE));
  assign zero_here = i_zero & (i_zero_stage == STAGE_W'(STAGE));
  assign comb_here = i_comb & (i_comb_stage == STAGE_W'(STAGE));

  // G SUMS
  // A G one stage up reads the stored sums of its left child here.
  for (genvar p = 0; p < LIST_SIZE; p++) begin : g_read
    assign left[p] = left_r[bptr_r[p]];

    always_comb begin
      o_g_beta[p] = '0;
      for (int k = 0; k < LANES; k++) o_g_beta[p][k] = left[p][32'(base)+k];
    end
  end

  // GC SUMS
  // A GC forms the left sums from the two grandchildren one stage below and
  // stores them for the Comb that follows the right child.
  if (STAGE == 0) begin : g_no_gc
    logic unused_child;

    assign o_gc_beta = '0;
    assign unused_child = ^{i_child_left, i_child_right};
  end else begin : g_gc
    localparam int unsigned HALF = SIZE / 2;

    for (genvar p = 0; p < LIST_SIZE; p++) begin : g_path
      logic [HALF-1:0] low;
      logic [HALF-1:0] high;

      assign low  = i_child_left[p];
      assign high = i_child_right[p];

      always_comb begin
        o_gc_beta[p] = '0;
        for (int k = 0; k < LANES; k++) begin
          if (32'(base) + k < HALF) begin
            o_gc_beta[p][k] = low[32'(base)+k] ^ high[32'(base)+k];
          end else begin
            o_gc_beta[p][k] = high[32'(base)+k-HALF];
          end
        end
      end
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      bptr_r <= '0;
    end else if (i_leaf) begin
      for (int r = 0; r < LIST_SIZE; r++) begin
        if (leaf_here && !i_leaf_right) bptr_r[r] <= PATH_W'(r);
        else bptr_r[r] <= bptr_r[i_leaf_anc[r]];
      end
    end else begin
      for (int p = 0; p < LIST_SIZE; p++) begin
        if ((zero_here && !i_zero_right && i_zero_live[p]) || (gc_here && i_beat_live[p])) begin
          bptr_r[p] <= PATH_W'(p);
        end
      end
    end
  end

  // LEFT SUMS
  // Sums are data, so they are written without reset. Every write goes to
  // the writer's own slot, because all live paths write a stage together.
  for (genvar p = 0; p < LIST_SIZE; p++) begin : g_left
    always_ff @(posedge i_clk) begin
      if (i_leaf) begin
        if (leaf_here && !i_leaf_right && i_leaf_live[p] && STAGE <= POS_W) begin
          left_r[p] <= SIZE'(i_leaf_beta[p]);
        end
      end else if (zero_here && !i_zero_right && i_zero_live[p]) begin
        left_r[p] <= '0;
      end else if (gc_here && i_beat_live[p]) begin
        for (int k = 0; k < LANES; k++) left_r[p][32'(base)+k] <= o_gc_beta[p][k];
      end
    end
  end

  // RIGHT SUMS
  if (STAGE + 1 < NUM_STAGES) begin : g_right
    logic [LIST_SIZE-1:0][SIZE-1:0] right_r;  // by path

    for (genvar p = 0; p < LIST_SIZE; p++) begin : g_path
      logic [SIZE-1:0] comb;

      if (STAGE == 0) begin : g_leaf_only
        assign comb = '0;
      end else begin : g_comb
        assign comb = {i_child_right[p], i_child_left[p] ^ i_child_right[p]};
      end

      always_ff @(posedge i_clk) begin
        if (i_leaf) begin
          if (leaf_here && i_leaf_right && i_leaf_live[p] && STAGE <= POS_W) begin
            right_r[p] <= SIZE'(i_leaf_beta[p]);
          end
        end else if (zero_here && i_zero_right && i_zero_live[p]) begin
          right_r[p] <= '0;
        end else if (comb_here && i_comb_live[p]) begin
          right_r[p] <= comb;
        end
      end
    end

    assign o_left  = left;
    assign o_right = right_r;
  end else begin : g_no_right
    logic unused_right;

    assign o_left = '0;
    assign o_right = '0;
    assign unused_right = ^{comb_here, i_comb_live, i_zero_right};
  end

endmodule
