// Fathom-SCL top level: registers, AXI manager, LLR ingest, compiler, search, engines, encoder and recovery.
module fth_top
  import fth_pkg::*;
  import fth_if_pkg::*;
  import fth_llr_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES  // 1 to MAX_ENGINES
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_irq,

    // APB4 subordinate
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4 manager
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // LLR stream
    input  logic                  i_llr_tvalid,
    output logic                  o_llr_tready,
    input  logic [LLR_DATA_W-1:0] i_llr_tdata,
    input  logic [ LLR_LANES-1:0] i_llr_tkeep,
    input  logic                  i_llr_tlast,
    input  logic [LLR_USER_W-1:0] i_llr_tuser,

    // Coded-bit stream
    output logic                 o_cb_tvalid,
    input  logic                 i_cb_tready,
    output logic [CB_DATA_W-1:0] o_cb_tdata,
    output logic                 o_cb_tlast,
    output logic [CB_USER_W-1:0] o_cb_tuser
);

  // Error log ports of fth_csr
  localparam int unsigned LOG_PORTS = 3;
  localparam int unsigned PORT_DMA = 0;
  localparam int unsigned PORT_LLR = 1;
  localparam int unsigned PORT_SRCH = 2;

  if (NUM_ENGINES < 1 || NUM_ENGINES > MAX_ENGINES) begin : g_engines_check
    $error("fth_top: NUM_ENGINES must be 1 to %0d", MAX_ENGINES);
  end

  // REGISTER SIDE
  logic                                                 srch_en;
  logic                                                 srch_en_r;
  logic                                                 seq_restart;
  logic                                                 enc_en;
  logic                                                 srch_abort;
  logic                                                 enc_abort;
  logic             [NUM_ENGINES-1:0]                   engine_en;
  logic             [            7:0]                   restart_limit;
  logic             [            7:0]                   good_clear;
  logic             [           15:0]                   wdog_base;
  logic             [            7:0]                   wdog_scale;
  logic             [     NUM_AL-1:0][        PM_W-1:0] threshold;
  logic                                                 scrub_busy;
  logic             [           31:0]                   now_r;
  logic                                                 srch_idle;
  logic             [            1:0]                   open_batches;
  logic             [NUM_ENGINES-1:0]                   engine_busy;
  fth_ring_t                                            sdr;
  fth_ring_t                                            ssr;
  fth_ring_t                                            edr;
  fth_ring_t                                            esr;
  logic             [BATCH_SEQ_W-1:0]                   srch_seq;
  logic                                                 sdr_cons_inc;
  logic                                                 ssr_prod_inc;
  logic                                                 edr_cons_inc;
  logic                                                 esr_prod_inc;
  logic             [    NUM_CNT-1:0][   CNT_INC_W-1:0] cnt_inc;
  logic             [  LOG_PORTS-1:0]                   log_valid;
  logic             [  LOG_PORTS-1:0]                   log_ready;
  fth_log_word_t    [  LOG_PORTS-1:0]                   log_word;
  logic                                                 slog_valid;
  fth_status_t                                          slog_status;
  logic                                                 log_hold_busy;

  // FTH_DMA COUNTS
  logic             [            1:0]                   dma_axi_err_inc;
  logic             [            1:0]                   dma_ecc_corr_inc;
  logic             [            1:0]                   dma_ecc_uncorr_inc;
  logic                                                 dma_log_drop;

  // SEARCH JOBS AND WRITES
  logic                                                 sjob_valid;
  logic                                                 sjob_ready;
  fth_srch_job_t                                        sjob;
  logic                                                 scand_valid;
  logic                                                 scand_ready;
  fth_cand_beat_t                                       scand;
  logic                                                 swr_req_valid;
  logic                                                 swr_req_ready;
  fth_wr_req_t                                          swr_req;
  logic                                                 swr_data_valid;
  logic                                                 swr_data_ready;
  logic             [ AXI_DATA_W-1:0]                   swr_data;
  logic                                                 swr_done_valid;
  fth_wr_done_t                                         swr_done;
  logic                                                 sstat_valid;
  logic                                                 sstat_ready;
  fth_status_t                                          sstat;

  // ENCODE JOBS
  logic                                                 ejob_valid;
  logic                                                 ejob_ready;
  fth_enc_job_t                                         ejob;
  logic                                                 epay_valid;
  logic                                                 epay_ready;
  fth_pay_beat_t                                        epay;
  logic                                                 estat_valid;
  logic                                                 estat_ready;
  fth_status_t                                          estat;
  logic                                                 emask_req_valid;
  logic                                                 emask_req_ready;
  fth_emask_req_t                                       emask_req;
  logic                                                 emask_valid;
  logic                                                 emask_ready;
  fth_emask_beat_t                                      emask;
  logic                                                 frame_valid;
  logic                                                 frame_ready;
  fth_enc_frame_t                                       frame;
  logic                                                 cw_valid;
  logic                                                 cw_ready;
  fth_cw_beat_t                                         cw;
  logic                                                 enc_idle;
  logic                                                 rm_idle;
  logic                                                 enc_ecc_corr;
  logic                                                 enc_ecc_uncorr;
  logic                                                 rm_ecc_corr;
  logic                                                 rm_ecc_uncorr;

  // FTH_LLR
  logic                                                 llr_batch_valid;
  logic                                                 llr_batch_ready;
  fth_llr_batch_t                                       llr_batch;
  logic                                                 llr_close_valid;
  logic             [     BANK_W-1:0]                   llr_close_bank;
  logic                                                 llr_release_valid;
  logic             [     BANK_W-1:0]                   llr_release_bank;
  logic                                                 llr_cand_valid;
  fth_llr_cand_t                                        llr_cand;
  logic                                                 llr_end_valid;
  logic             [     BANK_W-1:0]                   llr_end_bank;
  logic             [  CNT_INC_W-1:0]                   llr_drop_inc;
  logic             [  CNT_INC_W-1:0]                   llr_err_inc;
  logic             [  CNT_INC_W-1:0]                   llr_ecc_corr_inc;
  logic             [  CNT_INC_W-1:0]                   llr_ecc_uncorr_inc;

  // ENGINE LOADS
  logic             [NUM_ENGINES-1:0]                   load_req_valid;
  logic             [NUM_ENGINES-1:0]                   load_req_ready;
  fth_load_req_t    [NUM_ENGINES-1:0]                   load_req;
  logic             [NUM_ENGINES-1:0][      BANK_W-1:0] load_req_bank;
  logic             [NUM_ENGINES-1:0]                   load_valid;
  fth_llr_beat_t    [NUM_ENGINES-1:0]                   load_data;
  logic             [NUM_ENGINES-1:0]                   load_last;
  logic             [NUM_ENGINES-1:0]                   load_err;

  // COMPILES AND PROGRAM STREAMS
  logic                                                 cmp_valid;
  logic                                                 cmp_ready;
  fth_compile_req_t                                     cmp;
  logic             [  HYP_CNT_W-1:0]                   cmp_uses;
  logic                                                 cmp_done_valid;
  logic             [PROG_SLOT_W-1:0]                   cmp_slot;
  logic                                                 cmp_err;
  logic                                                 prog_release_valid;
  logic             [PROG_SLOT_W-1:0]                   prog_release_slot;
  logic             [  HYP_CNT_W-1:0]                   prog_release_count;
  logic             [NUM_ENGINES-1:0]                   prog_req_valid;
  logic             [NUM_ENGINES-1:0]                   prog_req_ready;
  fth_prog_req_t    [NUM_ENGINES-1:0]                   prog_req;
  logic             [NUM_ENGINES-1:0]                   prog_valid;
  logic             [NUM_ENGINES-1:0][     FRAME_W-1:0] prog_frame;
  logic             [NUM_ENGINES-1:0][ PROG_WORD_W-1:0] prog_data;
  logic             [NUM_ENGINES-1:0]                   prog_err;
  logic             [NUM_ENGINES-1:0][  NUM_FRAMES-1:0] prog_ready;
  logic             [NUM_ENGINES-1:0]                   prog_cancel_valid;
  logic             [NUM_ENGINES-1:0][     FRAME_W-1:0] prog_cancel_frame;
  logic                                                 frz_err_corr;
  logic                                                 frz_err_uncorr;

  // DISPATCH AND RESULTS
  logic             [NUM_ENGINES-1:0]                   disp_valid;
  logic             [NUM_ENGINES-1:0]                   disp_ready;
  fth_dispatch_t                                        disp;
  logic             [NUM_ENGINES-1:0][  NUM_FRAMES-1:0] frame_busy;
  logic             [NUM_ENGINES-1:0]                   res_valid;
  logic             [NUM_ENGINES-1:0]                   res_ready;
  fth_result_t      [NUM_ENGINES-1:0]                   res;
  logic                                                 flush_valid;
  logic             [     SLOT_W-1:0]                   flush_slot;
  logic             [NUM_ENGINES-1:0]                   pe_err_corr;
  logic             [NUM_ENGINES-1:0][PE_ERR_KINDS-1:0] pe_err_uncorr;

  // RECOVERY
  fth_frame_info_t  [NUM_ENGINES-1:0][  NUM_FRAMES-1:0] frame_info;
  logic             [NUM_ENGINES-1:0]                   restart_valid;
  logic             [NUM_ENGINES-1:0][     FRAME_W-1:0] restart_frame;
  logic             [NUM_ENGINES-1:0]                   restart_busy;
  logic             [NUM_ENGINES-1:0]                   engine_quar;
  logic             [NUM_ENGINES-1:0]                   engine_hold;
  logic             [NUM_ENGINES-1:0]                   wdog_event;
  logic             [NUM_ENGINES-1:0]                   restart_event;

  // CYCLE COUNTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 32'd1;
    end
  end

  // SEQUENCE RESTART
  // SRCH_SEQ clears when SRCH_EN is set, and the ingest sequence follows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srch_en_r <= 1'b0;
    end else begin
      srch_en_r <= srch_en;
    end
  end

  assign seq_restart = srch_en & ~srch_en_r;

  // REGISTERS
  fth_csr #(
      .NUM_ENGINES(NUM_ENGINES),
      .LOG_PORTS  (LOG_PORTS)
  ) u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .o_srch_en      (srch_en),
      .o_enc_en       (enc_en),
      .o_srch_abort   (srch_abort),
      .o_enc_abort    (enc_abort),
      .o_engine_en    (engine_en),
      .o_restart_limit(restart_limit),
      .o_good_clear   (good_clear),
      .o_wdog_base    (wdog_base),
      .o_wdog_scale   (wdog_scale),
      .o_threshold    (threshold),
      .i_scrub_busy   (scrub_busy),
      .i_srch_idle    (srch_idle),
      .i_enc_idle     (enc_idle & rm_idle),
      .i_open_batches (open_batches),
      .i_engine_busy  (engine_busy),
      .i_engine_quar  (engine_quar),
      .o_sdr          (sdr),
      .o_ssr          (ssr),
      .o_edr          (edr),
      .o_esr          (esr),
      .o_srch_seq     (srch_seq),
      .i_sdr_cons_inc (sdr_cons_inc),
      .i_ssr_prod_inc (ssr_prod_inc),
      .i_edr_cons_inc (edr_cons_inc),
      .i_esr_prod_inc (esr_prod_inc),
      .i_cnt_inc      (cnt_inc),
      .i_log_valid    (log_valid),
      .o_log_ready    (log_ready),
      .i_log_word     (log_word),
      .i_slog_valid   (slog_valid),
      .i_slog_status  (slog_status),
      .o_log_hold_busy(log_hold_busy)
  );

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_busy
    assign engine_busy[e] = |frame_busy[e];
  end

  // ERROR COUNTERS
  fth_top_cnt #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_cnt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dma_ecc_corr  (dma_ecc_corr_inc),
      .i_dma_ecc_uncorr(dma_ecc_uncorr_inc),
      .i_dma_axi_err   (dma_axi_err_inc),
      .i_dma_log_drop  (dma_log_drop),
      .i_llr_ecc_corr  (llr_ecc_corr_inc),
      .i_llr_ecc_uncorr(llr_ecc_uncorr_inc),
      .i_llr_drop      (llr_drop_inc),
      .i_llr_err       (llr_err_inc),
      .i_frz_ecc_corr  (frz_err_corr),
      .i_frz_ecc_uncorr(frz_err_uncorr),
      .i_pe_ecc_corr   (pe_err_corr),
      .i_pe_ecc_uncorr (pe_err_uncorr),
      .i_enc_ecc_corr  (enc_ecc_corr),
      .i_enc_ecc_uncorr(enc_ecc_uncorr),
      .i_rm_ecc_corr   (rm_ecc_corr),
      .i_rm_ecc_uncorr (rm_ecc_uncorr),
      .i_ras_wdog      (wdog_event),
      .i_ras_restart   (restart_event),
      .o_cnt_inc       (cnt_inc)
  );

  // SCRUB, WATCHDOGS AND QUARANTINE
  fth_ras #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_ras (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_scrub_busy   (scrub_busy),
      .i_engine_en    (engine_en),
      .i_restart_limit(restart_limit),
      .i_good_clear   (good_clear),
      .i_wdog_base    (wdog_base),
      .i_wdog_scale   (wdog_scale),
      .i_frame_busy   (frame_busy),
      .i_frame_info   (frame_info),
      .i_res_valid    (res_valid),
      .i_res_ready    (res_ready),
      .i_res          (res),
      .o_restart_valid(restart_valid),
      .o_restart_frame(restart_frame),
      .i_restart_busy (restart_busy),
      .o_engine_quar  (engine_quar),
      .o_engine_hold  (engine_hold),
      .o_wdog_event   (wdog_event),
      .o_restart_event(restart_event)
  );

  // AXI MANAGER
  fth_dma u_dma (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_axi_awvalid   (o_axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awlock    (o_axi_awlock),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (o_axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (o_axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .o_axi_arvalid   (o_axi_arvalid),
      .i_axi_arready   (i_axi_arready),
      .o_axi_arid      (o_axi_arid),
      .o_axi_araddr    (o_axi_araddr),
      .o_axi_arlen     (o_axi_arlen),
      .o_axi_arsize    (o_axi_arsize),
      .o_axi_arburst   (o_axi_arburst),
      .o_axi_arlock    (o_axi_arlock),
      .o_axi_arcache   (o_axi_arcache),
      .o_axi_arprot    (o_axi_arprot),
      .i_axi_rvalid    (i_axi_rvalid),
      .o_axi_rready    (o_axi_rready),
      .i_axi_rid       (i_axi_rid),
      .i_axi_rdata     (i_axi_rdata),
      .i_axi_rresp     (i_axi_rresp),
      .i_axi_rlast     (i_axi_rlast),
      .i_srch_en       (srch_en),
      .i_enc_en        (enc_en),
      .i_scrub_busy    (scrub_busy),
      .i_sdr           (sdr),
      .i_ssr           (ssr),
      .i_edr           (edr),
      .i_esr           (esr),
      .i_srch_seq      (srch_seq),
      .o_sdr_cons_inc  (sdr_cons_inc),
      .o_ssr_prod_inc  (ssr_prod_inc),
      .o_edr_cons_inc  (edr_cons_inc),
      .o_esr_prod_inc  (esr_prod_inc),
      .o_log_valid     (log_valid[PORT_DMA]),
      .i_log_ready     (log_ready[PORT_DMA]),
      .o_log_word      (log_word[PORT_DMA]),
      .o_slog_valid    (slog_valid),
      .o_slog_status   (slog_status),
      .i_log_hold_busy (log_hold_busy),
      .o_axi_err_inc   (dma_axi_err_inc),
      .o_ecc_corr_inc  (dma_ecc_corr_inc),
      .o_ecc_uncorr_inc(dma_ecc_uncorr_inc),
      .o_log_drop      (dma_log_drop),
      .o_sjob_valid    (sjob_valid),
      .i_sjob_ready    (sjob_ready),
      .o_sjob          (sjob),
      .o_scand_valid   (scand_valid),
      .i_scand_ready   (scand_ready),
      .o_scand         (scand),
      .i_swr_req_valid (swr_req_valid),
      .o_swr_req_ready (swr_req_ready),
      .i_swr_req       (swr_req),
      .i_swr_data_valid(swr_data_valid),
      .o_swr_data_ready(swr_data_ready),
      .i_swr_data      (swr_data),
      .o_swr_done_valid(swr_done_valid),
      .o_swr_done      (swr_done),
      .i_sstat_valid   (sstat_valid),
      .o_sstat_ready   (sstat_ready),
      .i_sstat         (sstat),
      .o_ejob_valid    (ejob_valid),
      .i_ejob_ready    (ejob_ready),
      .o_ejob          (ejob),
      .o_epay_valid    (epay_valid),
      .i_epay_ready    (epay_ready),
      .o_epay          (epay),
      .i_estat_valid   (estat_valid),
      .o_estat_ready   (estat_ready),
      .i_estat         (estat)
  );

  // LLR INGEST AND LOADS
  fth_llr #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_llr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_scrub_busy    (scrub_busy),
      .i_seq_restart   (seq_restart),
      .i_llr_tvalid    (i_llr_tvalid),
      .o_llr_tready    (o_llr_tready),
      .i_llr_tdata     (i_llr_tdata),
      .i_llr_tkeep     (i_llr_tkeep),
      .i_llr_tlast     (i_llr_tlast),
      .i_llr_tuser     (i_llr_tuser),
      .i_batch_valid   (llr_batch_valid),
      .o_batch_ready   (llr_batch_ready),
      .i_batch         (llr_batch),
      .i_close_valid   (llr_close_valid),
      .i_close_bank    (llr_close_bank),
      .i_release_valid (llr_release_valid),
      .i_release_bank  (llr_release_bank),
      .o_cand_valid    (llr_cand_valid),
      .o_cand          (llr_cand),
      .o_end_valid     (llr_end_valid),
      .o_end_bank      (llr_end_bank),
      .i_load_req_valid(load_req_valid),
      .o_load_req_ready(load_req_ready),
      .i_load_req      (load_req),
      .o_load_valid    (load_valid),
      .o_load_data     (load_data),
      .o_load_last     (load_last),
      .o_load_err      (load_err),
      .o_cnt_drop_inc  (llr_drop_inc),
      .o_cnt_err_inc   (llr_err_inc),
      .o_ecc_corr_inc  (llr_ecc_corr_inc),
      .o_ecc_uncorr_inc(llr_ecc_uncorr_inc),
      .o_log_valid     (log_valid[PORT_LLR]),
      .i_log_ready     (log_ready[PORT_LLR]),
      .o_log_word      (log_word[PORT_LLR])
  );

  // NODE COMPILER AND PROGRAM STORE
  fth_frz #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_frz (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmp_valid        (cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .i_cmp_uses         (cmp_uses),
      .o_cmp_done_valid   (cmp_done_valid),
      .o_cmp_slot         (cmp_slot),
      .o_cmp_err          (cmp_err),
      .i_release_valid    (prog_release_valid),
      .i_release_slot     (prog_release_slot),
      .i_release_count    (prog_release_count),
      .i_prog_req_valid   (prog_req_valid),
      .o_prog_req_ready   (prog_req_ready),
      .i_prog_req         (prog_req),
      .o_prog_valid       (prog_valid),
      .o_prog_frame       (prog_frame),
      .o_prog_data        (prog_data),
      .o_prog_err         (prog_err),
      .i_prog_ready       (prog_ready),
      .i_prog_cancel_valid(prog_cancel_valid),
      .i_prog_cancel_frame(prog_cancel_frame),
      .i_emask_req_valid  (emask_req_valid),
      .o_emask_req_ready  (emask_req_ready),
      .i_emask_req        (emask_req),
      .o_emask_valid      (emask_valid),
      .i_emask_ready      (emask_ready),
      .o_emask            (emask),
      .o_err_corr         (frz_err_corr),
      .o_err_uncorr       (frz_err_uncorr)
  );

  // DECODER ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    fth_pe u_pe (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_disp_valid       (disp_valid[e]),
        .o_disp_ready       (disp_ready[e]),
        .i_disp             (disp),
        .o_load_req_valid   (load_req_valid[e]),
        .i_load_req_ready   (load_req_ready[e]),
        .o_load_req         (load_req[e]),
        .i_load_valid       (load_valid[e]),
        .i_load_data        (load_data[e]),
        .i_load_last        (load_last[e]),
        .i_load_err         (load_err[e]),
        .o_prog_req_valid   (prog_req_valid[e]),
        .i_prog_req_ready   (prog_req_ready[e]),
        .o_prog_req         (prog_req[e]),
        .i_prog_valid       (prog_valid[e]),
        .i_prog_frame       (prog_frame[e]),
        .i_prog_data        (prog_data[e]),
        .i_prog_err         (prog_err[e]),
        .o_prog_ready       (prog_ready[e]),
        .o_prog_cancel_valid(prog_cancel_valid[e]),
        .o_prog_cancel_frame(prog_cancel_frame[e]),
        .o_res_valid        (res_valid[e]),
        .i_res_ready        (res_ready[e]),
        .o_res              (res[e]),
        .i_flush_valid      (flush_valid),
        .i_flush_slot       (flush_slot),
        .i_restart_valid    (restart_valid[e]),
        .i_restart_frame    (restart_frame[e]),
        .o_restart_busy     (restart_busy[e]),
        .o_frame_busy       (frame_busy[e]),
        .o_frame_info       (frame_info[e]),
        .o_err_corr         (pe_err_corr[e]),
        .o_err_uncorr       (pe_err_uncorr[e])
    );

    assign load_req_bank[e] = load_req[e].bank;
  end

  // SEARCH UNIT
  fth_srch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_srch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_engine_en         (engine_en),
      .i_engine_quar       (engine_hold),
      .i_srch_abort        (srch_abort),
      .i_threshold         (threshold),
      .o_srch_idle         (srch_idle),
      .o_open_batches      (open_batches),
      .i_sjob_valid        (sjob_valid),
      .o_sjob_ready        (sjob_ready),
      .i_sjob              (sjob),
      .i_scand_valid       (scand_valid),
      .o_scand_ready       (scand_ready),
      .i_scand             (scand),
      .o_swr_req_valid     (swr_req_valid),
      .i_swr_req_ready     (swr_req_ready),
      .o_swr_req           (swr_req),
      .o_swr_data_valid    (swr_data_valid),
      .i_swr_data_ready    (swr_data_ready),
      .o_swr_data          (swr_data),
      .i_swr_done_valid    (swr_done_valid),
      .i_swr_done          (swr_done),
      .o_sstat_valid       (sstat_valid),
      .i_sstat_ready       (sstat_ready),
      .o_sstat             (sstat),
      .o_llr_batch_valid   (llr_batch_valid),
      .i_llr_batch_ready   (llr_batch_ready),
      .o_llr_batch         (llr_batch),
      .o_llr_close_valid   (llr_close_valid),
      .o_llr_close_bank    (llr_close_bank),
      .o_llr_release_valid (llr_release_valid),
      .o_llr_release_bank  (llr_release_bank),
      .i_llr_cand_valid    (llr_cand_valid),
      .i_llr_cand          (llr_cand),
      .i_llr_end_valid     (llr_end_valid),
      .i_llr_end_bank      (llr_end_bank),
      .i_load_req_valid    (load_req_valid),
      .i_load_req_ready    (load_req_ready),
      .i_load_req_bank     (load_req_bank),
      .i_load_last         (load_last),
      .o_cmp_valid         (cmp_valid),
      .i_cmp_ready         (cmp_ready),
      .o_cmp               (cmp),
      .o_cmp_uses          (cmp_uses),
      .i_cmp_done_valid    (cmp_done_valid),
      .i_cmp_slot          (cmp_slot),
      .i_cmp_err           (cmp_err),
      .o_prog_release_valid(prog_release_valid),
      .o_prog_release_slot (prog_release_slot),
      .o_prog_release_count(prog_release_count),
      .o_disp_valid        (disp_valid),
      .i_disp_ready        (disp_ready),
      .o_disp              (disp),
      .i_frame_busy        (frame_busy),
      .i_res_valid         (res_valid),
      .o_res_ready         (res_ready),
      .i_res               (res),
      .o_flush_valid       (flush_valid),
      .o_flush_slot        (flush_slot),
      .o_log_valid         (log_valid[PORT_SRCH]),
      .i_log_ready         (log_ready[PORT_SRCH]),
      .o_log_word          (log_word[PORT_SRCH])
  );

  // ENCODER
  fth_enc u_enc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_now            (now_r),
      .i_enc_abort      (enc_abort),
      .i_ejob_valid     (ejob_valid),
      .o_ejob_ready     (ejob_ready),
      .i_ejob           (ejob),
      .i_epay_valid     (epay_valid),
      .o_epay_ready     (epay_ready),
      .i_epay           (epay),
      .o_emask_req_valid(emask_req_valid),
      .i_emask_req_ready(emask_req_ready),
      .o_emask_req      (emask_req),
      .i_emask_valid    (emask_valid),
      .o_emask_ready    (emask_ready),
      .i_emask          (emask),
      .o_frame_valid    (frame_valid),
      .i_frame_ready    (frame_ready),
      .o_frame          (frame),
      .o_cw_valid       (cw_valid),
      .i_cw_ready       (cw_ready),
      .o_cw             (cw),
      .o_idle           (enc_idle),
      .o_ecc_corr       (enc_ecc_corr),
      .o_ecc_uncorr     (enc_ecc_uncorr)
  );

  // RATE MATCHER AND CODED-BIT STREAM
  fth_rm u_rm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (now_r),
      .i_enc_abort  (enc_abort),
      .i_frame_valid(frame_valid),
      .o_frame_ready(frame_ready),
      .i_frame      (frame),
      .i_cw_valid   (cw_valid),
      .o_cw_ready   (cw_ready),
      .i_cw         (cw),
      .o_cb_tvalid  (o_cb_tvalid),
      .i_cb_tready  (i_cb_tready),
      .o_cb_tdata   (o_cb_tdata),
      .o_cb_tlast   (o_cb_tlast),
      .o_cb_tuser   (o_cb_tuser),
      .o_estat_valid(estat_valid),
      .i_estat_ready(estat_ready),
      .o_estat      (estat),
      .o_idle       (rm_idle),
      .o_ecc_corr   (rm_ecc_corr),
      .o_ecc_uncorr (rm_ecc_uncorr)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Nothing is accepted or started while reset is sampled
  a_quiet_in_reset :
  assert property (!i_rst_n |-> !o_pready && !o_llr_tready && !o_axi_arvalid && !o_axi_awvalid &&
                   !o_axi_wvalid && !o_axi_rready && !o_axi_bready && !o_cb_tvalid);

  a_no_tready_in_scrub :
  assert property (scrub_busy |-> !o_llr_tready);

  // AXI valids hold their payload until ready
  a_ar_stable :
  assert property (disable iff (!i_rst_n) o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid &&
                   $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));

  a_aw_stable :
  assert property (disable iff (!i_rst_n) o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid &&
                   $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ));

  a_w_stable :
  assert property (disable iff (!i_rst_n) o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wlast}
  ));

  a_cb_stable :
  assert property (disable iff (!i_rst_n) o_cb_tvalid && !i_cb_tready |=> o_cb_tvalid && $stable(
      {o_cb_tdata, o_cb_tlast, o_cb_tuser}
  ));

  // Named frame has no result on the port
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_check_restart
    a_restart_named_not_ending :
    assert property (disable iff (!i_rst_n)
        restart_valid[e] && res_valid[e] |->
        res[e].slot != frame_info[e][restart_frame[e]].slot ||
        res[e].hyp != frame_info[e][restart_frame[e]].hyp);
  end
`endif

endmodule
