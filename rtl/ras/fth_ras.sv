// Scrub timer, frame watchdogs, engine restarts and quarantine.
module fth_ras
  import fth_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter int unsigned SCRUB_CYCLES = 2048  // deepest RAM wrapper, in words
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_scrub_busy,

    // Settings
    input logic [NUM_ENGINES-1:0] i_engine_en,
    input logic [            7:0] i_restart_limit,
    input logic [            7:0] i_good_clear,
    input logic [           15:0] i_wdog_base,
    input logic [            7:0] i_wdog_scale,

    // Engine state
    input logic            [NUM_ENGINES-1:0][NUM_FRAMES-1:0] i_frame_busy,
    input fth_frame_info_t [NUM_ENGINES-1:0][NUM_FRAMES-1:0] i_frame_info,
    input logic            [NUM_ENGINES-1:0]                 i_res_valid,
    input logic            [NUM_ENGINES-1:0]                 i_res_ready,
    input fth_result_t     [NUM_ENGINES-1:0]                 i_res,

    // Restarts
    output logic [NUM_ENGINES-1:0]              o_restart_valid,
    output logic [NUM_ENGINES-1:0][FRAME_W-1:0] o_restart_frame,
    input  logic [NUM_ENGINES-1:0]              i_restart_busy,

    // Engine status and counter events
    output logic [NUM_ENGINES-1:0] o_engine_quar,
    output logic [NUM_ENGINES-1:0] o_engine_hold,
    output logic [NUM_ENGINES-1:0] o_wdog_event,
    output logic [NUM_ENGINES-1:0] o_restart_event
);

  localparam int unsigned SCRUB_W = $clog2(SCRUB_CYCLES + 1);
  localparam int unsigned LIMIT_W = 16 + 1 + 8;  // base plus scale shifted by up to 15
  localparam int unsigned RESTART_CNT_W = 9;  // one past the largest RESTART_LIMIT
  localparam int unsigned STREAK_W = 8;

  // SCRUB TIMER
  logic               scrub_busy_r;
  logic [SCRUB_W-1:0] scrub_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_busy_r  <= 1'b1;
      scrub_count_r <= '0;
    end else if (scrub_busy_r) begin
      scrub_count_r <= scrub_count_r + 1'b1;
      if (32'(scrub_count_r) == SCRUB_CYCLES - 1) scrub_busy_r <= 1'b0;
    end
  end

  assign o_scrub_busy = scrub_busy_r;

  // WATCHDOGS
  // The limit is registered from the frame information, so it is good from
  // the second busy cycle on. A frame stops expiring once its result is
  // offered, taken or not. fth_pe holds back a result of the named frame that
  // first shows in the pulse cycle, so a pulsed frame always fails.
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0][LIMIT_W-1:0] elapsed_r;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0][LIMIT_W-1:0] limit_r;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0]              fired_r;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0]              offered;
  logic [NUM_ENGINES-1:0][NUM_FRAMES-1:0]              hit;
  logic [NUM_ENGINES-1:0]                              restarting_r;
  logic [NUM_ENGINES-1:0]                              pulse_r;
  logic [NUM_ENGINES-1:0][   FRAME_W-1:0]              pulse_frame_r;
  logic [NUM_ENGINES-1:0]                              expire;
  logic [NUM_ENGINES-1:0][   FRAME_W-1:0]              expire_frame;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
      logic [LIMIT_W-1:0] next_elapsed;

      assign next_elapsed = elapsed_r[e][f] + 1'b1;
      assign offered[e][f] = i_res_valid[e] &
          (i_res[e].slot == i_frame_info[e][f].slot) & (i_res[e].hyp == i_frame_info[e][f].hyp);
      assign hit[e][f] = i_frame_busy[e][f] & ~offered[e][f] & ~fired_r[e][f] &
          (elapsed_r[e][f] != '0) & (next_elapsed >= limit_r[e][f]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          elapsed_r[e][f] <= '0;
          fired_r[e][f]   <= 1'b0;
        end else if (!i_frame_busy[e][f]) begin
          elapsed_r[e][f] <= '0;
          fired_r[e][f]   <= 1'b0;
        end else begin
          if (next_elapsed != '0) elapsed_r[e][f] <= next_elapsed;
          if (pulse_r[e] && pulse_frame_r[e] == FRAME_W'(f)) fired_r[e][f] <= 1'b1;
        end
      end

      always_ff @(posedge i_clk) begin
        limit_r[e][f] <= LIMIT_W'(i_wdog_base) +
            (LIMIT_W'(i_wdog_scale) << i_frame_info[e][f].n_log);
      end
    end

    // One restart at a time per engine. When both frames expire together the
    // lower one is named and the other comes back as a requeue.
    assign expire[e] = (|hit[e]) & ~pulse_r[e] & ~restarting_r[e] & ~i_restart_busy[e];
    assign expire_frame[e] = hit[e][0] ? FRAME_W'(0) : FRAME_W'(1);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pulse_r[e]       <= 1'b0;
        pulse_frame_r[e] <= '0;
        restarting_r[e]  <= 1'b0;
      end else begin
        pulse_r[e] <= expire[e];
        if (expire[e]) pulse_frame_r[e] <= expire_frame[e];
        restarting_r[e] <= pulse_r[e] | (restarting_r[e] & i_restart_busy[e]);
      end
    end
  end

  assign o_restart_valid = pulse_r;
  assign o_restart_frame = pulse_frame_r;
  assign o_wdog_event    = pulse_r;
  assign o_restart_event = pulse_r;

  // RESTART COUNTS AND GOOD STREAKS
  logic [NUM_ENGINES-1:0][RESTART_CNT_W-1:0] restarts_r;
  logic [NUM_ENGINES-1:0][     STREAK_W-1:0] streak_r;
  logic [NUM_ENGINES-1:0]                    good;
  logic [NUM_ENGINES-1:0]                    other;
  logic [NUM_ENGINES-1:0]                    engine_en_r;
  logic [NUM_ENGINES-1:0]                    reenable;
  logic [NUM_ENGINES-1:0]                    over_limit;
  logic [NUM_ENGINES-1:0]                    quar_r;
  logic [NUM_ENGINES-1:0]                    quar_set;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_count
    logic [RESTART_CNT_W-1:0] restarts_inc;
    logic [     STREAK_W-1:0] streak_inc;

    assign good[e] = i_res_valid[e] & i_res_ready[e] & ~i_res[e].requeue &
        (i_res[e].code inside {HYP_DETECTED, HYP_CRC_FAIL, HYP_EARLY_STOP, HYP_THRESHOLD});
    assign other[e] = i_res_valid[e] & i_res_ready[e] & ~good[e];
    assign reenable[e] = i_engine_en[e] & ~engine_en_r[e];
    assign restarts_inc = (&restarts_r[e]) ? restarts_r[e] : restarts_r[e] + 1'b1;
    assign streak_inc = (&streak_r[e]) ? streak_r[e] : streak_r[e] + 1'b1;
    assign over_limit[e] = pulse_r[e] & ~reenable[e] &
        (restarts_inc > RESTART_CNT_W'(i_restart_limit));

    // A GOOD_CLEAR of 0 acts as 1.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        restarts_r[e] <= '0;
        streak_r[e]   <= '0;
      end else if (reenable[e]) begin
        restarts_r[e] <= '0;
        streak_r[e]   <= '0;
      end else if (pulse_r[e]) begin
        restarts_r[e] <= restarts_inc;
        streak_r[e]   <= '0;
      end else if (good[e] && 32'(streak_inc) >= 32'(i_good_clear)) begin
        restarts_r[e] <= '0;
        streak_r[e]   <= '0;
      end else if (good[e]) begin
        streak_r[e] <= streak_inc;
      end else if (other[e]) begin
        streak_r[e] <= '0;
      end
    end
  end

  // QUARANTINE
  // Engines over the limit are taken in index order, and each only while
  // another enabled engine stays out of quarantine.
  always_comb begin
    logic [NUM_ENGINES-1:0] working;
    working  = i_engine_en & ~quar_r;
    quar_set = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      logic [NUM_ENGINES-1:0] others;
      others = working & ~(NUM_ENGINES'(1) << e);
      if (over_limit[e] && !quar_r[e] && others != '0) begin
        quar_set[e] = 1'b1;
        working[e]  = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_en_r <= '1;
      quar_r      <= '0;
    end else begin
      engine_en_r <= i_engine_en;
      quar_r      <= (quar_r & ~reenable) | quar_set;
    end
  end

  assign o_engine_quar = quar_r;
  assign o_engine_hold = quar_r | pulse_r | restarting_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_check
    a_restart_names_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_valid[e] |-> i_frame_busy[e][o_restart_frame[e]])
    else $error("fth_ras: engine %0d restart names an idle frame", e);

    a_restart_not_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_valid[e] |-> !i_restart_busy[e])
    else $error("fth_ras: engine %0d restart while restarting", e);

    a_restart_acknowledged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_restart_valid[e] |=> i_restart_busy[e])
    else $error("fth_ras: engine %0d did not start its restart", e);

    a_hold_in_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_restart_busy[e] |-> o_engine_hold[e]);
  end

  a_last_engine_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quar_set != '0 |-> (i_engine_en & ~quar_r & ~quar_set) != '0)
  else $error("fth_ras: quarantine of the last working engine");
`endif

endmodule
