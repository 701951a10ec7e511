module fth_job_stat_env
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned ENGINE_WAIT = 2,  // cycles a write port handshake may wait
    parameter int unsigned DONE_WAIT   = 4,  // idle cycles before the done of a write
    parameter int unsigned LOG_PORTS   = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_sreq_valid,
    input fth_status_t i_sreq,
    input logic        i_ereq_valid,
    input fth_status_t i_ereq,

    input logic         i_wr_req_ready,
    input logic         i_wr_data_ready,
    input logic         i_wr_done_valid,
    input fth_wr_done_t i_wr_done,

    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,

    input logic          [LOG_PORTS-1:0] i_log_valid,
    input fth_log_word_t [LOG_PORTS-1:0] i_log_word
);

  localparam logic [APB_ADDR_W-1:0] ADDR_SSR = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_ESR = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_POP = 12'h158;
  localparam logic [APB_ADDR_W-1:0] CONS_OFFSET = 12'h010;

  // STATUS WRITER
  logic                         sreq_ready;
  logic                         ereq_ready;
  fth_ring_t                    ssr;
  fth_ring_t                    esr;
  logic                         hold_busy;
  logic                         ssr_inc;
  logic                         esr_inc;
  logic                         slog_valid;
  fth_status_t                  slog_status;
  logic                         wr_req_valid;
  fth_wr_req_t                  wr_req;
  logic                         wr_data_valid;
  logic        [AXI_DATA_W-1:0] wr_data;

  fth_dma_stat u_stat (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sreq_valid   (i_sreq_valid),
      .o_sreq_ready   (sreq_ready),
      .i_sreq         (i_sreq),
      .i_ereq_valid   (i_ereq_valid),
      .o_ereq_ready   (ereq_ready),
      .i_ereq         (i_ereq),
      .i_ssr          (ssr),
      .i_esr          (esr),
      .i_hold_busy    (hold_busy),
      .o_ssr_inc      (ssr_inc),
      .o_esr_inc      (esr_inc),
      .o_slog_valid   (slog_valid),
      .o_slog_status  (slog_status),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_data_valid(wr_data_valid),
      .i_wr_data_ready(i_wr_data_ready),
      .o_wr_data      (wr_data),
      .i_wr_done_valid(i_wr_done_valid),
      .i_wr_done      (i_wr_done)
  );

  // REGISTERS, RINGS AND ERROR LOG
  logic      [APB_DATA_W-1:0] unused_prdata;
  logic                       unused_pready;
  logic                       unused_pslverr;
  logic                       unused_irq;
  logic      [          15:0] unused_control;
  logic      [ LOG_PORTS-1:0] unused_log_ready;
  fth_ring_t                  unused_sdr;
  fth_ring_t                  unused_edr;

  fth_csr #(
      .LOG_PORTS(LOG_PORTS)
  ) u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (3'd0),
      .o_prdata       (unused_prdata),
      .o_pready       (unused_pready),
      .o_pslverr      (unused_pslverr),
      .o_irq          (unused_irq),
      .o_srch_en      (unused_control[0]),
      .o_enc_en       (unused_control[1]),
      .o_srch_abort   (unused_control[2]),
      .o_enc_abort    (unused_control[3]),
      .o_engine_en    (),
      .o_restart_limit(),
      .o_good_clear   (),
      .o_wdog_base    (),
      .o_wdog_scale   (),
      .o_threshold    (),
      .i_scrub_busy   (1'b0),
      .i_srch_idle    (1'b1),
      .i_enc_idle     (1'b1),
      .i_open_batches (2'd0),
      .i_engine_busy  ('0),
      .i_engine_quar  ('0),
      .o_sdr          (unused_sdr),
      .o_ssr          (ssr),
      .o_edr          (unused_edr),
      .o_esr          (esr),
      .o_srch_seq     (),
      .i_sdr_cons_inc (1'b0),
      .i_ssr_prod_inc (ssr_inc),
      .i_edr_cons_inc (1'b0),
      .i_esr_prod_inc (esr_inc),
      .i_cnt_inc      ('0),
      .i_log_valid    (i_log_valid),
      .o_log_ready    (unused_log_ready),
      .i_log_word     (i_log_word),
      .i_slog_valid   (slog_valid),
      .i_slog_status  (slog_status),
      .o_log_hold_busy(hold_busy)
  );

  assign unused_control[15:4] = '0;

  // HANDSHAKES SEEN BY THE RULES
  logic take_search;
  logic take_encode;
  logic sreq_wait_r;
  logic ereq_wait_r;
  fth_status_t sreq_r;
  fth_status_t ereq_r;

  assign take_search = i_sreq_valid & sreq_ready;
  assign take_encode = i_ereq_valid & ereq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sreq_wait_r <= 1'b0;
      ereq_wait_r <= 1'b0;
    end else begin
      sreq_wait_r <= i_sreq_valid & ~sreq_ready;
      ereq_wait_r <= i_ereq_valid & ~ereq_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    sreq_r <= i_sreq;
    ereq_r <= i_ereq;
  end

  // INPUT RULES
  logic                  apb_write;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic                  ssr_config;
  logic                  esr_config;
  logic                  write_legal;
  logic                  sreq_held;
  logic                  ereq_held;
  logic                  done_legal;
  logic                  kind_legal;
  logic                  quiet_legal;

  assign apb_write  = i_psel & i_penable & i_pwrite;
  assign apb_addr   = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign ssr_config = apb_addr >= ADDR_SSR && apb_addr <= ADDR_SSR + 12'h008;
  assign esr_config = apb_addr >= ADDR_ESR && apb_addr <= ADDR_ESR + 12'h008;

  // Base and size are written only while the ring is as reset leaves it,
  // index 0 of a lap with phase 1 and no status in flight, as when software
  // sets a ring up before it enables the block. Consumer indices and log
  // pops may be written at any time and with any value.
  logic search_settled;
  logic encode_settled;

  assign search_settled = u_stat.u_job_check.search_posts_r == '0 && !take_search &&
      !(u_stat.u_job_check.busy_r && !u_stat.u_job_check.encode_r);
  assign encode_settled = u_stat.u_job_check.encode_posts_r == '0 && !take_encode &&
      !(u_stat.u_job_check.busy_r && u_stat.u_job_check.encode_r);
  assign write_legal = !apb_write || (ssr_config && search_settled) ||
      (esr_config && encode_settled) ||
      apb_addr == ADDR_SSR + CONS_OFFSET || apb_addr == ADDR_ESR + CONS_OFFSET ||
      apb_addr == ADDR_ERRLOG_POP;

  assign sreq_held = !sreq_wait_r || (i_sreq_valid && i_sreq == sreq_r);
  assign ereq_held = !ereq_wait_r || (i_ereq_valid && i_ereq == ereq_r);

  // The write engine answers each status write once, after it has taken the
  // request and the beat. The checker already follows both handshakes.
  logic written;

  assign written = u_stat.u_job_check.busy_r && u_stat.u_job_check.req_seen_r &&
      u_stat.u_job_check.data_seen_r && !u_stat.u_job_check.done_seen_r;
  assign done_legal = !i_wr_done_valid || written;

  // No descriptor is fetched while the memories scrub after reset, so no
  // status is offered and no error is logged before the log RAM is ready.
  assign quiet_legal = !u_csr.u_log.u_ram.u_secded.scrub_r ||
      (!i_sreq_valid && !i_ereq_valid && i_log_valid == '0);

  always_comb begin
    kind_legal = 1'b1;
    for (int k = 0; k < LOG_PORTS; k++) begin
      if (i_log_valid[k] && i_log_word[k].kind == LOG_STATUS) kind_legal = 1'b0;
    end
  end

`ifdef FTH_JOB_PROGRESS
  // Write port latency, for the progress bounds only
  logic [3:0] req_wait_r;
  logic [3:0] data_wait_r;
  logic [3:0] done_wait_r;
  logic       engine_prompt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_wait_r  <= '0;
      data_wait_r <= '0;
      done_wait_r <= '0;
    end else begin
      req_wait_r  <= (wr_req_valid && !i_wr_req_ready) ? req_wait_r + 4'd1 : '0;
      data_wait_r <= (wr_data_valid && !i_wr_data_ready) ? data_wait_r + 4'd1 : '0;
      done_wait_r <= (written && !i_wr_done_valid) ? done_wait_r + 4'd1 : '0;
    end
  end

  assign engine_prompt = (!wr_req_valid || i_wr_req_ready || req_wait_r < 4'(ENGINE_WAIT)) &&
      (!wr_data_valid || i_wr_data_ready || data_wait_r < 4'(ENGINE_WAIT)) &&
      (!written || i_wr_done_valid || done_wait_r < 4'(DONE_WAIT));
`endif

`ifdef FORMAL
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb if (first_r) assume (!i_rst_n);

  m_write_legal :
  assume property (@(posedge i_clk) write_legal);
  m_sreq_held :
  assume property (@(posedge i_clk) !i_rst_n || sreq_held);
  m_ereq_held :
  assume property (@(posedge i_clk) !i_rst_n || ereq_held);
  m_done_after_write :
  assume property (@(posedge i_clk) !i_rst_n || done_legal);
  m_port_kind :
  assume property (@(posedge i_clk) kind_legal);
  m_quiet_in_scrub :
  assume property (@(posedge i_clk) !i_rst_n || quiet_legal);
`ifdef FTH_JOB_PROGRESS
  m_engine_prompt :
  assume property (@(posedge i_clk) !i_rst_n || engine_prompt);
`endif
`else
  m_write_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) write_legal);
  m_sreq_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) sreq_held);
  m_ereq_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ereq_held);
  m_done_after_write :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) done_legal);
  m_port_kind :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) kind_legal);
  m_quiet_in_scrub :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) quiet_legal);
`ifdef FTH_JOB_PROGRESS
  m_engine_prompt :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) engine_prompt);
`endif
`endif

endmodule
