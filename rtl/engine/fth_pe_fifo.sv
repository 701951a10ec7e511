// Small first-in first-out queue on flops for engine control.
module fth_pe_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned SPARE = 0   // entries left when o_full rises
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] entry_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic filled;
  logic push;
  logic pop;

  assign filled = (32'(count_r) == DEPTH);
  assign push = i_push & ~filled;
  assign pop = i_pop & o_valid;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] index);
    return (32'(index) == DEPTH - 1) ? '0 : index + PTR_W'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) tail_r <= advance(tail_r);
      if (pop) head_r <= advance(head_r);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Entries are cleared at reset because an idle queue's head still drives
  // o_data, and a port that forwards it must not carry power-up state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) entry_r <= '{default: '0};
    else if (push) entry_r[tail_r] <= i_data;
  end

  assign o_full  = (32'(count_r) >= DEPTH - SPARE);
  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[head_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_push |-> !filled)
  else $error("fth_pe_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_pop |-> o_valid)
  else $error("fth_pe_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
`endif

endmodule
