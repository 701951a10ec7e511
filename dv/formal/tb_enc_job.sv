module tb_enc_job;

  import fth_pkg::*;
  import fth_if_pkg::*;

  localparam int unsigned CYCLES = 200_000;

  logic                   clk;
  logic                   rst_n;
  logic            [31:0] now;
  logic                   enc_abort;
  logic                   ejob_valid;
  fth_enc_job_t           ejob;
  logic                   epay_valid;
  fth_pay_beat_t          epay;
  logic                   emask_req_ready;
  logic                   emask_valid;
  fth_emask_beat_t        emask;
  logic                   cb_tready;
  logic                   estat_ready;

  always #1 clk = ~clk;

  fth_enc_job_env u_env (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_now            (now),
      .i_enc_abort      (enc_abort),
      .i_ejob_valid     (ejob_valid),
      .i_ejob           (ejob),
      .i_epay_valid     (epay_valid),
      .i_epay           (epay),
      .i_emask_req_ready(emask_req_ready),
      .i_emask_valid    (emask_valid),
      .i_emask          (emask),
      .i_cb_tready      (cb_tready),
      .i_estat_ready    (estat_ready),
      .i_rm_watch       (4'd0)
  );

  always_ff @(posedge clk) now <= rst_n ? now + 32'd1 : '0;

  // HANDSHAKES OF THE LAST EDGE
  logic job_taken;
  logic beat_taken;
  logic req_taken;
  logic mask_taken;
  fth_emask_req_t req_last;

  always_ff @(posedge clk) begin
    job_taken  <= rst_n && ejob_valid && u_env.ejob_ready;
    beat_taken <= rst_n && epay_valid && u_env.epay_ready;
    req_taken  <= rst_n && u_env.emask_req_valid && emask_req_ready;
    mask_taken <= rst_n && emask_valid && u_env.emask_ready;
    req_last   <= u_env.emask_req;
  end

  // COUNTS
  int accepted;
  int statuses;
  int codes[16];
  int aborts;
  int beats;
  int cut_frames;
  int resets;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ejob_valid && u_env.ejob_ready) accepted <= accepted + 1;
      if (u_env.estat_valid && estat_ready) begin
        statuses <= statuses + 1;
        codes[u_env.estat.code] <= codes[u_env.estat.code] + 1;
      end
      if (enc_abort) aborts <= aborts + 1;
      if (u_env.cb_tvalid && cb_tready) begin
        beats <= beats + 1;
        if (u_env.cb_tuser[CB_USER_W-1]) cut_frames <= cut_frames + 1;
      end
    end
  end

  // FETCHER STAND-IN
  int   pay_left;
  int   axi_pct;
  int   illegal_pct;
  int   mem_pct;
  int   abort_rate;
  int   ready_pct;
  int   e_max;
  logic stop_jobs;

  function automatic int crc_bits(input int a);
    return (a >= 20) ? 11 : 6;
  endfunction

  function automatic int pc_bits(input int k);
    return (k >= 18 && k <= 25) ? 3 : 0;
  endfunction

  task automatic new_job();
    int a;
    int k;
    int e;
    int pick;
    a = 12 + $urandom % ((e_max > 2000) ? 1001 : 300);
    k = a + crc_bits(a);
    e = k + pc_bits(k) + $urandom % (e_max - k - pc_bits(k) + 1);
    if (a >= 360 && e >= 1088) e = k + pc_bits(k) + $urandom % (1088 - k - pc_bits(k));
    pick = $urandom % 3;
    if ($urandom % 100 < illegal_pct) begin
      unique case (pick)
        0: a = $urandom % 12;
        1: e = k + pc_bits(k) - 1 - $urandom % 3;
        default: e = 8193 + $urandom % 100;
      endcase
    end
    ejob                   = '0;
    ejob.desc.a            = ENC_A_W'(a);
    ejob.desc.e            = ENC_E_W'(e);
    ejob.desc.tag          = CB_TAG_W'($urandom);
    ejob.desc.payload_addr = AXI_ADDR_W'({$urandom, $urandom}) & ~AXI_ADDR_W'(15);
    ejob.ring_idx          = u_env.u_job_check.accepted_r;
    ejob.axi_err           = ($urandom % 100 < axi_pct);
    ejob.pay_beats         = ejob.axi_err ? '0 : enc_pay_beats(ejob.desc.a);
  endtask

  // MASK STAND-IN
  // Answers follow the code size and mode rules of fth_frz, with the
  // information set on the lowest K positions.
  typedef struct {
    int k;
    int e;
  } request_t;

  request_t requests     [$];
  int       answer_row;
  int       answer_rows;
  int       answer_n_log;
  logic     answer_err;

  function automatic int ceil_log2(input int value);
    int n;
    n = 0;
    while ((1 << n) < value) n++;
    return n;
  endfunction

  task automatic start_answer();
    int k;
    int e;
    int n1;
    int n2;
    int n_log;
    k  = requests[0].k;
    e  = requests[0].e;
    n1 = ceil_log2(e);
    if (8 * e <= 9 * (1 << (n1 - 1)) && 16 * k < 9 * e) n1 = n1 - 1;
    n2 = ceil_log2(8 * k);
    n_log = (n1 < n2) ? n1 : n2;
    if (n_log > ENC_LOG_N_MAX) n_log = ENC_LOG_N_MAX;
    if (n_log < 5) n_log = 5;
    answer_n_log = n_log;
    answer_rows  = (n_log <= 6) ? 1 : (1 << (n_log - 6));
    answer_row   = 0;
    answer_err   = (k + pc_bits(k) > (1 << n_log)) || ($urandom % 100 < mem_pct);
  endtask

  task automatic drive_mask();
    int base;
    int k;
    int e;
    k = requests[0].k;
    e = requests[0].e;
    base = 64 * answer_row;
    emask = '0;
    emask.n_log = LOG_N_W'(answer_n_log);
    emask.mode  = (e >= (1 << answer_n_log)) ? RM_REPEAT : (16 * k <= 7 * e) ? RM_PUNCTURE :
        RM_SHORTEN;
    for (int p = 0; p < CW_BEAT_W; p++) emask.info[p] = (base + p < k);
    emask.last = (answer_row == answer_rows - 1);
    emask.err  = answer_err;
  endtask

  // STIMULUS
  task automatic draw_regime();
    axi_pct     = $urandom % 10;
    illegal_pct = $urandom % 10;
    mem_pct     = $urandom % 4;
    abort_rate  = ($urandom % 3 == 0) ? 0 : 200 + $urandom % 2000;
    ready_pct   = ($urandom % 2 == 0) ? 100 : 20 + $urandom % 70;
    e_max       = ($urandom % 4 == 0) ? 8192 : 600;
  endtask

  task automatic draw_cycle();
    enc_abort = (abort_rate != 0) && ($urandom % abort_rate == 0);

    // Jobs and payload beats, each held until taken
    if (!ejob_valid || job_taken) begin
      if (job_taken) pay_left = int'(ejob.pay_beats);
      ejob_valid = !stop_jobs && ($urandom % 4 == 0);
      if (ejob_valid) new_job();
    end
    if (beat_taken) pay_left--;
    epay_valid = (pay_left > 0) && ($urandom % 100 < ready_pct);
    epay.data = {$urandom, $urandom, $urandom, $urandom};
    epay.last = (pay_left == 1);
    epay.mem_err = ($urandom % 1000 < 4 * mem_pct);

    // Mask requests and answers in request order
    if (req_taken) begin
      requests.push_back('{k: int'(req_last.k), e: int'(req_last.e)});
      if (requests.size() == 1) start_answer();
    end
    if (mask_taken) begin
      if (emask.last) begin
        void'(requests.pop_front());
        if (requests.size() != 0) start_answer();
      end else begin
        answer_row++;
      end
    end
    emask_req_ready = ($urandom % 100 < ready_pct);
    emask_valid = (requests.size() != 0) && ($urandom % 100 < ready_pct);
    if (requests.size() != 0) drive_mask();

    // Coded-bit sink and status writer
    cb_tready   = ($urandom % 100 < ready_pct);
    estat_ready = ($urandom % 100 < ready_pct);
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    {ejob_valid, epay_valid, emask_valid, emask_req_ready, cb_tready, estat_ready, enc_abort} = '0;
    pay_left = 0;
    requests.delete();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    int drain;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 1'b0;
    stop_jobs = 1'b0;
    ejob = '0;
    epay = '0;
    emask = '0;
    reset_block();
    draw_regime();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #0.5;
      if ($urandom % 50_000 == 0) begin
        resets++;
        reset_block();
        #0.5;
      end
      if (cycle % 5_000 == 0) draw_regime();
      draw_cycle();
      @(posedge clk);
    end

    // Drain with every ready high and no new job
    abort_rate = 0;
    ready_pct = 100;
    stop_jobs = 1'b1;
    drain = 0;
    while (drain < 20_000 && (ejob_valid || pay_left != 0 || (u_env.u_job_check.held != '0 || u_env.g_rm_check[0].u_rm_check.held != '0))) begin
      #0.5;
      draw_cycle();
      @(posedge clk);
      drain++;
    end

    $display("tb_enc_job: %0d jobs accepted, %0d statuses, %0d still held", accepted, statuses,
             int'(u_env.u_job_check.held) + int'(u_env.g_rm_check[0].u_rm_check.held));
    $display("tb_enc_job: codes OK %0d, AXI %0d, illegal %0d, memory %0d, aborted %0d",
             codes[JOB_OK], codes[JOB_AXI_ERROR], codes[JOB_ILLEGAL], codes[JOB_MEM_ERROR],
             codes[JOB_ABORTED]);
    $display("tb_enc_job: %0d coded-bit beats, %0d frames cut, %0d abort pulses, %0d resets",
             beats, cut_frames, aborts, resets);
    if ((u_env.u_job_check.held != '0 || u_env.g_rm_check[0].u_rm_check.held != '0) || codes[JOB_OK] == 0 || codes[JOB_AXI_ERROR] == 0 ||
        codes[JOB_ILLEGAL] == 0 || codes[JOB_MEM_ERROR] == 0 || codes[JOB_ABORTED] == 0 ||
        cut_frames == 0) begin
      $display("FAIL: jobs left after the drain, or a job code or a cut frame not reached");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
