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

  // PATH STATISTICS
  logic [LIST_SIZE-1:0][PEN_W-1:0] r0_pen;

  for (genvar p = 0; p < LIST_SIZE; p++) begin : g_path
    leaf_stat_t [NUM_FRAMES-1:0] stats;

    fth_pe_leaf_path u_path (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_init  (i_init),
        .i_valid (i_valid),
        .i_frame (i_frame),
        .i_feed  (i_feed),
        .i_stage (i_stage),
        .i_chunk (i_chunk),
        .i_first (i_first),
        .i_live  (i_live[p]),
        .i_out   (i_out[p]),
        .o_stats (stats),
        .o_r0_pen(r0_pen[p])
    );

    for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
      assign o_stats[f][p] = stats[f];
    end
  end

  // FRAME FLAGS AND RATE-0 QUEUES
  fth_pe_leaf_frame u_frame (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init       (i_init),
      .i_valid      (i_valid),
      .i_frame      (i_frame),
      .i_feed       (i_feed),
      .i_last       (i_last),
      .o_busy       (o_busy),
      .o_stats_valid(o_stats_valid),
      .i_stats_clear(i_stats_clear),
      .i_r0_pen     (r0_pen),
      .o_r0_full    (o_r0_full),
      .o_r0_valid   (o_r0_valid),
      .o_r0_pen     (o_r0_pen),
      .i_r0_pop     (i_r0_pop)
  );

endmodule
