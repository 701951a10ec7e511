// Polar transform d = u G_N as G_64 within a beat and G_(N/64) across two row banks.
module fth_enc_xform
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_enc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_u_valid,
    input logic         [CW_BEAT_W-1:0] i_u,
    input fth_enc_tag_t                 i_u_tag,

    output logic                 o_done_valid,
    output logic [ENC_JOB_W-1:0] o_done_job,
    output logic                 o_done_err,

    input  logic               i_drain_valid,
    input  logic               i_drain_bank,
    input  logic [LOG_N_W-1:0] i_drain_n_log,
    output logic               o_drain_room,
    output logic               o_free_valid,
    output logic               o_free_bank,

    output logic         o_cw_valid,
    input  logic         i_cw_ready,
    output fth_cw_beat_t o_cw,
    output logic         o_busy
);

  typedef logic [CW_BEAT_W-1:0] beat_t;

  // BUTTERFLY WITHIN A BEAT
  function automatic beat_t transform64(input beat_t u);
    beat_t v;
    v = u;
    for (int step = 1; step < CW_BEAT_W; step *= 2) begin
      for (int i = 0; i < CW_BEAT_W; i++) begin
        if ((i & step) == 0) v[i] = v[i] ^ v[i+step];
      end
    end
    return v;
  endfunction

  beat_t v;
  logic  v_parity;

  assign v        = transform64(i_u);
  assign v_parity = ^v;

  // ROW BANKS
  // Output row r collects the transformed input rows whose index covers r
  // bitwise. Rows arrive in ascending order, so row r is first written by
  // input row r itself, and that write replaces whatever the bank held.
  // Each row keeps the parity of what was added to it.
  // The banks are cleared at reset although every row is written before
  // it is read. Synthesis may build the replacing write from the row's old
  // value, and the completion check then reads X in a run from X.
  beat_t [BANKS-1:0][ROWS-1:0] row_r;
  logic  [BANKS-1:0][ROWS-1:0] parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r    <= '0;
      parity_r <= '0;
    end else if (i_u_valid) begin
      for (int r = 0; r < ROWS; r++) begin
        if (ROW_W'(r) == i_u_tag.row) begin
          row_r[i_u_tag.bank][r]    <= v;
          parity_r[i_u_tag.bank][r] <= v_parity;
        end else if ((ROW_W'(r) & i_u_tag.row) == ROW_W'(r)) begin
          row_r[i_u_tag.bank][r]    <= row_r[i_u_tag.bank][r] ^ v;
          parity_r[i_u_tag.bank][r] <= parity_r[i_u_tag.bank][r] ^ v_parity;
        end
      end
    end
  end

  // COMPLETION CHECK
  logic                 check_r;
  logic                 check_bank_r;
  logic [ENC_JOB_W-1:0] check_job_r;
  logic [      ROW_W:0] check_rows_r;
  logic                 check_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_r <= 1'b0;
    else check_r <= i_u_valid & i_u_tag.last;
  end

  always_ff @(posedge i_clk) begin
    if (i_u_valid && i_u_tag.last) begin
      check_bank_r <= i_u_tag.bank;
      check_job_r  <= i_u_tag.job;
      check_rows_r <= rows_of(i_u_tag.n_log);
    end
  end

  always_comb begin
    check_err = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      if ((ROW_W + 1)'(r) < check_rows_r) begin
        check_err |= (^row_r[check_bank_r][r]) != parity_r[check_bank_r][r];
      end
    end
  end

  assign o_done_valid = check_r;
  assign o_done_job   = check_job_r;
  assign o_done_err   = check_err;

  // DRAIN
  logic                     active_r;
  logic                     active_bank_r;
  logic         [ROW_W-1:0] active_row_r;
  logic         [  ROW_W:0] active_rows_r;
  logic                     pend_r;
  logic                     pend_bank_r;
  logic         [  ROW_W:0] pend_rows_r;
  logic                     cw_valid_r;
  fth_cw_beat_t             cw_r;
  logic                     load;
  logic                     finish;
  logic         [  ROW_W:0] drain_rows;

  assign drain_rows = rows_of(i_drain_n_log);
  assign load       = ~cw_valid_r | i_cw_ready;
  assign finish     = load & active_r & ((ROW_W + 1)'(active_row_r) == active_rows_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      pend_r     <= 1'b0;
      cw_valid_r <= 1'b0;
    end else begin
      if (load) cw_valid_r <= active_r;

      if (finish) begin
        active_r <= pend_r | i_drain_valid;
        pend_r   <= pend_r & i_drain_valid;
      end else if (i_drain_valid) begin
        if (active_r) pend_r <= 1'b1;
        else active_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && active_r) begin
      cw_r.data    <= row_r[active_bank_r][active_row_r];
      cw_r.last    <= finish;
      active_row_r <= active_row_r + 1'b1;
    end

    if (finish) begin
      active_row_r  <= '0;
      active_bank_r <= pend_r ? pend_bank_r : i_drain_bank;
      active_rows_r <= pend_r ? pend_rows_r : drain_rows;
      pend_bank_r   <= i_drain_bank;
      pend_rows_r   <= drain_rows;
    end else if (i_drain_valid) begin
      if (active_r) begin
        pend_bank_r <= i_drain_bank;
        pend_rows_r <= drain_rows;
      end else begin
        active_row_r  <= '0;
        active_bank_r <= i_drain_bank;
        active_rows_r <= drain_rows;
      end
    end
  end

  assign o_drain_room = ~pend_r;
  assign o_free_valid = finish;
  assign o_free_bank  = active_bank_r;
  assign o_cw_valid   = cw_valid_r & i_rst_n;
  assign o_cw         = cw_r;
  assign o_busy       = active_r | pend_r | cw_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_valid && !i_cw_ready |=> o_cw_valid && $stable(
      o_cw
  ))
  else $error("fth_enc_xform: codeword beat dropped or changed while stalled");

  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_valid |-> !pend_r || finish)
  else $error("fth_enc_xform: drain request with the queue full");

  a_drain_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_u_valid && active_r |-> i_u_tag.bank != active_bank_r)
  else $error("fth_enc_xform: bank written while it drains");

  a_pend_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && pend_r |-> active_bank_r != pend_bank_r)
  else $error("fth_enc_xform: one bank queued twice");
`endif

endmodule
