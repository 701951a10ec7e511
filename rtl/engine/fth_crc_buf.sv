// CRC entry buffer of one frame, oldest entry at index 0.
module fth_crc_buf
  import fth_pkg::*;
#(
    parameter  int unsigned DEPTH   = NODE_MAX + PROG_WORD_ENTRIES,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned TAKE_W  = $clog2(NODE_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic           [PROG_WORD_ENTRIES-1:0] i_push_valid,
    input fth_crc_entry_t [PROG_WORD_ENTRIES-1:0] i_push_entry,

    input logic              i_pop,
    input logic [TAKE_W-1:0] i_pop_count,

    output logic [ COUNT_W-1:0]                  o_count,
    output logic                                 o_pop_pending,
    output logic [NODE_MAX-1:0]                  o_head_check,
    output logic [NODE_MAX-1:0][DCI_CRC_LEN-1:0] o_head_value,
    output logic [NODE_MAX-1:0]                  o_head_error
);

  localparam int unsigned LANES = PROG_WORD_ENTRIES;

  typedef struct packed {
    logic                   parity;  // even over the whole entry
    logic                   check;   // OP_CRC_CHK, else OP_CRC_PAY
    logic [DCI_CRC_LEN-1:0] value;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  function automatic entry_t encode(input fth_op_e op, input logic [DCI_CRC_LEN-1:0] value);
    logic check;
    check = op == OP_CRC_CHK;
    return '{parity: ^{check, value}, check: check, value: value};
  endfunction

  if (DEPTH < NODE_MAX) begin : g_depth_check
    $error("fth_crc_buf: DEPTH must hold a whole leaf");
  end

  entry_t               entry_r       [DEPTH];  // unpacked, so the backdoor can write it
  entry_t [  DEPTH-1:0] entry_held;
  entry_t [  DEPTH-1:0] entry_nxt;
  entry_t [  DEPTH-1:0] shifted;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] count_nxt;
  logic                 pop_pending_r;
  logic   [ TAKE_W-1:0] pop_count_r;
  logic   [ TAKE_W-1:0] take;

  // POP
  // A pop is applied in the cycle after its request, so the shifter selects
  // start at flops instead of at the update handshake. The head holds the old
  // entries for that cycle, and o_pop_pending tells the reader so.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pop_pending_r <= 1'b0;
    else pop_pending_r <= i_pop & ~i_clear;
  end

  always_ff @(posedge i_clk) begin
    if (i_pop) pop_count_r <= i_pop_count;
  end

  assign take = pop_pending_r ? pop_count_r : '0;

  for (genvar k = 0; k < DEPTH; k++) begin : g_held
    assign entry_held[k] = entry_r[k];
  end

  always_comb begin
    shifted = entry_held;
    for (int b = 0; b < TAKE_W; b++) begin
      if (take[b]) shifted = shifted >> (ENTRY_W * (1 << b));
    end
  end

  // PUSH
  // Entries land after the kept ones, in lane order. A clear in the same
  // cycle places the pushed entries at the front instead, as a last step, so
  // the clear stays off the slot arithmetic.
  always_comb begin
    logic [COUNT_W-1:0] slot;
    logic [COUNT_W-1:0] front;
    entry_nxt = shifted;
    slot = count_r - COUNT_W'(take);
    front = '0;
    for (int i = 0; i < LANES; i++) begin
      if (i_push_valid[i]) begin
        if (slot < COUNT_W'(DEPTH)) begin
          entry_nxt[slot] = encode(i_push_entry[i].op, i_push_entry[i].value[DCI_CRC_LEN-1:0]);
        end
        slot = slot + COUNT_W'(1);
      end
    end
    count_nxt = slot;

    if (i_clear) begin
      for (int i = 0; i < LANES; i++) begin
        if (i_push_valid[i]) begin
          entry_nxt[front] = encode(i_push_entry[i].op, i_push_entry[i].value[DCI_CRC_LEN-1:0]);
          front = front + COUNT_W'(1);
        end
      end
      count_nxt = front;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_nxt;
  end

  // Plain always so that the simulation backdoor below may also write the
  // entries. The entries are cleared at reset, although only entries below
  // the count are read, because the mapped write keeps an unknown old value
  // in a gate-level run from X.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DEPTH; k++) entry_r[k] <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) entry_r[k] <= entry_nxt[k];
    end
  end

  // HEAD
  assign o_count = count_r;
  assign o_pop_pending = pop_pending_r;

  for (genvar k = 0; k < NODE_MAX; k++) begin : g_head
    assign o_head_check[k] = entry_r[k].check;
    assign o_head_value[k] = entry_r[k].value;
    assign o_head_error[k] = ^entry_r[k];
  end

`ifndef SYNTHESIS
  // BACKDOOR
  function automatic void flip_bit(input logic [$clog2(DEPTH)-1:0] index,
                                   input logic [$clog2(ENTRY_W)-1:0] bit_index);
    entry_r[index][bit_index] = ~entry_r[index][bit_index];
  endfunction
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_nxt) <= DEPTH);

  a_pop_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && !i_clear |-> !pop_pending_r && 32'(i_pop_count) <= 32'(count_r));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);
`endif

endmodule
