// Unit testbench of fth_ras against four behavioural two-frame engines.
module tb_ras;
  import fth_pkg::*;

  localparam int SCRUB_CYCLES = 2048;
  localparam int ENGINE_SCRUB = 34;  // cycles an engine model stays restart-busy at least
  localparam int HANG = -1;

  typedef enum int {
    RES_NONE,
    RES_OWN,
    RES_ENGINE_ERROR,
    RES_REQUEUE
  } res_kind_e;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic                                              scrub_busy;
  logic            [MAX_ENGINES-1:0]                 engine_en;
  logic            [            7:0]                 restart_limit;
  logic            [            7:0]                 good_clear;
  logic            [           15:0]                 wdog_base;
  logic            [            7:0]                 wdog_scale;
  logic            [MAX_ENGINES-1:0][NUM_FRAMES-1:0] frame_busy;
  fth_frame_info_t [MAX_ENGINES-1:0][NUM_FRAMES-1:0] frame_info;
  logic            [MAX_ENGINES-1:0]                 res_valid;
  logic            [MAX_ENGINES-1:0]                 res_ready;
  fth_result_t     [MAX_ENGINES-1:0]                 res;
  logic            [MAX_ENGINES-1:0][NUM_FRAMES-1:0] frame_busy_in;
  fth_frame_info_t [MAX_ENGINES-1:0][NUM_FRAMES-1:0] frame_info_in;
  logic            [MAX_ENGINES-1:0]                 res_valid_in;
  logic            [MAX_ENGINES-1:0]                 res_ready_in;
  fth_result_t     [MAX_ENGINES-1:0]                 res_in;
  logic            [MAX_ENGINES-1:0]                 restart_busy_in;
  logic            [MAX_ENGINES-1:0]                 restart_valid;
  logic            [MAX_ENGINES-1:0][   FRAME_W-1:0] restart_frame;
  logic            [MAX_ENGINES-1:0]                 restart_busy;
  logic            [MAX_ENGINES-1:0]                 engine_quar;
  logic            [MAX_ENGINES-1:0]                 engine_hold;
  logic            [MAX_ENGINES-1:0]                 wdog_event;
  logic            [MAX_ENGINES-1:0]                 restart_event;

  fth_ras #(
      .SCRUB_CYCLES(SCRUB_CYCLES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_scrub_busy   (scrub_busy),
      .i_engine_en    (engine_en),
      .i_restart_limit(restart_limit),
      .i_good_clear   (good_clear),
      .i_wdog_base    (wdog_base),
      .i_wdog_scale   (wdog_scale),
      .i_frame_busy   (frame_busy_in),
      .i_frame_info   (frame_info_in),
      .i_res_valid    (res_valid_in),
      .i_res_ready    (res_ready_in),
      .i_res          (res_in),
      .o_restart_valid(restart_valid),
      .o_restart_frame(restart_frame),
      .i_restart_busy (restart_busy_in),
      .o_engine_quar  (engine_quar),
      .o_engine_hold  (engine_hold),
      .o_wdog_event   (wdog_event),
      .o_restart_event(restart_event)
  );

  // ENGINE MODELS AND REFERENCE STATE
  // Inputs change just after the rising edge. The falling edge checks the
  // outputs of the cycle and works out its events, and the model state it
  // leaves is driven after the next rising edge.
  longint cycle;
  longint start[MAX_ENGINES][NUM_FRAMES];
  longint finish[MAX_ENGINES][NUM_FRAMES];
  fth_hyp_code_e own_code[MAX_ENGINES][NUM_FRAMES];
  res_kind_e pending[MAX_ENGINES][NUM_FRAMES];
  bit fired[MAX_ENGINES][NUM_FRAMES];
  longint free_at[MAX_ENGINES][NUM_FRAMES];  // first cycle a dispatch may show
  bit offering[MAX_ENGINES];
  int offer_frame[MAX_ENGINES];
  longint restart_at[MAX_ENGINES];
  bit ras_restarting[MAX_ENGINES];
  bit exp_pulse[MAX_ENGINES];
  int exp_frame[MAX_ENGINES];
  int restarts[MAX_ENGINES];
  int streak[MAX_ENGINES];
  bit exp_quar[MAX_ENGINES];
  bit hold_results[MAX_ENGINES];  // result ready held low
  bit restart_ends_early[MAX_ENGINES];  // restart ends with results still owed
  logic [MAX_ENGINES-1:0] engine_en_prev;
  int ready_percent;
  int passed;
  int failed;
  int pulses_seen;
  int engine_pulses[MAX_ENGINES];
  fth_hyp_code_e taken_code[MAX_ENGINES][NUM_FRAMES];  // code of the last result taken
  int events_seen;
  int requeues_seen;
  int errors_seen;
  int printed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (printed < 20) $display("tb_ras: FAIL %s at cycle %0d", what, cycle);
      printed++;
    end
  endtask

  function automatic longint limit_of(input int n_log);
    return longint'(wdog_base) + (longint'(wdog_scale) << n_log);
  endfunction

  function automatic longint expiry_of(input int e, input int f);
    longint limit;
    limit = limit_of(int'(frame_info[e][f].n_log));
    return start[e][f] + ((limit < 2) ? 2 : limit);
  endfunction

  task automatic model_reset();
    for (int e = 0; e < MAX_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        frame_busy[e][f] = 1'b0;
        frame_info[e][f] = '0;
        pending[e][f]    = RES_NONE;
        fired[e][f]      = 1'b0;
        free_at[e][f]    = 0;
      end
      offering[e]           = 1'b0;
      res_valid[e]          = 1'b0;
      res[e]                = '0;
      restart_busy[e]       = 1'b0;
      ras_restarting[e]     = 1'b0;
      exp_pulse[e]          = 1'b0;
      restarts[e]           = 0;
      streak[e]             = 0;
      exp_quar[e]           = 1'b0;
      hold_results[e]       = 1'b0;
      restart_ends_early[e] = 1'b0;
    end
    engine_en_prev = engine_en;
  endtask

  // Outputs of the cycle that ends at the next rising edge
  task automatic check_outputs();
    for (int e = 0; e < MAX_ENGINES; e++) begin
      check(restart_valid[e] == exp_pulse[e], $sformatf(
            "engine %0d restart %0b, expected %0b", e, restart_valid[e], exp_pulse[e]));
      if (restart_valid[e] && exp_pulse[e]) begin
        check(int'(restart_frame[e]) == exp_frame[e], $sformatf(
              "engine %0d restart names frame %0d, expected %0d", e, restart_frame[e], exp_frame[e]
              ));
      end
      check(wdog_event[e] == restart_valid[e] && restart_event[e] == restart_valid[e], $sformatf(
            "engine %0d counter events differ from the restart pulse", e));
      check(engine_quar[e] == exp_quar[e], $sformatf(
            "engine %0d quarantine %0b, expected %0b", e, engine_quar[e], exp_quar[e]));
      check(engine_hold[e] == (exp_quar[e] | exp_pulse[e] | ras_restarting[e]), $sformatf(
            "engine %0d hold %0b", e, engine_hold[e]));
      if (restart_valid[e]) begin
        pulses_seen++;
        engine_pulses[e]++;
      end
      if (wdog_event[e]) events_seen++;
    end
  endtask

  // Events of the cycle that is ending, and the model state of the next one
  task automatic step_models();
    bit taken[MAX_ENGINES][NUM_FRAMES];
    bit candidate[MAX_ENGINES][NUM_FRAMES];
    bit blocked;

    for (int e = 0; e < MAX_ENGINES; e++) begin
      bit reenable;
      reenable = engine_en[e] && !engine_en_prev[e];
      for (int f = 0; f < NUM_FRAMES; f++) taken[e][f] = 1'b0;

      // Result handshake
      if (res_valid[e] && res_ready[e]) begin
        int f;
        bit good;
        f = offer_frame[e];
        taken[e][f] = 1'b1;
        taken_code[e][f] = res[e].code;
        good = !res[e].requeue &&
            (res[e].code inside {HYP_DETECTED, HYP_CRC_FAIL, HYP_EARLY_STOP, HYP_THRESHOLD});
        if (res[e].requeue) requeues_seen++;
        if (res[e].code == HYP_ENGINE_ERROR) errors_seen++;
        if (!reenable && !restart_valid[e]) begin
          if (good) begin
            streak[e]++;
            if (streak[e] >= ((good_clear == 0) ? 1 : int'(good_clear))) begin
              restarts[e] = 0;
              streak[e]   = 0;
            end
          end else begin
            streak[e] = 0;
          end
        end
        pending[e][f] = RES_NONE;
        offering[e]   = 1'b0;
      end

      // Restart pulse
      if (restart_valid[e]) begin
        int named;
        named = int'(restart_frame[e]);
        check(frame_busy[e][named], $sformatf("engine %0d restart names idle frame %0d", e, named));
        check(!restart_busy[e], $sformatf("engine %0d restart while restart-busy", e));
        fired[e][named] = 1'b1;
        for (int f = 0; f < NUM_FRAMES; f++) begin
          if (frame_busy[e][f] && !taken[e][f] && !(offering[e] && offer_frame[e] == f)) begin
            pending[e][f] = (f == named) ? RES_ENGINE_ERROR : RES_REQUEUE;
          end
        end
        restart_at[e] = cycle;
        if (!reenable) begin
          restarts[e]++;
          streak[e] = 0;
        end
      end

      if (reenable) begin
        restarts[e] = 0;
        streak[e]   = 0;
      end
    end

    // Quarantine in index order, never the last working engine
    begin
      logic [MAX_ENGINES-1:0] working;
      for (int e = 0; e < MAX_ENGINES; e++) working[e] = engine_en[e] && !exp_quar[e];
      for (int e = 0; e < MAX_ENGINES; e++) begin
        logic [MAX_ENGINES-1:0] others;
        others = working;
        others[e] = 1'b0;
        if (restart_valid[e] && !(engine_en[e] && !engine_en_prev[e]) &&
            restarts[e] > int'(restart_limit) && !exp_quar[e] && others != '0) begin
          exp_quar[e] = 1'b1;
          working[e]  = 1'b0;
        end
        if (engine_en[e] && !engine_en_prev[e]) exp_quar[e] = 1'b0;
      end
    end

    // Expected pulses of the next cycle. A frame whose result is offered in
    // this cycle, taken or not, does not expire.
    for (int e = 0; e < MAX_ENGINES; e++) begin
      blocked = restart_valid[e] || ras_restarting[e] || restart_busy[e];
      for (int f = 0; f < NUM_FRAMES; f++) begin
        candidate[e][f] = frame_busy[e][f] && !(res_valid[e] && offer_frame[e] == f) &&
            !fired[e][f] && cycle + 1 >= expiry_of(e, f);
      end
      exp_pulse[e] = !blocked && (candidate[e][0] || candidate[e][1]);
      exp_frame[e] = candidate[e][0] ? 0 : 1;
      ras_restarting[e] = restart_valid[e] || (ras_restarting[e] && restart_busy[e]);
    end

    // Engine models
    for (int e = 0; e < MAX_ENGINES; e++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (taken[e][f]) begin
          frame_busy[e][f] = 1'b0;
          fired[e][f] = 1'b0;
          free_at[e][f] = cycle + 2;
        end
        if (frame_busy[e][f] && pending[e][f] == RES_NONE && !restart_busy[e] &&
            finish[e][f] >= 0 && cycle + 1 >= finish[e][f]) begin
          pending[e][f] = RES_OWN;
        end
      end

      if (restart_valid[e]) restart_busy[e] = 1'b1;
      else if (restart_busy[e] &&
               (restart_ends_early[e] || (pending[e][0] == RES_NONE && pending[e][1] == RES_NONE)) &&
               cycle + 1 >= restart_at[e] + longint'(ENGINE_SCRUB)) begin
        restart_busy[e] = 1'b0;
      end

      if (!offering[e]) begin
        for (int f = NUM_FRAMES - 1; f >= 0; f--) begin
          if (pending[e][f] != RES_NONE) begin
            offering[e]    = 1'b1;
            offer_frame[e] = f;
          end
        end

        // fth_pe keeps the named frame's result off the port when it first
        // shows in the pulse cycle, and the frame fails at the pulse.
        if (offering[e] && exp_pulse[e] && offer_frame[e] == exp_frame[e]) offering[e] = 1'b0;

        if (offering[e]) begin
          int f;
          f           = offer_frame[e];
          res[e]      = '0;
          res[e].slot = frame_info[e][f].slot;
          res[e].hyp  = frame_info[e][f].hyp;
          unique case (pending[e][f])
            RES_ENGINE_ERROR: res[e].code = HYP_ENGINE_ERROR;
            RES_REQUEUE: begin
              res[e].code    = HYP_ABORTED;
              res[e].requeue = 1'b1;
            end
            default: res[e].code = own_code[e][f];
          endcase
        end
      end
      res_valid[e] = offering[e];
      res_ready[e] = ($urandom_range(99, 0) < ready_percent) && !hold_results[e];
    end

    engine_en_prev = engine_en;
  endtask

  task automatic drive();
    frame_busy_in   = frame_busy;
    frame_info_in   = frame_info;
    res_valid_in    = res_valid;
    res_ready_in    = res_ready;
    res_in          = res;
    restart_busy_in = restart_busy;
  endtask

  // One cycle of the testbench
  task automatic tick();
    @(negedge clk);
    if (rst_n) begin
      check_outputs();
      step_models();
    end
    @(posedge clk);
    #1;
    drive();
    cycle++;
  endtask

  task automatic ticks(input int count);
    repeat (count) tick();
  endtask

  // A dispatch to a free frame. An engine shows a frame idle for at least
  // one cycle between two hypotheses.
  task automatic dispatch(input int e, input int f, input int n_log, input int run_for,
                          input fth_hyp_code_e code = HYP_CRC_FAIL);
    while (cycle < free_at[e][f]) tick();
    check(!engine_hold[e] && !frame_busy[e][f], $sformatf(
          "dispatch to engine %0d frame %0d with hold %0b busy %0b quar %0b rb %0b",
          e,
          f,
          engine_hold[e],
          frame_busy[e][f],
          engine_quar[e],
          restart_busy[e]
          ));
    frame_busy[e][f]       = 1'b1;
    frame_info[e][f].slot  = SLOT_W'($urandom());
    frame_info[e][f].hyp   = HYP_W'(e * NUM_FRAMES + f + 8 * $urandom_range(3, 0));
    frame_info[e][f].n_log = LOG_N_W'(n_log);
    start[e][f]            = cycle;
    finish[e][f]           = (run_for == HANG) ? -1 : cycle + longint'(run_for);
    own_code[e][f]         = code;
    pending[e][f]          = RES_NONE;
    fired[e][f]            = 1'b0;
    drive();
  endtask

  task automatic wait_idle(input int e, input int limit = 20000);
    int waited;
    waited = 0;
    while ((frame_busy[e] != '0 || restart_busy[e] || engine_hold[e] && !engine_quar[e]) &&
           waited < limit) begin
      tick();
      waited++;
    end
    check(waited < limit, $sformatf("engine %0d did not settle", e));
  endtask

  task automatic wait_all_idle();
    for (int e = 0; e < MAX_ENGINES; e++) wait_idle(e);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    model_reset();
    drive();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 1;
  endtask

  // One restart of engine e from a hanging frame, waited out
  task automatic force_restart(input int e, input int n_log = 7);
    int f;
    f = frame_busy[e][0] ? 1 : 0;
    dispatch(e, f, n_log, HANG);
    wait_idle(e);
  endtask

  // Clear and set of every enable: quarantines and restart counts cleared
  task automatic reenable_all();
    engine_en = '0;
    tick();
    engine_en = '1;
    ticks(2);
  endtask

  // TESTS
  task automatic test_scrub();
    int busy_cycles;
    check(scrub_busy === 1'b1, "SCRUB_BUSY low in the first cycle after reset");
    busy_cycles = 0;
    while (scrub_busy && busy_cycles < 3 * SCRUB_CYCLES) begin
      busy_cycles++;
      tick();
    end
    check(busy_cycles == SCRUB_CYCLES, $sformatf(
          "SCRUB_BUSY lasted %0d cycles, expected %0d", busy_cycles, SCRUB_CYCLES));
    ticks(20);
    check(!scrub_busy, "SCRUB_BUSY rose again");
  endtask

  task automatic test_expiry();
    // Reset values: 2,304 cycles at N = 512
    check(limit_of(9) == 2304, "reset values do not give 2,304 cycles at N = 512");
    restart_limit = 8'd255;
    dispatch(0, 0, 9, HANG);
    wait_idle(0);

    wdog_base  = 16'd100;
    wdog_scale = 8'd2;
    for (int n_log = 5; n_log <= 9; n_log++) begin
      for (int e = 0; e < MAX_ENGINES; e++) begin
        dispatch(e, (e + n_log) % 2, n_log, HANG);
        tick();
      end
      wait_all_idle();
    end

    // Results first offered in the hit cycle and in the pulse cycle
    ready_percent = 100;
    engine_pulses = '{default: 0};
    dispatch(1, 0, 6, int'(limit_of(6)) - 1);
    dispatch(2, 1, 6, int'(limit_of(6)));
    wait_all_idle();
    check(engine_pulses[1] == 0 && taken_code[1][0] == HYP_CRC_FAIL,
          "result offered in the hit cycle did not stand");
    check(engine_pulses[2] == 1 && taken_code[2][1] == HYP_ENGINE_ERROR,
          "result first shown in the pulse cycle did not fail its frame");
    ready_percent = 70;

    // Results offered and held across the limit
    for (int f = 0; f < NUM_FRAMES; f++) begin
      engine_pulses   = '{default: 0};
      hold_results[0] = 1'b1;
      dispatch(0, f, 6, (f == 0) ? int'(limit_of(6)) - 1 : int'(limit_of(6)) / 2);
      ticks(3 * int'(limit_of(6)));
      check(frame_busy[0][f] && res_valid[0] && engine_pulses[0] == 0, $sformatf(
            "engine 0 frame %0d expired while its result was offered", f));
      hold_results[0] = 1'b0;
      wait_idle(0);
      check(engine_pulses[0] == 0 && taken_code[0][f] == HYP_CRC_FAIL, $sformatf(
            "engine 0 frame %0d result held across the limit did not stand", f));
    end

    // Tiny limits act as two cycles
    wdog_base  = 16'd0;
    wdog_scale = 8'd0;
    dispatch(3, 0, 5, HANG);
    wait_all_idle();
    wdog_base = 16'd1;
    dispatch(3, 1, 5, HANG);
    wait_all_idle();
    wdog_base = 16'd100;
    wdog_scale = 8'd2;
    restart_limit = 8'd4;
  endtask

  task automatic test_both_frames();
    restart_limit = 8'd255;
    // Both frames expire together, then one expires during the other's restart
    dispatch(1, 0, 7, HANG);
    dispatch(1, 1, 7, HANG);
    wait_idle(1);
    dispatch(2, 0, 7, HANG);
    tick();
    dispatch(2, 1, 7, HANG);
    wait_idle(2);
    dispatch(3, 0, 7, HANG);
    dispatch(3, 1, 7, 400, HYP_DETECTED);
    wait_idle(3);
    restart_limit = 8'd4;
  endtask

  // The engine ends its restart while the named frame is still busy, with its
  // result held on the port or waiting behind the other frame's requeue.
  // fth_pe waits for its results, but fth_ras must not name the frame again
  // however long it stays busy. Behind a requeue the named frame has no
  // result offered, so only the fired flag keeps it from a second pulse.
  task automatic test_late_result();
    restart_limit = 8'd255;
    for (int run = 0; run < 3; run++) begin
      int f;
      int pulses;
      int window;
      f                     = (run == 0) ? 0 : 1;
      hold_results[3]       = 1'b1;
      restart_ends_early[3] = 1'b1;
      dispatch(3, f, 5, HANG);
      if (run == 2) begin
        ticks(8);
        dispatch(3, 0, 5, HANG);
      end
      pulses = 0;
      window = 4 * int'(limit_of(5));
      while (!restart_valid[3]) tick();
      repeat (window) begin
        if (restart_valid[3]) pulses++;
        tick();
      end
      check(!restart_busy[3] && frame_busy[3][f], $sformatf(
            "engine 3 frame %0d not held past the end of its restart", f));
      if (run == 2) begin
        check(res_valid[3] && offer_frame[3] == 0, "engine 3 requeue not ahead of the named frame");
      end
      check(pulses == 1, $sformatf("engine 3 frame %0d named %0d times", f, pulses));

      hold_results[3]       = 1'b0;
      restart_ends_early[3] = 1'b0;
      wait_idle(3);
    end
    restart_limit = 8'd4;
  endtask

  task automatic test_quarantine();
    reenable_all();
    restart_limit = 8'd2;
    good_clear    = 8'd16;
    for (int k = 0; k < 3; k++) force_restart(2);
    check(engine_quar[2] && engine_hold[2], "engine 2 not quarantined after three restarts");

    // Clear alone keeps it, set re-enables it with a zero count
    engine_en[2] = 1'b0;
    ticks(5);
    check(engine_quar[2], "quarantine cleared by the clear alone");
    engine_en[2] = 1'b1;
    ticks(3);
    check(!engine_quar[2] && !engine_hold[2], "clear and set did not re-enable engine 2");
    for (int k = 0; k < 2; k++) force_restart(2);
    check(!engine_quar[2], "restart count not cleared by the re-enable");
    force_restart(2);
    check(engine_quar[2], "engine 2 not quarantined after re-enable and three restarts");
    engine_en[2] = 1'b0;
    tick();
    engine_en[2] = 1'b1;
    ticks(3);
  endtask

  task automatic test_last_engine();
    reenable_all();
    restart_limit = 8'd0;
    engine_en = 4'b0101;
    ticks(2);
    force_restart(0);
    check(engine_quar[0], "engine 0 not quarantined");
    for (int k = 0; k < 3; k++) force_restart(2);
    check(!engine_quar[2], "the last working engine was quarantined");

    // Engines restarting together: only one of the two goes
    engine_en = 4'b0100;
    ticks(2);
    engine_en = 4'b1111;
    ticks(3);
    check(!engine_quar[0], "engine 0 still quarantined after its enable rose");
    engine_en = 4'b0011;
    ticks(2);
    dispatch(0, 0, 7, HANG);
    dispatch(1, 0, 7, HANG);
    wait_all_idle();
    check(engine_quar[0] && !engine_quar[1], "simultaneous quarantine took the last engine");
    engine_en = 4'b0000;
    ticks(2);
    engine_en = 4'b1111;
    ticks(3);
    restart_limit = 8'd4;
  endtask

  task automatic test_good_clear();
    reenable_all();
    restart_limit = 8'd1;
    good_clear    = 8'd3;

    // Three good decodes between restarts clear the count
    force_restart(1);
    for (int k = 0; k < 3; k++) begin
      dispatch(1, 0, 7, 50, (k == 1) ? HYP_DETECTED : HYP_CRC_FAIL);
      wait_idle(1);
    end
    force_restart(1);
    check(!engine_quar[1], "GOOD_CLEAR good decodes did not clear the count");

    // An error outcome breaks the streak
    dispatch(1, 0, 7, 50, HYP_THRESHOLD);
    wait_idle(1);
    dispatch(1, 0, 7, 50, HYP_MEM_ERROR);
    wait_idle(1);
    dispatch(1, 0, 7, 50, HYP_EARLY_STOP);
    wait_idle(1);
    dispatch(1, 0, 7, 50, HYP_DETECTED);
    wait_idle(1);
    force_restart(1);
    check(engine_quar[1], "a broken streak still cleared the count");
    engine_en[1] = 1'b0;
    tick();
    engine_en[1] = 1'b1;
    ticks(3);

    // GOOD_CLEAR of 0 acts as 1
    good_clear = 8'd0;
    force_restart(1);
    dispatch(1, 1, 7, 30, HYP_CRC_FAIL);
    wait_idle(1);
    force_restart(1);
    check(!engine_quar[1], "GOOD_CLEAR of 0 did not act as 1");
    restart_limit = 8'd4;
    good_clear    = 8'd16;
  endtask

  task automatic test_random(input int cycles);
    wdog_base = 16'd40;
    wdog_scale = 8'd1;
    restart_limit = 8'd3;
    good_clear = 8'd4;
    for (int c = 0; c < cycles; c++) begin
      for (int e = 0; e < MAX_ENGINES; e++) begin
        for (int f = 0; f < NUM_FRAMES; f++) begin
          if (!engine_hold[e] && !restart_busy[e] && !frame_busy[e][f] &&
              cycle >= free_at[e][f] && $urandom_range(
                  19, 0
              ) == 0) begin
            int n_log;
            int run_for;
            fth_hyp_code_e code;
            n_log = $urandom_range(9, 5);
            run_for = ($urandom_range(9, 0) == 0) ? HANG :
                $urandom_range(int'(limit_of(n_log)) + 20, 1);
            code = fth_hyp_code_e'($urandom_range(9, 0));
            dispatch(e, f, n_log, run_for, code);
          end
        end
        if ($urandom_range(499, 0) == 0) engine_en[e] = ~engine_en[e];
      end
      tick();
    end
    engine_en = '1;
    ticks(2);
    wait_all_idle();
  endtask

  task automatic test_reset_in_traffic();
    reenable_all();
    restart_limit = 8'd0;
    wdog_base = 16'd60;
    wdog_scale = 8'd0;
    force_restart(3);
    check(engine_quar[3], "engine 3 not quarantined before the reset");
    for (int e = 0; e < 3; e++) dispatch(e, 0, 8, HANG);
    dispatch(0, 1, 8, 30, HYP_DETECTED);
    while (!restart_valid[0]) tick();
    ticks(3);
    check(restart_busy[0], "engine 0 not restarting when the reset comes");
    do_reset(3);
    check(restart_valid == '0 && engine_quar == '0 && engine_hold == '0 && scrub_busy,
          "state left over from before the reset");
    // A frame that was busy across the reset starts a fresh count.
    dispatch(1, 0, 5, HANG);
    test_scrub();
    wait_all_idle();
    restart_limit = 8'd4;
  endtask

  // SEQUENCE
  initial begin
    string name;
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    passed = 0;
    failed = 0;
    printed = 0;
    pulses_seen = 0;
    engine_pulses = '{default: 0};
    events_seen = 0;
    requeues_seen = 0;
    errors_seen = 0;
    ready_percent = 70;
    cycle = 0;
    engine_en = '1;
    restart_limit = 8'h04;
    good_clear = 8'h10;
    wdog_base = 16'h0100;
    wdog_scale = 8'h04;
    model_reset();
    do_reset(4);

    test_scrub();
    test_expiry();
    test_both_frames();
    test_late_result();
    test_quarantine();
    test_last_engine();
    test_good_clear();
    test_random(40000);
    test_reset_in_traffic();

    check(pulses_seen > 0 && events_seen == pulses_seen, "counter events do not match pulses");
    $display("tb_ras: %0d restarts, %0d HYP_ENGINE_ERROR results, %0d requeues", pulses_seen,
             errors_seen, requeues_seen);
    $display("tb_ras: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ras: failures");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "tb_ras: timeout");
  end

endmodule
