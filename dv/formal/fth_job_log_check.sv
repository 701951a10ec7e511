module fth_job_log_check
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_slog_valid,
    input fth_status_t                  i_slog_status,
    input logic                         i_space,
    input logic                         i_push,
    input fth_log_entry_t               i_push_entry,
    input logic           [COUNT_W-1:0] i_count,
    input logic                         i_hold,
    input fth_status_t                  i_hold_status
);

  // STATUSES OFFERED AND LOGGED
  logic              status_push;
  logic        [3:0] offered_r;
  logic        [3:0] logged_r;
  fth_status_t       held_r;  // the status that went into the holding register

  assign status_push = i_push && i_push_entry.word.kind == LOG_STATUS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r <= '0;
      logged_r  <= '0;
    end else begin
      offered_r <= offered_r + 4'(i_slog_valid);
      logged_r  <= logged_r + 4'(status_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_slog_valid && !i_space) held_r <= i_slog_status;
  end

  fth_log_word_t status_word;
  logic          taken_whole;  // a new failed status is logged as offered
  logic          hold_first;  // a held status moves in at the first free entry

  assign status_word = '{kind: LOG_STATUS, default: '0};

  assign taken_whole = !i_space ||
      (status_push && i_push_entry.status == i_slog_status && i_push_entry.word == status_word);
  assign hold_first  = !i_space ||
      (status_push && i_push_entry.status == held_r && i_push_entry.word == status_word);

`ifdef FORMAL
`ifdef FTH_JOB_LOG
  a_status_accepted :
  assert property (@(posedge i_clk) !i_rst_n || !i_slog_valid || !i_hold);
  a_status_logged :
  assert property (@(posedge i_clk) !i_rst_n || !i_slog_valid || taken_whole);
  a_hold_kept :
  assert property (@(posedge i_clk) !i_rst_n || !i_hold || i_hold_status == held_r);
  a_hold_first :
  assert property (@(posedge i_clk) !i_rst_n || !i_hold || hold_first);
  a_hold_full :
  assert property (@(posedge i_clk) !i_rst_n || !i_hold || i_count == COUNT_W'(DEPTH));
  a_none_dropped :
  assert property (@(posedge i_clk) !i_rst_n || offered_r == logged_r + 4'(i_hold));
`endif
`else
  a_status_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slog_valid |-> !i_hold)
  else $error("fth_job_log_check: failed status offered over a held one");

  a_status_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slog_valid |-> taken_whole)
  else $error("fth_job_log_check: failed status not logged whole with room in the log");

  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> i_hold_status == held_r);

  a_hold_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> hold_first)
  else $error("fth_job_log_check: held status passed over at a free entry");

  a_hold_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> i_count == COUNT_W'(DEPTH));

  a_none_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offered_r == logged_r + 4'(i_hold))
  else $error("fth_job_log_check: %0d failed statuses offered, %0d logged", offered_r, logged_r);
`endif

endmodule
