// GATE-LEVEL SOURCE TEST
// A short run whose port traffic the gate-level test replays on the netlist:
// one search batch with detections and one encode job, both against the model.
class fth_top_net_tests;
  fth_top_tests base;
  fth_top_env env;

  function new(fth_top_tests base);
    this.base = base;
    this.env = base.env;
  endfunction

  task run(string name, output bit found);
    found = 1'b1;
    case (name)
      "net_smoke": t_smoke();
      default: found = 1'b0;
    endcase
  endtask

  task t_smoke();
    fth_top_enc_tests enc;
    fth_batch_plan plan;
    fth_job job;
    fth_enc_job enc_job;
    int hyps;
    enc = base.enc_tests;
    enc.begin_test();
    plan = base.small_batch();
    env.submit(plan, job);
    hyps = job.batch.hyps.size();
    enc.submit_legal(64, 256, enc_job);
    env.wait_done(base.timeout_for(hyps), "net_smoke");
    enc.end_test(enc.timeout_for(1, 256), "net_smoke");
    base.check(env.sb.detections != 0, "net_smoke: no detection");
    base.check(enc.enc.frames_compared == 1, $sformatf(
               "net_smoke: %0d coded-bit frames compared", enc.enc.frames_compared));
    base.test_failures += enc.enc.failures;
    $display("tb_top: net_smoke: %0d hypotheses, %0s; %0s", hyps, env.sb.counts(), enc.enc.counts());
  endtask
endclass
