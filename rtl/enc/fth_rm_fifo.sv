// Small flop FIFO of job records with an abort mark over every held entry.
module fth_rm_fifo #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          MARK_STAMP = 1'b0,
    localparam int unsigned PTR_W      = $clog2(DEPTH),
    localparam int unsigned CNT_W      = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [     31:0] i_now,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    input  logic             i_mark,       // marks every entry, a pushed one included
    output logic             o_full,
    output logic             o_empty,
    output logic [WIDTH-1:0] o_data,
    output logic             o_mark,
    output logic [     31:0] o_mark_cycle  // zero without MARK_STAMP
);

  logic [WIDTH-1:0] data_r[DEPTH];
  logic [DEPTH-1:0] mark_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("fth_rm_fifo: DEPTH must be a power of two");
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (i_push) data_r[wr_ptr_r] <= i_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_mark) mark_r <= '1;
      if (i_push) begin
        mark_r[wr_ptr_r] <= i_mark;
        wr_ptr_r         <= wr_ptr_r + PTR_W'(1);
      end
      if (i_pop) rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_data  = data_r[rd_ptr_r];
  assign o_mark  = mark_r[rd_ptr_r];

  // MARK STAMP
  if (MARK_STAMP) begin : g_stamp
    logic [31:0] stamp_r[DEPTH];

    always_ff @(posedge i_clk) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (i_mark && (!mark_r[k] || (i_push && wr_ptr_r == PTR_W'(k)))) stamp_r[k] <= i_now;
      end
    end

    assign o_mark_cycle = stamp_r[rd_ptr_r];
  end else begin : g_no_stamp
    logic unused_now;

    assign unused_now   = ^i_now;
    assign o_mark_cycle = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("fth_rm_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("fth_rm_fifo: pop from an empty FIFO");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));

  if (MARK_STAMP) begin : g_stamp_check
    logic signed [31:0] mark_age;

    assign mark_age = i_now - o_mark_cycle;

    a_stamp_past :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_empty && o_mark |-> mark_age > 0);
  end
`endif

endmodule
