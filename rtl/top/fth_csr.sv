// APB register file with ring indices, interrupt coalescing and error counters.
module fth_csr
  import fth_pkg::*;
  import fth_if_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = MAX_ENGINES,
    parameter int unsigned LOG_PORTS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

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

    output logic o_irq,

    output logic                             o_srch_en,
    output logic                             o_enc_en,
    output logic                             o_srch_abort,
    output logic                             o_enc_abort,
    output logic [NUM_ENGINES-1:0]           o_engine_en,
    output logic [            7:0]           o_restart_limit,
    output logic [            7:0]           o_good_clear,
    output logic [           15:0]           o_wdog_base,
    output logic [            7:0]           o_wdog_scale,
    output logic [     NUM_AL-1:0][PM_W-1:0] o_threshold,

    input logic                   i_scrub_busy,
    input logic                   i_srch_idle,
    input logic                   i_enc_idle,
    input logic [            1:0] i_open_batches,
    input logic [NUM_ENGINES-1:0] i_engine_busy,
    input logic [NUM_ENGINES-1:0] i_engine_quar,

    output fth_ring_t                   o_sdr,
    output fth_ring_t                   o_ssr,
    output fth_ring_t                   o_edr,
    output fth_ring_t                   o_esr,
    output logic      [BATCH_SEQ_W-1:0] o_srch_seq,
    input  logic                        i_sdr_cons_inc,
    input  logic                        i_ssr_prod_inc,
    input  logic                        i_edr_cons_inc,
    input  logic                        i_esr_prod_inc,

    input logic [NUM_CNT-1:0][CNT_INC_W-1:0] i_cnt_inc,

    input  logic          [LOG_PORTS-1:0] i_log_valid,
    output logic          [LOG_PORTS-1:0] o_log_ready,
    input  fth_log_word_t [LOG_PORTS-1:0] i_log_word,
    input  logic                          i_slog_valid,
    input  fth_status_t                   i_slog_status,
    output logic                          o_log_hold_busy
);

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ENGINE_EN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_ENGINE_STATE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_RESTART_CFG = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WDOG_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING = 12'h040;  // four blocks of 0x20
  localparam logic [APB_ADDR_W-1:0] ADDR_SRCH_SEQ = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_THR = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] ADDR_COAL_COUNT = 12'h0E8;
  localparam logic [APB_ADDR_W-1:0] ADDR_COAL_TIMER = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT = 12'h100;  // NUM_CNT words
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_STAT = 12'h140;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_DATA = 12'h144;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERRLOG_POP = 12'h158;

  localparam logic [31:0] ID_VALUE = 32'h4653_4C31;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [NUM_ENGINES-1:0] ENGINE_EN_RESET = '1;
  localparam logic [7:0] RESTART_LIMIT_RESET = 8'h04;
  localparam logic [7:0] GOOD_CLEAR_RESET = 8'h10;
  localparam logic [15:0] WDOG_BASE_RESET = 16'h0100;
  localparam logic [7:0] WDOG_SCALE_RESET = 8'h04;
  localparam logic [PM_W-1:0] THR_RESET = PM_W'(PM_MAX);
  localparam logic [7:0] COAL_COUNT_RESET = 8'd1;

  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned RING_SDR = 0;
  localparam int unsigned RING_SSR = 1;
  localparam int unsigned RING_EDR = 2;
  localparam int unsigned RING_ESR = 3;
  localparam int unsigned LOG_WORDS = 5;
  localparam int unsigned IRQ_BITS = 3;
  localparam int unsigned NUM_DONE = 2;  // SRCH_DONE and ENC_DONE

  typedef enum logic [2:0] {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_e;

  // CONTROL REGISTERS
  logic                                              srch_en_r;
  logic                                              enc_en_r;
  logic                                              srch_abort_r;
  logic                                              enc_abort_r;
  logic           [NUM_ENGINES-1:0]                  engine_en_r;
  logic           [            7:0]                  restart_limit_r;
  logic           [            7:0]                  good_clear_r;
  logic           [           15:0]                  wdog_base_r;
  logic           [            7:0]                  wdog_scale_r;
  logic           [     NUM_AL-1:0][       PM_W-1:0] thr_r;
  logic           [   IRQ_BITS-1:0]                  irq_status_r;
  logic           [   IRQ_BITS-1:0]                  irq_enable_r;
  logic           [            7:0]                  coal_count_r;
  logic           [           15:0]                  coal_timer_r;
  logic                                              irq_r;

  // RING REGISTERS
  // sw_idx is the index software owns (descriptor PROD, status CONS) and
  // hw_idx the one the block advances (descriptor CONS, status PROD).
  logic           [  NUM_RINGS-1:0][     LINE_W-1:0] ring_base_r;
  logic           [  NUM_RINGS-1:0][RING_SIZE_W-1:0] ring_size_r;
  logic           [  NUM_RINGS-1:0][ RING_IDX_W-1:0] ring_sw_idx_r;
  logic           [  NUM_RINGS-1:0][ RING_IDX_W-1:0] ring_hw_idx_r;
  logic           [  NUM_RINGS-1:0]                  ring_phase_r;
  logic           [  NUM_RINGS-1:0]                  ring_inc;
  logic           [BATCH_SEQ_W-1:0]                  srch_seq_r;

  // COUNTERS AND LOG
  logic           [    NUM_CNT-1:0][      CNT_W-1:0] cnt_r;
  logic           [    NUM_CNT-1:0][    CNT_INC_W:0] cnt_add;
  logic           [            4:0]                  log_count;
  fth_log_entry_t                                    log_head;
  logic                                              log_push;
  logic                                              log_drop;
  logic                                              log_corr;
  logic                                              log_uncorr;
  logic                                              log_pop;

  // APB DECODE
  logic                                              access;
  logic                                              write;
  logic           [ APB_ADDR_W-1:0]                  addr;
  access_e                                           acc_type;
  logic           [ APB_DATA_W-1:0]                  read_word;
  logic           [ APB_DATA_W-1:0]                  reset_word;
  logic                                              capture;
  logic           [ APB_DATA_W-1:0]                  prdata_r;
  logic                                              pslverr_r;
  logic           [ APB_DATA_W-1:0]                  byte_mask;
  logic           [ APB_DATA_W-1:0]                  merged;
  logic                                              unused_apb;

  assign access     = i_psel & i_penable & i_rst_n;
  assign write      = access & i_pwrite;
  assign addr       = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign unused_apb = ^{i_pprot, i_paddr[1:0]};

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign byte_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  // A write merges the strobed bytes into the current value of the same
  // register, so RW fields keep their unstrobed bytes.
  assign merged = (read_word & ~byte_mask) | (i_pwdata & byte_mask);

  // READ MUX AND ACCESS TYPE
  always_comb begin
    read_word = '0;
    acc_type  = ACC_NONE;
    unique case (addr)
      ADDR_ID: begin
        read_word = ID_VALUE;
        acc_type  = ACC_RO;
      end
      ADDR_VERSION: begin
        read_word = VERSION_VALUE;
        acc_type  = ACC_RO;
      end
      ADDR_CTRL: begin
        read_word = {30'd0, enc_en_r, srch_en_r};
        acc_type  = ACC_RW;
      end
      ADDR_CMD: acc_type = ACC_WO;
      ADDR_STATUS: begin
        read_word = {26'd0, i_open_batches, 1'b0, i_enc_idle, i_srch_idle, i_scrub_busy};
        acc_type  = ACC_RO;
      end
      ADDR_ENGINE_EN: begin
        read_word = 32'(engine_en_r);
        acc_type  = ACC_RW;
      end
      ADDR_ENGINE_STATE: begin
        read_word = {20'd0, MAX_ENGINES'(i_engine_quar), 4'd0, MAX_ENGINES'(i_engine_busy)};
        acc_type  = ACC_RO;
      end
      ADDR_RESTART_CFG: begin
        read_word = {8'd0, good_clear_r, 8'd0, restart_limit_r};
        acc_type  = ACC_RW;
      end
      ADDR_WDOG_CFG: begin
        read_word = {8'd0, wdog_scale_r, wdog_base_r};
        acc_type  = ACC_RW;
      end
      ADDR_SRCH_SEQ: begin
        read_word = 32'(srch_seq_r);
        acc_type  = ACC_RO;
      end
      ADDR_IRQ_STATUS: begin
        read_word = 32'(irq_status_r);
        acc_type  = ACC_W1C;
      end
      ADDR_IRQ_ENABLE: begin
        read_word = 32'(irq_enable_r);
        acc_type  = ACC_RW;
      end
      ADDR_COAL_COUNT: begin
        read_word = 32'(coal_count_r);
        acc_type  = ACC_RW;
      end
      ADDR_COAL_TIMER: begin
        read_word = 32'(coal_timer_r);
        acc_type  = ACC_RW;
      end
      ADDR_ERRLOG_STAT: begin
        read_word = {23'd0, o_log_hold_busy, 3'd0, log_count};
        acc_type  = ACC_RO;
      end
      ADDR_ERRLOG_POP: acc_type = ACC_WO;
      default: ;
    endcase

    // RING BLOCKS
    for (int r = 0; r < NUM_RINGS; r++) begin
      logic [APB_ADDR_W-1:0] block;
      logic                  is_status;
      block     = ADDR_RING + APB_ADDR_W'(32 * r);
      is_status = (r == RING_SSR) || (r == RING_ESR);
      if (addr == block) begin
        read_word = {ring_base_r[r][27:0], 4'd0};
        acc_type  = ACC_RW;
      end else if (addr == block + 12'h004) begin
        read_word = {24'd0, ring_base_r[r][LINE_W-1:28]};
        acc_type  = ACC_RW;
      end else if (addr == block + 12'h008) begin
        read_word = 32'(ring_size_r[r]);
        acc_type  = ACC_RW;
      end else if (addr == block + 12'h00C) begin
        read_word = 32'(is_status ? ring_hw_idx_r[r] : ring_sw_idx_r[r]);
        acc_type  = is_status ? ACC_RO : ACC_RW;
      end else if (addr == block + 12'h010) begin
        read_word = 32'(is_status ? ring_sw_idx_r[r] : ring_hw_idx_r[r]);
        acc_type  = is_status ? ACC_RW : ACC_RO;
      end
    end

    // THRESHOLDS
    for (int t = 0; t < NUM_AL; t++) begin
      if (addr == ADDR_THR + APB_ADDR_W'(4 * t)) begin
        read_word = 32'(thr_r[t]);
        acc_type  = ACC_RW;
      end
    end

    // COUNTERS
    for (int c = 0; c < NUM_CNT; c++) begin
      if (addr == ADDR_CNT + APB_ADDR_W'(4 * c)) begin
        read_word = cnt_r[c];
        acc_type  = ACC_RO;
      end
    end

    // ERROR LOG HEAD
    for (int w = 0; w < LOG_WORDS; w++) begin
      if (addr == ADDR_ERRLOG_DATA + APB_ADDR_W'(4 * w)) begin
        read_word = log_head[32*w+:32];
        acc_type  = ACC_RO;
      end
    end
  end

  // RESET VALUES
  // An access whose setup phase is sampled in reset completes in the first
  // cycle after it, so the read takes the value the register gets from reset.
  always_comb begin
    reset_word = '0;
    case (addr)
      ADDR_ID: reset_word = ID_VALUE;
      ADDR_VERSION: reset_word = VERSION_VALUE;
      ADDR_STATUS, ADDR_ENGINE_STATE: reset_word = read_word;
      ADDR_ENGINE_EN: reset_word = 32'(ENGINE_EN_RESET);
      ADDR_RESTART_CFG: reset_word = {8'd0, GOOD_CLEAR_RESET, 8'd0, RESTART_LIMIT_RESET};
      ADDR_WDOG_CFG: reset_word = {8'd0, WDOG_SCALE_RESET, WDOG_BASE_RESET};
      ADDR_COAL_COUNT: reset_word = 32'(COAL_COUNT_RESET);
      default: ;
    endcase
    for (int t = 0; t < NUM_AL; t++) begin
      if (addr == ADDR_THR + APB_ADDR_W'(4 * t)) reset_word = 32'(THR_RESET);
    end
  end

  // APB RESPONSE
  // PRDATA and PSLVERR come from flops loaded at every edge that a selected
  // transfer does not complete at, which is the setup edge and any edge of an
  // access phase held in reset. PADDR is stable from setup to completion, so
  // the access phase needs no wait state. PREADY follows the reset input, so
  // an access completes in its first access phase from the first cycle after
  // reset. That path is a feedthrough with no logic.
  assign capture = i_psel & ~access;

  always_ff @(posedge i_clk) begin
    pslverr_r <= capture & ((acc_type == ACC_NONE) | (i_pwrite & (acc_type == ACC_RO)));
    if (capture && !i_pwrite && acc_type != ACC_WO) prdata_r <= i_rst_n ? read_word : reset_word;
    else prdata_r <= '0;
  end

  assign o_pready  = i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;

  // WRITE STROBES PER REGISTER
  logic write_rw;
  logic write_ctrl;
  logic write_cmd;
  logic write_irq_status;

  assign write_rw         = write & (acc_type == ACC_RW);
  assign write_ctrl       = write_rw & (addr == ADDR_CTRL);
  assign write_cmd        = write & (addr == ADDR_CMD);
  assign write_irq_status = write & (addr == ADDR_IRQ_STATUS);
  assign log_pop          = write & (addr == ADDR_ERRLOG_POP) & i_pwdata[0];

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srch_en_r       <= 1'b0;
      enc_en_r        <= 1'b0;
      srch_abort_r    <= 1'b0;
      enc_abort_r     <= 1'b0;
      engine_en_r     <= ENGINE_EN_RESET;
      restart_limit_r <= RESTART_LIMIT_RESET;
      good_clear_r    <= GOOD_CLEAR_RESET;
      wdog_base_r     <= WDOG_BASE_RESET;
      wdog_scale_r    <= WDOG_SCALE_RESET;
      thr_r           <= {NUM_AL{THR_RESET}};
      irq_enable_r    <= '0;
      coal_count_r    <= COAL_COUNT_RESET;
      coal_timer_r    <= '0;
    end else begin
      srch_abort_r <= write_cmd & i_pwdata[0];
      enc_abort_r  <= write_cmd & i_pwdata[1];
      if (write_ctrl) begin
        srch_en_r <= merged[0];
        enc_en_r  <= merged[1];
      end
      if (write_rw) begin
        unique case (addr)
          ADDR_ENGINE_EN: engine_en_r <= merged[NUM_ENGINES-1:0];
          ADDR_RESTART_CFG: begin
            restart_limit_r <= merged[7:0];
            good_clear_r    <= merged[23:16];
          end
          ADDR_WDOG_CFG: begin
            wdog_base_r  <= merged[15:0];
            wdog_scale_r <= merged[23:16];
          end
          ADDR_IRQ_ENABLE: irq_enable_r <= merged[IRQ_BITS-1:0];
          ADDR_COAL_COUNT: coal_count_r <= merged[7:0];
          ADDR_COAL_TIMER: coal_timer_r <= merged[15:0];
          default: ;
        endcase
        for (int t = 0; t < NUM_AL; t++) begin
          if (addr == ADDR_THR + APB_ADDR_W'(4 * t)) thr_r[t] <= merged[PM_W-1:0];
        end
      end
    end
  end

  // RINGS
  assign ring_inc = {i_esr_prod_inc, i_edr_cons_inc, i_ssr_prod_inc, i_sdr_cons_inc};

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    localparam logic [APB_ADDR_W-1:0] BLOCK = ADDR_RING + APB_ADDR_W'(32 * r);
    localparam bit IS_STATUS = (r == RING_SSR) || (r == RING_ESR);
    localparam logic [APB_ADDR_W-1:0] SW_IDX_ADDR = IS_STATUS ? BLOCK + 12'h010 : BLOCK + 12'h00C;

    logic [RING_IDX_W-1:0] hw_next;

    assign hw_next = ring_next(ring_hw_idx_r[r], ring_size_r[r]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_base_r[r]   <= '0;
        ring_size_r[r]   <= '0;
        ring_sw_idx_r[r] <= '0;
        ring_hw_idx_r[r] <= '0;
        ring_phase_r[r]  <= 1'b1;
      end else begin
        if (write_rw && addr == BLOCK) ring_base_r[r][27:0] <= merged[31:4];
        if (write_rw && addr == BLOCK + 12'h004) ring_base_r[r][LINE_W-1:28] <= merged[7:0];
        if (write_rw && addr == BLOCK + 12'h008) ring_size_r[r] <= merged[RING_SIZE_W-1:0];
        if (write_rw && addr == SW_IDX_ADDR) ring_sw_idx_r[r] <= merged[RING_IDX_W-1:0];
        if (ring_inc[r]) begin
          ring_hw_idx_r[r] <= hw_next;
          if (hw_next == '0) ring_phase_r[r] <= ~ring_phase_r[r];
        end
      end
    end
  end

  // The sequence number restarts when SRCH_EN is set, and the restart wins
  // over a descriptor consumed in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) srch_seq_r <= '0;
    else if (write_ctrl && merged[0] && !srch_en_r) srch_seq_r <= '0;
    else if (i_sdr_cons_inc) srch_seq_r <= srch_seq_r + BATCH_SEQ_W'(1);
  end

  // INTERRUPT COALESCING
  logic [NUM_DONE-1:0] done_post;
  logic [NUM_DONE-1:0] done_set;

  assign done_post = {i_esr_prod_inc, i_ssr_prod_inc};

  for (genvar t = 0; t < NUM_DONE; t++) begin : g_coal
    logic [ 7:0] pending_r;  // statuses posted while the bit was clear
    logic [15:0] timer_r;
    logic        timer_run_r;
    logic        open;
    logic [ 7:0] pending_nxt;
    logic [15:0] timer_nxt;
    logic        count_hit;
    logic        timer_hit;

    // Statuses posted while the bit is set are covered by that interrupt.
    assign open        = ~irq_status_r[t] | (write_irq_status & i_pwdata[t]);
    assign pending_nxt = (pending_r == 8'hFF) ? pending_r : pending_r + 8'(done_post[t]);
    assign timer_nxt   = timer_run_r ? timer_r + 16'd1 : 16'd0;
    assign count_hit   = (coal_count_r != '0) && (pending_nxt >= coal_count_r);
    assign timer_hit   = (coal_timer_r != '0) && timer_run_r && (timer_r >= coal_timer_r);
    assign done_set[t] = open & (count_hit | timer_hit);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r   <= '0;
        timer_r     <= '0;
        timer_run_r <= 1'b0;
      end else if (!open || done_set[t]) begin
        pending_r   <= '0;
        timer_r     <= '0;
        timer_run_r <= 1'b0;
      end else begin
        pending_r <= pending_nxt;
        if (timer_run_r) timer_r <= timer_nxt;
        else if (done_post[t]) begin
          timer_r     <= 16'd1;
          timer_run_r <= 1'b1;
        end
      end
    end
  end

  // Hardware sets win over a W1C in the same cycle, so no event is lost.
  logic [IRQ_BITS-1:0] irq_set;

  assign irq_set = {log_push, done_set};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      for (int b = 0; b < IRQ_BITS; b++) begin
        if (irq_set[b]) irq_status_r[b] <= 1'b1;
        else if (write_irq_status && i_pwdata[b]) irq_status_r[b] <= 1'b0;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r & i_rst_n;

  // ERROR COUNTERS
  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) cnt_add[c] = (CNT_INC_W + 1)'(i_cnt_inc[c]);
    cnt_add[CNT_ECC_CORR]   = cnt_add[CNT_ECC_CORR] + (CNT_INC_W + 1)'(log_corr);
    cnt_add[CNT_ECC_UNCORR] = cnt_add[CNT_ECC_UNCORR] + (CNT_INC_W + 1)'(log_uncorr);
    cnt_add[CNT_UNC_LOG]    = cnt_add[CNT_UNC_LOG] + (CNT_INC_W + 1)'(log_uncorr);
    cnt_add[CNT_LOG_DROP]   = cnt_add[CNT_LOG_DROP] + (CNT_INC_W + 1)'(log_drop);
  end

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    logic [CNT_W:0] sum;

    assign sum = {1'b0, cnt_r[c]} + (CNT_W + 1)'(cnt_add[c]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) cnt_r[c] <= '0;
      else cnt_r[c] <= sum[CNT_W] ? '1 : sum[CNT_W-1:0];
    end
  end

  // ERROR LOG
  fth_csr_log #(
      .PORTS(LOG_PORTS)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_log_valid  (i_log_valid),
      .o_log_ready  (o_log_ready),
      .i_log_word   (i_log_word),
      .i_slog_valid (i_slog_valid),
      .i_slog_status(i_slog_status),
      .o_hold_busy  (o_log_hold_busy),
      .i_pop        (log_pop),
      .o_count      (log_count),
      .o_head       (log_head),
      .o_push       (log_push),
      .o_drop       (log_drop),
      .o_err_corr   (log_corr),
      .o_err_uncorr (log_uncorr)
  );

  // OUTPUTS
  assign o_srch_en = srch_en_r;
  assign o_enc_en = enc_en_r;
  assign o_srch_abort = srch_abort_r;
  assign o_enc_abort = enc_abort_r;
  assign o_engine_en = engine_en_r;
  assign o_restart_limit = restart_limit_r;
  assign o_good_clear = good_clear_r;
  assign o_wdog_base = wdog_base_r;
  assign o_wdog_scale = wdog_scale_r;
  assign o_threshold = thr_r;
  assign o_srch_seq = srch_seq_r;

  assign o_sdr = '{
          base: ring_base_r[RING_SDR],
          size: ring_size_r[RING_SDR],
          prod: ring_sw_idx_r[RING_SDR],
          cons: ring_hw_idx_r[RING_SDR],
          phase: ring_phase_r[RING_SDR]
      };
  assign o_ssr = '{
          base: ring_base_r[RING_SSR],
          size: ring_size_r[RING_SSR],
          prod: ring_hw_idx_r[RING_SSR],
          cons: ring_sw_idx_r[RING_SSR],
          phase: ring_phase_r[RING_SSR]
      };
  assign o_edr = '{
          base: ring_base_r[RING_EDR],
          size: ring_size_r[RING_EDR],
          prod: ring_sw_idx_r[RING_EDR],
          cons: ring_hw_idx_r[RING_EDR],
          phase: ring_phase_r[RING_EDR]
      };
  assign o_esr = '{
          base: ring_base_r[RING_ESR],
          size: ring_size_r[RING_ESR],
          prod: ring_hw_idx_r[RING_ESR],
          cons: ring_sw_idx_r[RING_ESR],
          phase: ring_phase_r[RING_ESR]
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq);

  a_pslverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> i_psel && i_penable);

  a_prdata_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_prdata != '0 |-> i_psel && i_penable && !i_pwrite);

  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) srch_abort_r |=> !srch_abort_r);

  a_log_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_count <= 5'd16);

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt_check
    a_cnt_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> cnt_r[c] >= $past(cnt_r[c]));
  end

  a_cons_has_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sdr_cons_inc |-> ring_fill(
      o_sdr.prod, o_sdr.cons, o_sdr.size
  ) != '0);
`endif

endmodule
