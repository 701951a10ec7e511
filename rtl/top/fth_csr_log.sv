// Error log FIFO with its holding register for a failed status write.
module fth_csr_log
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter  int unsigned PORTS   = 4,
    localparam int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic          [PORTS-1:0] i_log_valid,
    output logic          [PORTS-1:0] o_log_ready,
    input  fth_log_word_t [PORTS-1:0] i_log_word,

    input  logic        i_slog_valid,
    input  fth_status_t i_slog_status,
    output logic        o_hold_busy,

    input logic i_pop,

    output logic           [COUNT_W-1:0] o_count,
    output fth_log_entry_t               o_head,
    output logic                         o_push,
    output logic                         o_drop,
    output logic                         o_err_corr,
    output logic                         o_err_uncorr
);

  localparam int unsigned ENTRY_W = $bits(fth_log_entry_t);
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  logic           [COUNT_W-1:0] count_r;
  logic           [  PTR_W-1:0] rd_ptr_r;
  logic           [  PTR_W-1:0] wr_ptr_r;
  logic                         hold_r;
  fth_status_t                  hold_status_r;
  fth_log_entry_t               head_r;
  fth_log_entry_t               head_now;
  logic           [ PORT_W-1:0] rr_ptr_r;

  logic                         pop;
  logic                         space;
  logic                         hold_move;
  logic                         slog_push;
  logic                         slog_hold;
  logic                         port_slot;
  logic           [  PORTS-1:0] grant;
  logic                         port_take;
  logic           [ PORT_W-1:0] grant_index;
  logic                         push;
  fth_log_entry_t               push_entry;
  logic           [COUNT_W-1:0] count_after_pop;
  logic                         head_read;
  logic           [  PTR_W-1:0] head_addr;
  logic           [ENTRY_W-1:0] ram_rdata;
  logic                         ram_rvalid;

  // SPACE
  // A pop frees its slot in the same cycle, so a held status moves in at the
  // pop that makes room for it.
  assign pop             = i_pop & (count_r != '0);
  assign space           = (count_r != COUNT_W'(DEPTH)) | pop;
  assign count_after_pop = count_r - COUNT_W'(pop);

  // SOURCES
  // A held status goes first, then a new failed status, then the error ports
  // in turn. A port entry that meets a full log is accepted and dropped.
  assign hold_move       = hold_r & space;
  assign slog_push       = i_slog_valid & ~hold_r & space;
  assign slog_hold       = i_slog_valid & ~hold_r & ~space;
  assign port_slot       = ~hold_move & ~slog_push;

  always_comb begin
    grant       = '0;
    grant_index = '0;
    port_take   = 1'b0;
    for (int k = 0; k < PORTS; k++) begin
      int index;
      index = int'(rr_ptr_r) + k;
      if (index >= PORTS) index -= PORTS;
      if (!port_take && i_log_valid[index] && port_slot) begin
        grant[index] = 1'b1;
        grant_index  = PORT_W'(index);
        port_take    = 1'b1;
      end
    end
  end

  assign o_log_ready = grant;
  assign o_drop      = port_take & ~space;

  always_comb begin
    push       = 1'b0;
    push_entry = '0;
    if (hold_move) begin
      push              = 1'b1;
      push_entry.status = hold_status_r;
      push_entry.word   = '{kind: LOG_STATUS, default: '0};
    end else if (slog_push) begin
      push              = 1'b1;
      push_entry.status = i_slog_status;
      push_entry.word   = '{kind: LOG_STATUS, default: '0};
    end else if (port_take && space) begin
      push            = 1'b1;
      push_entry.word = i_log_word[grant_index];
    end
  end

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      hold_r   <= 1'b0;
      rr_ptr_r <= '0;
    end else begin
      count_r <= count_after_pop + COUNT_W'(push);
      if (pop) rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      if (push) wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      if (slog_hold) hold_r <= 1'b1;
      else if (hold_move) hold_r <= 1'b0;
      if (port_take) rr_ptr_r <= (32'(grant_index) == PORTS - 1) ? '0 : grant_index + PORT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (slog_hold) hold_status_r <= i_slog_status;
  end

  // STORAGE
  // The head entry is kept in a register for the APB read. After a pop the
  // next head is read from the RAM, unless the only entry left is the one
  // written in the same cycle, which is taken directly.
  assign head_read = pop & (count_after_pop != '0);
  assign head_addr = rd_ptr_r + PTR_W'(1);

  fth_ram_1r1w #(
      .WORDS (DEPTH),
      .DATA_W(ENTRY_W)
  ) u_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (head_read),
      .i_raddr     (head_addr),
      .i_we        (push),
      .i_waddr     (wr_ptr_r),
      .i_wdata     (push_entry),
      .o_rdata     (ram_rdata),
      .o_rvalid    (ram_rvalid),
      .o_err_corr  (o_err_corr),
      .o_err_uncorr(o_err_uncorr)
  );

  always_ff @(posedge i_clk) begin
    if (push && count_after_pop == '0) head_r <= push_entry;
    else if (ram_rvalid) head_r <= ram_rdata;
  end

  // The APB read samples the head a cycle before its access phase. For a
  // read right after a pop, head_r is still the popped entry in that cycle,
  // so the RAM data on its way to head_r is taken instead.
  assign head_now = ram_rvalid ? ram_rdata : head_r;

  // OUTPUTS
  assign o_count     = count_r;
  assign o_hold_busy = hold_r;
  assign o_head      = (count_r != '0) ? head_now : '0;
  assign o_push      = push;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_ptr_r == PTR_W'(32'(rd_ptr_r) + 32'(count_r)));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> space);

  a_hold_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> count_r == COUNT_W'(DEPTH));

  a_slog_not_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slog_valid |-> !hold_r)
  else $error("fth_csr_log: failed status offered while the holding register is busy");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_port_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_log_valid != '0) && port_slot |-> port_take);
`endif

endmodule
