module tb_pbch;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_pbch_pkg::*;
  import tb_pbch_pkg::*;

  localparam int TIMEOUT_CYCLES = 1_500_000;

  logic clk;
  tb_pbch_if bus (.clk(clk));

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  fth_pbch dut (
      .i_clk           (clk),
      .i_rst_n         (bus.rst_n),
      .i_scrub_busy    (bus.scrub_busy),
      .i_job_valid     (bus.job_valid),
      .i_job           (bus.job),
      .o_idle          (bus.idle),
      .o_slot_valid    (bus.slot_valid),
      .o_scramble_valid(bus.scramble_valid),
      .o_scramble      (bus.scramble),
      .o_burst_valid   (bus.burst_out_valid),
      .o_burst_code    (bus.burst_out_code),
      .o_hyp_valid     (bus.hyp_valid),
      .o_hyp_index     (bus.hyp_index),
      .o_hyp_corr      (bus.hyp_corr),
      .o_fail_valid    (bus.fail_valid),
      .o_fail_index    (bus.fail_index),
      .i_stop_valid    (bus.stop_valid),
      .o_done_valid    (bus.done_valid),
      .i_store_wr_valid(bus.store_wr_valid),
      .i_store_wr      (bus.store_wr),
      .i_burst_valid   (bus.burst_in_valid),
      .i_burst_code    (bus.burst_in_code),
      .o_bank_wr_valid (bus.bank_wr_valid),
      .o_bank_wr       (bus.bank_wr),
      .o_ecc_corr_inc  (bus.ecc_corr_inc),
      .o_ecc_uncorr_inc(bus.ecc_uncorr_inc),
      .o_log_valid     (bus.log_valid),
      .i_log_ready     (bus.log_ready),
      .o_log_word      (bus.log_word)
  );

  // BACKDOOR
  // A store slot is one fth_ram_sp of 32 words on three fakeram_32x46, code
  // bit k in column k / 46.
  for (genvar s = 0; s < SLOTS; s++) begin : g_door_slot
    for (genvar col = 0; col < 3; col++) begin : g_door_col
      always @(bus.door_toggle) begin
        if (bus.door_mask[s] || bus.door_single[s]) begin
          for (
              int b = bus.door_first;
              b < bus.door_first + (bus.door_mask[s] ? bus.door_count : 1);
              b++
          ) begin
            if (b / MACRO_WIDTH == col) begin
              dut.u_store.g_slot[s].u_ram.g_macro.g_row[0].g_col[col].u_cell.g_macro.u_macro.flip_bit(
                  5'(bus.door_word), 6'(b % MACRO_WIDTH));
            end
          end
        end
      end
    end
  end

  // TEST SEQUENCE
  initial begin
    tb_env env;
    tb_pbch_tests tests;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bus.door_toggle = 1'b0;
    bus.door_single = '0;
    bus.rst_n = 1'b0;
    bus.scrub_busy = 1'b1;
    bus.job_valid = 1'b0;
    bus.stop_valid = 1'b0;
    bus.store_wr_valid = 1'b0;
    bus.burst_in_valid = 1'b0;
    bus.log_ready = 1'b0;
    env = new(bus, seed);
    tests = new(env);
    env.start_reset(5, SCRUB_CYCLES);
    fork
      env.run();
    join_none

    do @(posedge clk); while (env.reset_left != 0 || env.scrub_left != 0);
    tests.run_all();

    $display("tb_pbch: %0d passed, %0d failed", env.board.passed, env.board.failed);
    if (env.board.failed != 0)
      $fatal(1, "tb_pbch: %0d checks failed with seed %0d", env.board.failed, seed);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_pbch: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  // PORT RULES
  default clocking @(posedge clk);
  endclocking
  default disable iff (!bus.rst_n); outputs_known :
  assert property (!$isunknown(
      {
        bus.idle,
        bus.slot_valid,
        bus.scramble_valid,
        bus.burst_out_valid,
        bus.hyp_valid,
        bus.fail_valid,
        bus.done_valid,
        bus.bank_wr_valid,
        bus.ecc_corr_inc,
        bus.ecc_uncorr_inc,
        bus.log_valid
      }
  ));

  bank_write_known :
  assert property (bus.bank_wr_valid |-> !$isunknown(bus.bank_wr));

  masks_known :
  assert property (bus.scramble_valid |-> !$isunknown(bus.scramble));

  log_word_known :
  assert property (bus.log_valid |-> !$isunknown(bus.log_word));

  hyp_event_known :
  assert property (bus.hyp_valid |-> !$isunknown({bus.hyp_index, bus.hyp_corr}));

  fail_event_known :
  assert property (bus.fail_valid |-> !$isunknown(bus.fail_index));

  burst_code_known :
  assert property (bus.burst_out_valid |-> !$isunknown(bus.burst_out_code));

  log_held :
  assert property (bus.log_valid && !bus.log_ready |=> bus.log_valid && $stable(bus.log_word));

  counts_in_range :
  assert property (bus.ecc_corr_inc <= CNT_INC_W'(SLOTS) && bus.ecc_uncorr_inc <= CNT_INC_W'(SLOTS));

  idle_after_done :
  assert property (bus.done_valid |=> bus.idle);

endmodule
