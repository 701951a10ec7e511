module tb_srch;

  import fth_pkg::*;
  import fth_if_pkg::*;
  import tb_srch_pkg::*;

  localparam int TIMEOUT_CYCLES = 4_000_000;

  logic clk;
  tb_srch_if bus (.clk(clk));

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  fth_srch dut (
      .i_clk               (clk),
      .i_rst_n             (bus.rst_n),
      .i_engine_en         (bus.engine_en),
      .i_engine_quar       (bus.engine_quar),
      .i_srch_abort        (bus.srch_abort),
      .i_threshold         (bus.threshold),
      .o_srch_idle         (bus.srch_idle),
      .o_open_batches      (bus.open_batches),
      .i_sjob_valid        (bus.sjob_valid),
      .o_sjob_ready        (bus.sjob_ready),
      .i_sjob              (bus.sjob),
      .i_scand_valid       (bus.scand_valid),
      .o_scand_ready       (bus.scand_ready),
      .i_scand             (bus.scand),
      .o_swr_req_valid     (bus.swr_req_valid),
      .i_swr_req_ready     (bus.swr_req_ready),
      .o_swr_req           (bus.swr_req),
      .o_swr_data_valid    (bus.swr_data_valid),
      .i_swr_data_ready    (bus.swr_data_ready),
      .o_swr_data          (bus.swr_data),
      .i_swr_done_valid    (bus.swr_done_valid),
      .i_swr_done          (bus.swr_done),
      .o_sstat_valid       (bus.sstat_valid),
      .i_sstat_ready       (bus.sstat_ready),
      .o_sstat             (bus.sstat),
      .o_llr_batch_valid   (bus.batch_valid),
      .i_llr_batch_ready   (bus.batch_ready),
      .o_llr_batch         (bus.batch),
      .o_llr_close_valid   (bus.close_valid),
      .o_llr_close_bank    (bus.close_bank),
      .o_llr_release_valid (bus.release_valid),
      .o_llr_release_bank  (bus.release_bank),
      .i_llr_cand_valid    (bus.cand_valid),
      .i_llr_cand          (bus.cand),
      .i_llr_end_valid     (bus.end_valid),
      .i_llr_end_bank      (bus.end_bank),
      .i_load_req_valid    (bus.load_req_valid),
      .i_load_req_ready    (bus.load_req_ready),
      .i_load_req_bank     (bus.load_req_bank),
      .i_load_last         (bus.load_last),
      .o_cmp_valid         (bus.cmp_valid),
      .i_cmp_ready         (bus.cmp_ready),
      .o_cmp               (bus.cmp),
      .o_cmp_uses          (bus.cmp_uses),
      .i_cmp_done_valid    (bus.cmp_done_valid),
      .i_cmp_slot          (bus.cmp_slot),
      .i_cmp_err           (bus.cmp_err),
      .o_prog_release_valid(bus.prog_release_valid),
      .o_prog_release_slot (bus.prog_release_slot),
      .o_prog_release_count(bus.prog_release_count),
      .o_disp_valid        (bus.disp_valid),
      .i_disp_ready        (bus.disp_ready),
      .o_disp              (bus.disp),
      .i_frame_busy        (bus.frame_busy),
      .i_res_valid         (bus.res_valid),
      .o_res_ready         (bus.res_ready),
      .i_res               (bus.res),
      .o_flush_valid       (bus.flush_valid),
      .o_flush_slot        (bus.flush_slot),
      .o_log_valid         (bus.log_valid),
      .i_log_ready         (bus.log_ready),
      .o_log_word          (bus.log_word)
  );

  // TEST SEQUENCE
  initial begin
    tb_env env;
    tb_tests tests;
    string name;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "all";
    bus.rst_n = 1'b0;
    env = new(bus, seed);
    tests = new(env, seed);
    env.reset_for(8);
    fork
      env.run();
    join_none
    repeat (12) @(negedge clk);

    if (name == "all") tests.run_all();
    else tests.run(name);

    $display("tb_srch: %0d checks, %0d dispatches, %0d compiles, %0d refused", env.checks,
             env.dispatches, env.compiles, env.refusals);
    for (int c = 0; c <= int'(HYP_PROG_ERROR); c++) begin
      $display("tb_srch: %0d records with %0s", env.outcome_count[c], fth_hyp_code_e'(c));
    end
    for (int c = 0; c <= int'(JOB_MEM_ERROR); c++) begin
      $display("tb_srch: %0d statuses with %0s", env.status_count[c], fth_job_code_e'(c));
    end
    $display("tb_srch: %0d second-frame dispatches, %0d flushes", env.second_frame_dispatches,
             env.flushes);
    $display("tb_srch: fastest dispatch %0d cycles after the candidate event",
             env.fastest_dispatch);
    $display("tb_srch: %0d results recorded after other records, at most %0d ahead of one",
             env.results_waited, env.most_records_ahead);
    $display("tb_srch: %0d passed, %0d failed", tests.passed, tests.failed);
    if (tests.failed != 0) $fatal(1, "tb_srch: %0d tests failed with seed %0d", tests.failed, seed);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "tb_srch: simulation time-out");
  end

  // INTERFACE RULES
  default clocking @(posedge clk);
  endclocking
  default disable iff (!bus.rst_n); sjob_held :
  assert property (bus.sjob_valid && !bus.sjob_ready |=> bus.sjob_valid && $stable(bus.sjob));
  scand_held :
  assert property (bus.scand_valid && !bus.scand_ready |=> bus.scand_valid && $stable(bus.scand));
  swr_req_held :
  assert property (bus.swr_req_valid && !bus.swr_req_ready |=> bus.swr_req_valid && $stable(
      bus.swr_req
  ));
  swr_data_held :
  assert property (bus.swr_data_valid && !bus.swr_data_ready |=> bus.swr_data_valid && $stable(
      bus.swr_data
  ));
  sstat_held :
  assert property (bus.sstat_valid && !bus.sstat_ready |=> bus.sstat_valid && $stable(bus.sstat));
  batch_held :
  assert property (bus.batch_valid && !bus.batch_ready |=> bus.batch_valid && $stable(bus.batch));
  cmp_held :
  assert property (bus.cmp_valid && !bus.cmp_ready |=> bus.cmp_valid && $stable(bus.cmp));
  log_held :
  assert property (bus.log_valid && !bus.log_ready |=> bus.log_valid && $stable(bus.log_word));
  disp_one :
  assert property ($onehot0(bus.disp_valid));

endmodule
