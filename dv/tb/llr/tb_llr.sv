module tb_llr;

  import fth_pkg::*;
  import fth_llr_pkg::*;
  import tb_llr_pkg::*;

  localparam int TIMEOUT_CYCLES = 400_000;  // a full run is about 118,000

  logic clk;
  tb_llr_if bus (.clk(clk));

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  fth_llr dut (
      .i_clk           (clk),
      .i_rst_n         (bus.rst_n),
      .i_scrub_busy    (bus.scrub_busy),
      .i_seq_restart   (bus.seq_restart),
      .i_llr_tvalid    (bus.tvalid),
      .o_llr_tready    (bus.tready),
      .i_llr_tdata     (bus.tdata),
      .i_llr_tkeep     (bus.tkeep),
      .i_llr_tlast     (bus.tlast),
      .i_llr_tuser     (bus.tuser),
      .i_batch_valid   (bus.batch_valid),
      .o_batch_ready   (bus.batch_ready),
      .i_batch         (bus.batch),
      .i_close_valid   (bus.close_valid),
      .i_close_bank    (bus.close_bank),
      .i_release_valid (bus.release_valid),
      .i_release_bank  (bus.release_bank),
      .o_cand_valid    (bus.cand_valid),
      .o_cand          (bus.cand),
      .o_end_valid     (bus.end_valid),
      .o_end_bank      (bus.end_bank),
      .i_load_req_valid(bus.load_req_valid),
      .o_load_req_ready(bus.load_req_ready),
      .i_load_req      (bus.load_req),
      .o_load_valid    (bus.load_valid),
      .o_load_data     (bus.load_data),
      .o_load_last     (bus.load_last),
      .o_load_err      (bus.load_err),
      .o_cnt_drop_inc  (bus.cnt_drop_inc),
      .o_cnt_err_inc   (bus.cnt_err_inc),
      .o_ecc_corr_inc  (bus.ecc_corr_inc),
      .o_ecc_uncorr_inc(bus.ecc_uncorr_inc),
      .o_log_valid     (bus.log_valid),
      .i_log_ready     (bus.log_ready),
      .o_log_word      (bus.log_word)
  );

  // BACKDOOR
  // Bank word a sits in sub-bank a % 8 at word a / 8, which is one
  // fakeram7_256x256. A code word fits one macro.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_door_bank
    for (genvar h = 0; h < SUB_BANKS; h++) begin : g_door_sub
      always @(bus.door_toggle) begin
        if (bus.door_bank == b && bus.door_addr % SUB_BANKS == h) begin
          dut.g_bank[b].g_sub[h].u_ram.g_macro.g_row[0].g_col[0].u_cell.g_macro.u_macro.flip_bit(
              8'(bus.door_addr / SUB_BANKS), 8'(bus.door_bit));
        end
      end
    end
  end

  // Staging flips go to code bit k in column k / 46.
  localparam int STAGE_WIDTH = 46;

  for (genvar col = 0; col < 3; col++) begin : g_door_stage
    always @(bus.stage_toggle) begin
      if (bus.door_bank >= 0 && bus.stage_bit / STAGE_WIDTH == col) begin
        dut.u_stage.u_ram.g_macro.g_row[0].g_col[col].u_cell.g_macro.u_macro.flip_bit(
            5'(bus.stage_word), 6'(bus.stage_bit % STAGE_WIDTH));
      end
    end
  end

  // PROBES
  // The directed load phase lines the rotating read turn up with its stream.
  assign bus.wr_next   = dut.wr_next[0];
  assign bus.load_turn = int'(dut.u_load.turn_r);

  // TEST SEQUENCE
  initial begin
    tb_env env;
    tb_llr_tests tests;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bus.door_bank = -1;
    bus.door_toggle = 1'b0;
    bus.stage_toggle = 1'b0;
    bus.rst_n = 1'b0;
    bus.scrub_busy = 1'b1;
    bus.seq_restart = 1'b0;
    bus.batch_valid = 1'b0;
    bus.close_valid = 1'b0;
    bus.release_valid = 1'b0;
    bus.tvalid = 1'b0;
    bus.load_req_valid = '0;
    bus.log_ready = 1'b0;
    env = new(bus, seed);
    tests = new(env);
    fork
      env.run();
    join_none

    repeat (5) @(negedge clk);
    bus.rst_n = 1'b1;
    // The block scrub lasts 2,048 cycles, longer than any RAM of the unit
    repeat (2048) @(negedge clk);
    bus.scrub_busy = 1'b0;

    tests.run_all();

    $display("tb_llr: %0d passed, %0d failed", env.board.passed, env.board.failed);
    if (env.board.failed != 0)
      $fatal(1, "tb_llr: %0d checks failed with seed %0d", env.board.failed, seed);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_llr: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  // OUTPUTS OUT OF RESET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!bus.rst_n); outputs_known :
  assert property (!$isunknown(
      {
        bus.tready,
        bus.batch_ready,
        bus.cand_valid,
        bus.end_valid,
        bus.load_req_ready,
        bus.load_valid,
        bus.log_valid,
        bus.cnt_drop_inc,
        bus.cnt_err_inc,
        bus.ecc_corr_inc,
        bus.ecc_uncorr_inc
      }
  ));

  load_beats_known :
  assert property (bus.load_valid != '0 |-> !$isunknown(bus.load_data));

endmodule
