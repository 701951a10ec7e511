module tb_job_stat;

  import fth_pkg::*;
  import fth_if_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned LOG_PORTS = 3;
  localparam logic [APB_ADDR_W-1:0] ADDR_SSR = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ESR = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_POP = 12'h158;

  logic                           clk;
  logic                           rst_n;
  logic                           sreq_valid;
  fth_status_t                    sreq;
  logic                           ereq_valid;
  fth_status_t                    ereq;
  logic                           wr_req_ready;
  logic                           wr_data_ready;
  logic                           wr_done_valid;
  fth_wr_done_t                   wr_done;
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic          [APB_ADDR_W-1:0] paddr;
  logic          [APB_DATA_W-1:0] pwdata;
  logic          [           3:0] pstrb;
  logic          [ LOG_PORTS-1:0] log_valid;
  fth_log_word_t [ LOG_PORTS-1:0] log_word;

  always #1 clk = ~clk;

  fth_job_stat_env u_env (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sreq_valid   (sreq_valid),
      .i_sreq         (sreq),
      .i_ereq_valid   (ereq_valid),
      .i_ereq         (ereq),
      .i_wr_req_ready (wr_req_ready),
      .i_wr_data_ready(wr_data_ready),
      .i_wr_done_valid(wr_done_valid),
      .i_wr_done      (wr_done),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_log_valid    (log_valid),
      .i_log_word     (log_word)
  );

  // HANDSHAKES OF THE LAST EDGE
  logic search_taken;
  logic encode_taken;

  always_ff @(posedge clk) begin
    search_taken <= sreq_valid && u_env.sreq_ready;
    encode_taken <= ereq_valid && u_env.ereq_ready;
  end

  // COUNTS
  int search_posts;
  int encode_posts;
  int failed_posts;
  int held_statuses;
  int full_waits;
  int wraps;
  int resets;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_env.ssr_inc) search_posts <= search_posts + 1;
      if (u_env.esr_inc) encode_posts <= encode_posts + 1;
      if (u_env.slog_valid) failed_posts <= failed_posts + 1;
      if (u_env.slog_valid && u_env.u_csr.u_log.slog_hold) held_statuses <= held_statuses + 1;
      if (sreq_valid && ring_full(u_env.ssr.prod, u_env.ssr.cons, u_env.ssr.size)) begin
        full_waits <= full_waits + 1;
      end
      if (u_env.ssr_inc && u_env.ssr.prod != '0 && ring_next(
              u_env.ssr.prod, u_env.ssr.size
          ) == '0) begin
        wraps <= wraps + 1;
      end
    end
  end

  // STIMULUS
  int pop_pct;
  int log_pct;
  int fail_pct;
  int cons_pct;

  task automatic apb_idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = 4'hF;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
  endtask

  // Ring setup after reset, while no status is offered
  task automatic set_up_rings();
    logic [APB_ADDR_W-1:0] block;
    for (int r = 0; r < 2; r++) begin
      block = (r == 0) ? ADDR_SSR : ADDR_ESR;
      #0.5;
      apb_write(block, {$urandom} & 32'hFFFF_FFF0);
      @(posedge clk);
      #0.5;
      apb_write(block + 12'h004, {24'd0, 8'($urandom)});
      @(posedge clk);
      #0.5;
      apb_write(block + 12'h008, 32'(1 + ($urandom % 3)));
      @(posedge clk);
    end
    #0.5;
    apb_idle();
    while (u_env.u_csr.u_log.u_ram.u_secded.scrub_r) begin
      @(posedge clk);
      #0.5;
    end
  endtask

  task automatic draw_regime();
    pop_pct  = ($urandom % 2 == 0) ? 40 : 2;
    log_pct  = ($urandom % 2 == 0) ? 30 : 0;
    fail_pct = 5 + $urandom % 40;
    cons_pct = 5 + $urandom % 40;
  endtask

  task automatic draw_cycle();
    apb_idle();

    // Software frees slots, pops the log, or leaves the bus idle
    if ($urandom % 100 < cons_pct) begin
      if ($urandom % 2 == 0) apb_write(ADDR_SSR + 12'h010, 32'(u_env.ssr.prod));
      else apb_write(ADDR_ESR + 12'h010, 32'(u_env.esr.prod));
    end else if ($urandom % 100 < pop_pct) begin
      apb_write(ADDR_ERRLOG_POP, 32'd1);
    end

    // Completions, each held until taken
    if (!sreq_valid || search_taken) begin
      sreq_valid = ($urandom % 3 == 0);
      sreq       = fth_status_t'({$urandom, $urandom, $urandom, $urandom});
    end
    if (!ereq_valid || encode_taken) begin
      ereq_valid = ($urandom % 3 == 0);
      ereq       = fth_status_t'({$urandom, $urandom, $urandom, $urandom});
    end

    // Write engine, within the latency that the progress bounds assume
    wr_req_ready = ($urandom % 3 == 0) || u_env.req_wait_r >= 4'(u_env.ENGINE_WAIT);
    wr_data_ready = ($urandom % 3 == 0) || u_env.data_wait_r >= 4'(u_env.ENGINE_WAIT);
    wr_done_valid = u_env.written &&
        (($urandom % 4 == 0) || u_env.done_wait_r >= 4'(u_env.DONE_WAIT));
    wr_done.job = '0;
    wr_done.resp  = ($urandom % 100 < fail_pct) ? (($urandom % 2 == 0) ? AXI_SLVERR : AXI_DECERR) :
        AXI_OKAY;

    // Other error log sources
    for (int k = 0; k < LOG_PORTS; k++) begin
      log_valid[k] = ($urandom % 100 < log_pct);
      log_word[k]  = '{kind: LOG_ECC, seq: 16'($urandom), default: '0};
    end
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    {sreq_valid, ereq_valid, wr_req_ready, wr_data_ready, wr_done_valid} = '0;
    log_valid = '0;
    apb_idle();
    repeat (3) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    @(posedge clk);
    set_up_rings();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clk = 1'b0;
    sreq = '0;
    ereq = '0;
    wr_done = '0;
    log_word = '0;
    reset_block();
    draw_regime();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #0.5;
      if ($urandom % 40_000 == 0) begin
        resets++;
        reset_block();
      end
      if (cycle % 5_000 == 0) draw_regime();
      draw_cycle();
      @(posedge clk);
    end

    $display("tb_job_stat: %0d search and %0d encode statuses posted", search_posts, encode_posts);
    $display("tb_job_stat: %0d failed writes, %0d of them held, %0d lap wraps", failed_posts,
             held_statuses, wraps);
    $display("tb_job_stat: %0d cycles waiting on a full ring, %0d resets", full_waits, resets);
    if (search_posts == 0 || encode_posts == 0 || failed_posts == 0 || held_statuses == 0 ||
        full_waits == 0 || wraps == 0) begin
      $display("FAIL: failed, held or full-ring cases not reached");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
