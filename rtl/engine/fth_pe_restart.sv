// Engine restart: datapath reset, scrub wait, settled handshakes and restart results.
module fth_pe_restart
  import fth_pkg::*;
#(
    parameter int unsigned SCRUB_CYCLES = 32  // deepest RAM wrapper of the engine
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_restart_valid,
    input  logic [FRAME_W-1:0] i_restart_frame,
    output logic               o_restart_busy,
    output logic               o_dp_rst_n,       // local reset of the datapath

    // Datapath state
    input logic          [NUM_FRAMES-1:0] i_busy,
    input fth_dispatch_t [NUM_FRAMES-1:0] i_disp,
    input logic          [NUM_FRAMES-1:0] i_prog_pending,    // request not yet granted
    input logic          [NUM_FRAMES-1:0] i_prog_grant,
    input logic          [NUM_FRAMES-1:0] i_prog_streaming,
    input logic          [NUM_FRAMES-1:0] i_cancel_pending,
    input logic                           i_load_busy,       // beats still to come
    input logic          [   FRAME_W-1:0] i_res_frame,

    // Datapath side of the engine ports
    input  logic                           i_dp_disp_ready,
    output logic                           o_dp_disp_valid,
    input  logic                           i_dp_load_req_valid,
    input  fth_load_req_t                  i_dp_load_req,
    output logic                           o_dp_load_req_ready,
    output logic                           o_dp_load_valid,
    input  logic                           i_dp_prog_req_valid,
    input  fth_prog_req_t                  i_dp_prog_req,
    output logic                           o_dp_prog_req_ready,
    input  logic          [NUM_FRAMES-1:0] i_dp_prog_ready,
    output logic                           o_dp_prog_valid,
    input  logic                           i_dp_cancel_valid,
    input  logic          [   FRAME_W-1:0] i_dp_cancel_frame,
    input  logic                           i_dp_res_valid,
    input  fth_result_t                    i_dp_res,
    output logic                           o_dp_res_ready,
    output logic                           o_dp_flush_valid,

    // Engine ports
    input  logic                              i_disp_valid,
    output logic                              o_disp_ready,
    output logic                              o_load_req_valid,
    input  logic                              i_load_req_ready,
    output fth_load_req_t                     o_load_req,
    input  logic                              i_load_valid,
    input  logic                              i_load_last,
    output logic                              o_prog_req_valid,
    input  logic                              i_prog_req_ready,
    output fth_prog_req_t                     o_prog_req,
    input  logic                              i_prog_valid,
    input  logic            [    FRAME_W-1:0] i_prog_frame,
    input  logic            [PROG_WORD_W-1:0] i_prog_data,
    input  logic                              i_prog_err,
    output logic            [ NUM_FRAMES-1:0] o_prog_ready,
    output logic                              o_prog_cancel_valid,
    output logic            [    FRAME_W-1:0] o_prog_cancel_frame,
    output logic                              o_res_valid,
    input  logic                              i_res_ready,
    output fth_result_t                       o_res,
    input  logic                              i_flush_valid,
    output logic            [ NUM_FRAMES-1:0] o_frame_busy,
    output fth_frame_info_t [ NUM_FRAMES-1:0] o_frame_info
);

  localparam int unsigned SCRUB_W = $clog2(SCRUB_CYCLES + 2);

  logic restart_busy_r;
  logic dp_reset_r;
  logic [SCRUB_W-1:0] scrub_left_r;
  logic hold;

  // Dispatches stop in the pulse cycle, so the state taken below is whole.
  assign hold = restart_busy_r | i_restart_valid;

  // STATE AT THE PULSE
  // Everything the ports still owe is worked out from the pulse cycle
  // including its own handshakes, because the datapath is reset in the cycle
  // after.
  logic                  res_wait_r;  // on the port and not taken at the last edge
  logic                  res_withheld;
  logic                  res_shown;
  logic                  res_shown_held;
  logic [NUM_FRAMES-1:0] ending;
  logic [NUM_FRAMES-1:0] owes_result;
  logic [NUM_FRAMES-1:0] stream_open;
  logic [NUM_FRAMES-1:0] owes_cancel;
  logic [NUM_FRAMES-1:0] owes_request;
  logic                  word_ends;

  always_comb begin
    word_ends = 1'b0;
    for (int e = 0; e < PROG_WORD_ENTRIES; e++) begin
      if (i_prog_data[e*PROG_ENTRY_W+PROG_ENTRY_W-4+:4] == OP_END) word_ends = 1'b1;
    end
  end

  // Keep a result of the named frame off the port when it first shows in the
  // pulse cycle, so the frame fails with HYP_ENGINE_ERROR like the expiry that
  // fth_ras has already counted. A result that was waiting must stay, and it
  // stands.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) res_wait_r <= 1'b0;
    else res_wait_r <= o_res_valid & ~i_res_ready;
  end

  assign res_withheld = i_restart_valid & ~res_wait_r & (i_res_frame == i_restart_frame);
  assign res_shown = i_dp_res_valid & ~res_withheld;
  assign res_shown_held = res_shown & ~i_res_ready;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_pulse
    logic word_end_taken;

    assign ending[f] = res_shown & i_res_ready & (i_res_frame == FRAME_W'(f));
    assign owes_result[f] = i_busy[f] & ~ending[f] &
        ~(res_shown_held & (i_res_frame == FRAME_W'(f)));
    assign word_end_taken = i_prog_valid & i_dp_prog_ready[f] & (i_prog_frame == FRAME_W'(f)) &
        word_ends & ~i_prog_err;
    assign stream_open[f] = i_prog_streaming[f] & ~word_end_taken;
    assign owes_cancel[f] = (i_cancel_pending[f] &
                             ~(i_dp_cancel_valid & (i_dp_cancel_frame == FRAME_W'(f)))) |
        stream_open[f] | i_prog_grant[f];
    assign owes_request[f] = i_prog_pending[f] & ~i_prog_grant[f];
  end

  // RESTART STATE
  logic [NUM_FRAMES-1:0] res_owed_r;
  logic [NUM_FRAMES-1:0] res_error_r;  // HYP_ENGINE_ERROR, otherwise a requeue
  fth_dispatch_t [NUM_FRAMES-1:0] disp_r;
  logic res_held_r;
  logic [FRAME_W-1:0] res_held_frame_r;
  fth_result_t res_held_data_r;
  logic [NUM_FRAMES-1:0] req_owed_r;
  logic [NUM_FRAMES-1:0] cancel_owed_r;
  logic req_lock_r;
  logic [FRAME_W-1:0] req_lock_frame_r;
  logic load_shown_r;
  fth_load_req_t load_req_r;
  logic load_drop_r;

  // Results
  logic [FRAME_W-1:0] res_pick;
  logic res_taken;
  fth_result_t restart_res;

  assign res_pick  = res_owed_r[0] ? FRAME_W'(0) : FRAME_W'(1);
  assign res_taken = restart_busy_r & o_res_valid & i_res_ready;

  always_comb begin
    restart_res      = '0;
    restart_res.slot = disp_r[res_pick].slot;
    restart_res.hyp  = disp_r[res_pick].hyp;
    restart_res.k    = disp_r[res_pick].k;
    if (res_error_r[res_pick]) begin
      restart_res.code = HYP_ENGINE_ERROR;
    end else begin
      restart_res.code    = HYP_ABORTED;
      restart_res.requeue = 1'b1;
    end
  end

  // Program requests: a request shown before the pulse keeps its frame.
  logic [FRAME_W-1:0] req_pick;
  logic req_grant;
  logic [FRAME_W-1:0] cancel_pick;

  assign req_pick = req_lock_r ? req_lock_frame_r : (req_owed_r[0] ? FRAME_W'(0) : FRAME_W'(1));
  assign req_grant = restart_busy_r & o_prog_req_valid & i_prog_req_ready;
  assign cancel_pick = cancel_owed_r[0] ? FRAME_W'(0) : FRAME_W'(1);

  logic settled;
  assign settled = (scrub_left_r == '0) & ~(|res_owed_r) & ~res_held_r & ~(|req_owed_r) &
      ~(|cancel_owed_r) & ~load_shown_r & ~load_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_busy_r   <= 1'b0;
      dp_reset_r       <= 1'b0;
      scrub_left_r     <= SCRUB_W'(SCRUB_CYCLES);
      res_owed_r       <= '0;
      res_error_r      <= '0;
      res_held_r       <= 1'b0;
      res_held_frame_r <= '0;
      req_owed_r       <= '0;
      cancel_owed_r    <= '0;
      req_lock_r       <= 1'b0;
      req_lock_frame_r <= '0;
      load_shown_r     <= 1'b0;
      load_drop_r      <= 1'b0;
    end else if (i_restart_valid && !restart_busy_r) begin
      restart_busy_r <= 1'b1;
      dp_reset_r     <= 1'b1;
      scrub_left_r   <= SCRUB_W'(SCRUB_CYCLES + 1);
      res_owed_r     <= owes_result;
      for (int f = 0; f < NUM_FRAMES; f++) res_error_r[f] <= (i_restart_frame == FRAME_W'(f));
      res_held_r <= res_shown_held;
      res_held_frame_r <= i_res_frame;
      req_owed_r <= owes_request;
      cancel_owed_r <= owes_cancel;
      req_lock_r <= i_dp_prog_req_valid & ~i_prog_req_ready;
      req_lock_frame_r <= i_dp_prog_req.frame;
      load_shown_r <= i_dp_load_req_valid & ~i_load_req_ready;
      load_drop_r      <= (i_load_busy & ~(i_load_valid & i_load_last)) |
          (i_dp_load_req_valid & i_load_req_ready);
    end else begin
      dp_reset_r <= 1'b0;
      if (scrub_left_r != '0) scrub_left_r <= scrub_left_r - 1'b1;

      // Results, the held one first
      if (res_taken) begin
        if (res_held_r) res_held_r <= 1'b0;
        else res_owed_r[res_pick] <= 1'b0;
      end

      // Program requests are granted, then cancelled in the next cycle.
      if (restart_busy_r) begin
        req_lock_r       <= o_prog_req_valid & ~i_prog_req_ready;
        req_lock_frame_r <= req_pick;
      end
      if (req_grant) begin
        req_owed_r[req_pick]    <= 1'b0;
        cancel_owed_r[req_pick] <= 1'b1;
      end
      if (restart_busy_r && o_prog_cancel_valid) cancel_owed_r[cancel_pick] <= 1'b0;

      // A load once shown is held until taken, and its beats are dropped.
      if (restart_busy_r && load_shown_r && i_load_req_ready) begin
        load_shown_r <= 1'b0;
        load_drop_r  <= 1'b1;
      end else if (load_drop_r && i_load_valid && i_load_last) begin
        load_drop_r <= 1'b0;
      end

      if (restart_busy_r && settled) restart_busy_r <= 1'b0;
    end
  end

  // The held result and the request payloads keep their pulse-cycle values.
  always_ff @(posedge i_clk) begin
    if (i_restart_valid && !restart_busy_r) begin
      disp_r          <= i_disp;
      res_held_data_r <= i_dp_res;
      load_req_r      <= i_dp_load_req;
    end
  end

  // PORT MUX
  assign o_disp_ready        = i_dp_disp_ready & ~hold & (scrub_left_r == '0);
  assign o_dp_disp_valid     = i_disp_valid & o_disp_ready;
  assign o_dp_load_req_ready = i_load_req_ready & ~restart_busy_r;
  assign o_dp_load_valid     = i_load_valid & ~restart_busy_r;
  assign o_dp_prog_req_ready = i_prog_req_ready & ~restart_busy_r;
  assign o_dp_prog_valid     = i_prog_valid & ~restart_busy_r;
  assign o_dp_res_ready      = i_res_ready & ~restart_busy_r & ~res_withheld;
  assign o_dp_flush_valid    = i_flush_valid & ~restart_busy_r;

  always_comb begin
    if (restart_busy_r) begin
      o_load_req_valid    = load_shown_r;
      o_load_req          = load_req_r;
      o_prog_req_valid    = |req_owed_r;
      o_prog_req.frame    = req_pick;
      o_prog_req.prog     = disp_r[req_pick].prog;
      o_prog_ready        = '0;
      o_prog_cancel_valid = |cancel_owed_r;
      o_prog_cancel_frame = cancel_pick;
      o_res_valid         = res_held_r | (|res_owed_r);
      o_res               = res_held_r ? res_held_data_r : restart_res;
      for (int f = 0; f < NUM_FRAMES; f++) begin
        o_frame_busy[f] = res_owed_r[f] | (res_held_r & (res_held_frame_r == FRAME_W'(f)));
      end
    end else begin
      o_load_req_valid    = i_dp_load_req_valid;
      o_load_req          = i_dp_load_req;
      o_prog_req_valid    = i_dp_prog_req_valid;
      o_prog_req          = i_dp_prog_req;
      o_prog_ready        = i_dp_prog_ready;
      o_prog_cancel_valid = i_dp_cancel_valid;
      o_prog_cancel_frame = i_dp_cancel_frame;
      o_res_valid         = res_shown;
      o_res               = i_dp_res;
      o_frame_busy        = i_busy;
    end
  end

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_info
    assign o_frame_info[f].slot  = restart_busy_r ? disp_r[f].slot : i_disp[f].slot;
    assign o_frame_info[f].hyp   = restart_busy_r ? disp_r[f].hyp : i_disp[f].hyp;
    assign o_frame_info[f].n_log = restart_busy_r ? disp_r[f].n_log : i_disp[f].n_log;
  end

  assign o_restart_busy = restart_busy_r;
  assign o_dp_rst_n     = i_rst_n & ~dp_reset_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_pulse_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart_valid |-> !restart_busy_r)
  else $error("fth_pe: restart pulse while restarting");

  a_pulse_names_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid |-> i_busy[i_restart_frame])
  else $error("fth_pe: restart names an idle frame");

  a_request_before_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid && !restart_busy_r |-> (owes_request & owes_cancel) == '0)
  else $error("fth_pe: restart owes a cancel and a request for one frame");

  a_cancel_not_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_busy_r && o_prog_cancel_valid |->
      !(o_prog_req_valid && o_prog_req.frame == o_prog_cancel_frame));

  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ));

  a_load_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_req_valid && !i_load_req_ready |=> o_load_req_valid && $stable(
      o_load_req
  ));

  a_prog_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prog_req_valid && !i_prog_req_ready |=> o_prog_req_valid && $stable(
      o_prog_req
  ));

  a_named_result_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart_valid && o_res_valid && i_res_ready |-> i_res_frame != i_restart_frame || res_wait_r)
  else $error("fth_pe: the named frame's result left in the pulse cycle");

  a_no_words_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_busy_r |-> o_prog_ready == '0);

  a_dispatch_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_busy_r |-> !o_disp_ready);
`endif

endmodule
