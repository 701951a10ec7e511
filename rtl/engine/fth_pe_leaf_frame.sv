// Busy flags, statistics handshake and rate-0 queues of the leaf pipeline.
module fth_pe_leaf_frame
  import fth_pkg::*;
  import fth_pe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_FRAMES-1:0] i_init,

    // Beat fields
    input logic                i_valid,
    input logic  [FRAME_W-1:0] i_frame,
    input feed_e               i_feed,
    input logic                i_last,

    output logic [NUM_FRAMES-1:0] o_busy,
    output logic [NUM_FRAMES-1:0] o_stats_valid,
    input  logic [NUM_FRAMES-1:0] i_stats_clear,

    // Rate-0 penalties from the merge of the last beat
    input  logic [ LIST_SIZE-1:0][    PEN_W-1:0]            i_r0_pen,
    output logic [NUM_FRAMES-1:0]                           o_r0_full,
    output logic [NUM_FRAMES-1:0]                           o_r0_valid,
    output logic [NUM_FRAMES-1:0][LIST_SIZE-1:0][PEN_W-1:0] o_r0_pen,
    input  logic [NUM_FRAMES-1:0]                           i_r0_pop
);

  localparam int unsigned R0_DEPTH = 5;

  // PIPELINE STAGES
  // The same two stages as the path statistics, which keep copies of their own.
  logic                s0_valid_r;
  logic  [FRAME_W-1:0] s0_frame_r;
  feed_e               s0_feed_r;
  logic                s0_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s0_valid_r <= 1'b0;
    else s0_valid_r <= i_valid & (i_feed != FEED_NONE) & ~i_init[i_frame];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_frame_r <= i_frame;
      s0_feed_r  <= i_feed;
      s0_last_r  <= i_last;
    end
  end

  logic                s1_valid_r;
  logic  [FRAME_W-1:0] s1_frame_r;
  feed_e               s1_feed_r;
  logic                s1_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= s0_valid_r & ~i_init[s0_frame_r];
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      s1_frame_r <= s0_frame_r;
      s1_feed_r  <= s0_feed_r;
      s1_last_r  <= s0_last_r;
    end
  end

  // FRAME OUTPUTS
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    logic here;
    logic done_leaf;
    logic done_r0;

    assign here      = s1_valid_r & s1_last_r & (s1_frame_r == FRAME_W'(f));
    assign done_leaf = here & (s1_feed_r == FEED_LEAF);
    assign done_r0   = here & (s1_feed_r == FEED_R0);

    logic stats_valid_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_init[f]) stats_valid_r <= 1'b0;
      else if (done_leaf) stats_valid_r <= 1'b1;
      else if (i_stats_clear[f]) stats_valid_r <= 1'b0;
    end

    assign o_stats_valid[f] = stats_valid_r;
    assign o_busy[f] = (s0_valid_r & (s0_frame_r == FRAME_W'(f))) |
        (s1_valid_r & (s1_frame_r == FRAME_W'(f)));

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
        .i_data (i_r0_pen),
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
