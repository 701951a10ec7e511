// Unit testbench of fth_csr against the register map and rules of the specification.
interface tb_csr_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

module tb_csr;
  import fth_pkg::*;
  import fth_if_pkg::*;

  localparam int LOG_PORTS = 4;
  localparam int CYCLE_LIMIT = 200000;

  // ACCESS TYPES AND REGISTER TABLE
  typedef enum {
    T_RO,
    T_RW,
    T_WO,
    T_W1C
  } reg_type_e;

  typedef struct {
    string     name;
    bit [11:0] addr;
    reg_type_e kind;
    bit [31:0] reset;
    bit [31:0] mask;   // RW bits, or W1C bits
  } reg_spec_t;

  reg_spec_t regs[$];

  function automatic void add(string name, bit [11:0] addr, reg_type_e kind, bit [31:0] reset,
                              bit [31:0] mask);
    reg_spec_t spec;
    spec.name  = name;
    spec.addr  = addr;
    spec.kind  = kind;
    spec.reset = reset;
    spec.mask  = mask;
    regs.push_back(spec);
  endfunction

  function automatic void build_table();
    string ring_names[4] = '{"SDR", "SSR", "EDR", "ESR"};
    string al_names[5] = '{"AL1", "AL2", "AL4", "AL8", "AL16"};
    string cnt_names[16] = '{
        "ECC_CORR",
        "ECC_UNCORR",
        "AXI_ERR",
        "WDOG",
        "LLR_DROP",
        "LLR_ERR",
        "RESTART",
        "LOG_DROP",
        "UNC_LLR",
        "UNC_STAGE",
        "UNC_BITS",
        "UNC_CRC",
        "UNC_PROG",
        "UNC_DMA",
        "UNC_ENC",
        "UNC_LOG"
    };
    add("ID", 12'h000, T_RO, 32'h4653_4C31, 0);
    add("VERSION", 12'h004, T_RO, 32'h0001_0000, 0);
    add("CTRL", 12'h008, T_RW, 0, 32'h3);
    add("CMD", 12'h00C, T_WO, 0, 0);
    add("STATUS", 12'h010, T_RO, 0, 0);
    add("ENGINE_EN", 12'h014, T_RW, 32'hF, 32'hF);
    add("ENGINE_STATE", 12'h018, T_RO, 0, 0);
    add("RESTART_CFG", 12'h01C, T_RW, 32'h0010_0004, 32'h00FF_00FF);
    add("WDOG_CFG", 12'h020, T_RW, 32'h0004_0100, 32'h00FF_FFFF);
    for (int r = 0; r < 4; r++) begin
      bit [11:0] block = 12'h040 + 12'(32 * r);
      bit status = (r == 1) || (r == 3);
      add({ring_names[r], "_BASE_LO"}, block, T_RW, 0, 32'hFFFF_FFF0);
      add({ring_names[r], "_BASE_HI"}, block + 4, T_RW, 0, 32'hFF);
      add({ring_names[r], "_SIZE"}, block + 8, T_RW, 0, 32'hF);
      add({ring_names[r], "_PROD"}, block + 12, status ? T_RO : T_RW, 0, status ? 0 : 32'hFF);
      add({ring_names[r], "_CONS"}, block + 16, status ? T_RW : T_RO, 0, status ? 32'hFF : 0);
    end
    add("SRCH_SEQ", 12'h054, T_RO, 0, 0);
    for (int t = 0; t < 5; t++)
    add({"THR_", al_names[t]}, 12'h0C0 + 12'(4 * t), T_RW, 32'hFFF, 32'hFFF);
    add("IRQ_STATUS", 12'h0E0, T_W1C, 0, 32'h7);
    add("IRQ_ENABLE", 12'h0E4, T_RW, 0, 32'h7);
    add("COAL_COUNT", 12'h0E8, T_RW, 1, 32'hFF);
    add("COAL_TIMER", 12'h0EC, T_RW, 0, 32'hFFFF);
    for (int c = 0; c < 16; c++) add({"CNT_", cnt_names[c]}, 12'h100 + 12'(4 * c), T_RO, 0, 0);
    add("ERRLOG_STAT", 12'h140, T_RO, 0, 0);
    for (int w = 0; w < 5; w++)
    add($sformatf("ERRLOG_DATA%0d", w), 12'h144 + 12'(4 * w), T_RO, 0, 0);
    add("ERRLOG_POP", 12'h158, T_WO, 0, 0);
  endfunction

  function automatic int find(bit [11:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.302 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  tb_csr_apb_if apb (.clk(clk));

  logic                                           irq;
  logic                                           srch_en;
  logic                                           enc_en;
  logic                                           srch_abort;
  logic                                           enc_abort;
  logic          [MAX_ENGINES-1:0]                engine_en;
  logic          [            7:0]                restart_limit;
  logic          [            7:0]                good_clear;
  logic          [           15:0]                wdog_base;
  logic          [            7:0]                wdog_scale;
  logic          [     NUM_AL-1:0][     PM_W-1:0] threshold;
  logic                                           scrub_busy = 0;
  logic                                           srch_idle = 0;
  logic                                           enc_idle = 0;
  logic          [            1:0]                open_batches = 0;
  logic          [MAX_ENGINES-1:0]                engine_busy = 0;
  logic          [MAX_ENGINES-1:0]                engine_quar = 0;
  fth_ring_t                                      sdr;
  fth_ring_t                                      ssr;
  fth_ring_t                                      edr;
  fth_ring_t                                      esr;
  logic          [BATCH_SEQ_W-1:0]                srch_seq;
  logic                                           sdr_cons_inc = 0;
  logic                                           ssr_prod_inc = 0;
  logic                                           edr_cons_inc = 0;
  logic                                           esr_prod_inc = 0;
  logic          [    NUM_CNT-1:0][CNT_INC_W-1:0] cnt_inc = '0;
  logic          [  LOG_PORTS-1:0]                log_valid = '0;
  logic          [  LOG_PORTS-1:0]                log_ready;
  fth_log_word_t [  LOG_PORTS-1:0]                log_word = '0;
  logic                                           slog_valid = 0;
  fth_status_t                                    slog_status = '0;
  logic                                           log_hold_busy;

  fth_csr #(
      .LOG_PORTS(LOG_PORTS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (apb.psel),
      .i_penable      (apb.penable),
      .i_pwrite       (apb.pwrite),
      .i_paddr        (apb.paddr),
      .i_pwdata       (apb.pwdata),
      .i_pstrb        (apb.pstrb),
      .i_pprot        (apb.pprot),
      .o_prdata       (apb.prdata),
      .o_pready       (apb.pready),
      .o_pslverr      (apb.pslverr),
      .o_irq          (irq),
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
      .i_enc_idle     (enc_idle),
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

  // CHECKS
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("tb_csr: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // APB DRIVER
  // Inputs change at the falling edge. PREADY, PRDATA and PSLVERR are sampled
  // just after it, which is what the rising edge of the access phase sees.
  class apb_driver;
    virtual tb_csr_apb_if vif;

    function new(virtual tb_csr_apb_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = 12'($urandom);
      vif.pwdata  = $urandom;
      vif.pstrb   = 4'($urandom);
      vif.pprot   = 3'($urandom);
    endtask

    task automatic setup_phase(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                               input bit [3:0] strb);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = write ? strb : 4'd0;
      vif.pprot   = 3'($urandom);
    endtask

    task automatic access_phase(output bit [31:0] rdata, output bit slverr);
      @(negedge vif.clk);
      vif.penable = 1'b1;
      #0.1;
      while (!vif.pready) begin
        @(negedge vif.clk);
        #0.1;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(negedge vif.clk);
    endtask

    task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                           input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
      @(negedge vif.clk);
      setup_phase(write, addr, wdata, strb);
      access_phase(rdata, slverr);
      idle();
    endtask

    task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                         output bit slverr);
      bit [31:0] unused_rdata;
      access (1'b1, addr, data, strb, unused_rdata, slverr);
    endtask

    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
      access (1'b0, addr, 32'($urandom), 4'hF, data, slverr);
    endtask

    // A write whose access phase is followed at once by the setup phase of a read
    task automatic write_read(input bit [11:0] write_addr, input bit [31:0] wdata,
                              input bit [11:0] read_addr, output bit [31:0] rdata,
                              output bit slverr);
      bit [31:0] unused_rdata;
      bit        write_slverr;
      @(negedge vif.clk);
      setup_phase(1'b1, write_addr, wdata, 4'hF);
      access_phase(unused_rdata, write_slverr);
      setup_phase(1'b0, read_addr, 32'($urandom), 4'hF);
      access_phase(rdata, slverr);
      idle();
    endtask
  endclass

  apb_driver apb_drv;

  task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit slverr;
    apb_drv.write(addr, data, strb, slverr);
    check(!slverr, $sformatf("write 0x%03h gave PSLVERR", addr));
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb_drv.read(addr, data, slverr);
    check(!slverr, $sformatf("read 0x%03h gave PSLVERR", addr));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] got;
    rd(addr, got);
    check(got == want, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, got, want
          ));
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // RESET
  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      #0.1;
      check(!apb.pready, "PREADY high during reset");
      check(!irq, "o_irq high during reset");
    end
  endtask

  // An access whose setup phase is the last reset cycle has its access phase
  // in the first cycle after reset, and completes there.
  task automatic release_with_access(bit [11:0] addr, bit [31:0] want);
    bit [31:0] data;
    bit        slverr;
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = addr;
    apb.pstrb   = 4'd0;
    @(negedge clk);
    rst_n       = 1'b1;
    apb.penable = 1'b1;
    #0.1;
    check(apb.pready, "PREADY low in the first cycle after reset");
    data   = apb.prdata;
    slverr = apb.pslverr;
    check(!slverr && data == want, $sformatf(
          "first-cycle read of 0x%03h: 0x%08h err %0d, expected 0x%08h", addr, data, slverr, want));
    @(negedge clk);
    apb_drv.idle();
  endtask

  // REGISTER TESTS
  task automatic test_reset_values();
    foreach (regs[i]) begin
      bit [31:0] want = (regs[i].kind == T_WO) ? 32'd0 : regs[i].reset;
      expect_reg(regs[i].addr, want, {"reset value of ", regs[i].name});
    end
  endtask

  task automatic test_access_types();
    foreach (regs[i]) begin
      reg_spec_t spec = regs[i];
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] value;
      bit [3:0] strb;
      bit slverr;
      if (spec.kind == T_RO) begin
        rd(spec.addr, old_value);
        apb_drv.write(spec.addr, ~old_value, 4'hF, slverr);
        check(slverr, {"write to read-only ", spec.name, " gave no PSLVERR"});
        expect_reg(spec.addr, old_value, {"read-only ", spec.name, " changed by a write"});
      end else if (spec.kind == T_RW) begin
        rd(spec.addr, old_value);
        value = $urandom;
        wr(spec.addr, value);
        expect_reg(spec.addr, value & spec.mask, {"RW ", spec.name});
        for (int n = 0; n < 4; n++) begin
          bit [31:0] byte_mask;
          rd(spec.addr, old_value);
          value = $urandom;
          strb  = 4'($urandom);
          for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
          wr(spec.addr, value, strb);
          new_value = ((old_value & ~byte_mask) | (value & byte_mask)) & spec.mask;
          expect_reg(spec.addr, new_value, $sformatf("%s with strobes %b", spec.name, strb));
        end
        wr(spec.addr, spec.reset);
      end else if (spec.kind == T_WO) begin
        bit [31:0] data;
        apb_drv.read(spec.addr, data, slverr);
        check(!slverr && data == 0, {"write-only ", spec.name, " does not read 0"});
      end
    end
  endtask

  task automatic test_unmapped();
    int        unmapped = 0;
    bit [31:0] snapshot     [$];
    foreach (regs[i]) begin
      bit [31:0] data;
      rd(regs[i].addr, data);
      snapshot.push_back(data);
    end
    for (int word = 0; word < 1024; word++) begin
      bit [11:0] addr = 12'(4 * word);
      bit [31:0] data;
      bit        slverr;
      if (find(addr) >= 0) continue;
      unmapped++;
      apb_drv.read(addr | 12'($urandom_range(0, 3)), data, slverr);
      check(slverr && data == 0, $sformatf(
            "read of unmapped 0x%03h: err %0d data 0x%08h", addr, slverr, data));
      apb_drv.write(addr, $urandom, 4'($urandom), slverr);
      check(slverr, $sformatf("write to unmapped 0x%03h gave no PSLVERR", addr));
    end
    check(unmapped == 1024 - regs.size(), "unmapped address count");
    foreach (regs[i]) begin
      expect_reg(regs[i].addr, snapshot[i], {"after unmapped writes, ", regs[i].name});
    end
  endtask

  task automatic test_outputs();
    bit [31:0] data;
    wr(12'h008, 32'h3);
    wr(12'h014, 32'h5);
    wr(12'h01C, 32'h00AB_00CD);
    wr(12'h020, 32'h0012_3456);
    for (int t = 0; t < 5; t++) wr(12'h0C0 + 12'(4 * t), 32'h100 + 32'(t));
    cycles(1);
    check(srch_en && enc_en, "CTRL enables not on the outputs");
    check(engine_en == 4'h5, "ENGINE_EN not on the output");
    check(restart_limit == 8'hCD && good_clear == 8'hAB, "RESTART_CFG fields");
    check(wdog_base == 16'h3456 && wdog_scale == 8'h12, "WDOG_CFG fields");
    for (int t = 0; t < 5; t++) check(threshold[t] == PM_W'(12'h100 + t), "threshold output");

    // state inputs
    @(negedge clk);
    scrub_busy   = 1'b1;
    srch_idle    = 1'b1;
    enc_idle     = 1'b0;
    open_batches = 2'd2;
    engine_busy  = 4'h9;
    engine_quar  = 4'h4;
    expect_reg(12'h010, 32'h23, "STATUS fields");
    expect_reg(12'h018, 32'h409, "ENGINE_STATE fields");
    @(negedge clk);
    scrub_busy   = 1'b0;
    srch_idle    = 1'b0;
    open_batches = 2'd0;
    engine_busy  = '0;
    engine_quar  = '0;

    // commands pulse for one cycle
    fork
      wr(12'h00C, 32'h1);
      begin
        int seen = 0;
        repeat (8) begin
          @(posedge clk);
          #0.1;
          seen += int'(srch_abort);
          check(!enc_abort, "ENC_ABORT pulsed by SRCH_ABORT");
        end
        check(seen == 1, $sformatf("SRCH_ABORT high for %0d cycles", seen));
      end
    join
    fork
      wr(12'h00C, 32'h2);
      begin
        int seen = 0;
        repeat (8) begin
          @(posedge clk);
          #0.1;
          seen += int'(enc_abort);
        end
        check(seen == 1, $sformatf("ENC_ABORT high for %0d cycles", seen));
      end
    join
    rd(12'h00C, data);
    check(data == 0, "CMD reads 0");
    wr(12'h008, 32'h0);
    wr(12'h014, 32'hF);
  endtask

  // RINGS
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic test_rings();
    bit [31:0] data;
    int        cons;
    int        prod;
    bit        phase;

    // descriptor ring of four entries
    wr(12'h040, 32'h1234_5670);
    wr(12'h044, 32'h9A);
    wr(12'h048, 32'd2);
    wr(12'h04C, 32'd3);
    cycles(1);
    check(sdr.base == {8'h9A, 28'h1234567}, "SDR base on the ring output");
    check(sdr.size == 4'd2 && sdr.prod == 8'd3, "SDR size and PROD on the ring output");

    // SRCH_SEQ restarts when SRCH_EN is set. PROD is kept one ahead, so
    // every descriptor consumed was there.
    wr(12'h008, 32'h1);
    rd(12'h050, data);
    cons = int'(data);
    for (int n = 0; n < 6; n++) begin
      wr(12'h04C, 32'((cons + 1) % 4));
      pulse(sdr_cons_inc);
      cons = (cons + 1) % 4;
    end
    expect_reg(12'h050, 32'(cons), "SDR_CONS wraps at the ring size");
    expect_reg(12'h054, 32'd6, "SRCH_SEQ counts consumed descriptors");
    check(srch_seq == 16'd6, "SRCH_SEQ output");
    wr(12'h008, 32'h1);
    expect_reg(12'h054, 32'd6, "SRCH_SEQ kept when SRCH_EN is written while set");
    wr(12'h008, 32'h0);
    wr(12'h008, 32'h1);
    expect_reg(12'h054, 32'd0, "SRCH_SEQ cleared when SRCH_EN is set");
    wr(12'h008, 32'h0);

    // status ring of eight entries, phase flips every lap
    wr(12'h068, 32'd3);
    wr(12'h070, 32'd5);
    cycles(1);
    check(ssr.cons == 8'd5, "SSR_CONS on the ring output");
    prod  = 0;
    phase = 1'b1;
    check(ssr.phase == phase, "status ring starts in phase 1");
    for (int n = 0; n < 19; n++) begin
      wr(12'h070, 32'(prod));
      pulse(ssr_prod_inc);
      prod = (prod + 1) % 8;
      if (prod == 0) phase = !phase;
      #0.1;
      check(ssr.prod == 8'(prod) && ssr.phase == phase, $sformatf(
            "SSR after %0d posts: PROD %0d phase %0d, expected %0d %0d",
            n + 1,
            ssr.prod,
            ssr.phase,
            prod,
            phase
            ));
    end
    expect_reg(12'h06C, 32'(prod), "SSR_PROD");

    // encode rings
    wr(12'h088, 32'd1);
    wr(12'h08C, 32'd1);
    pulse(edr_cons_inc);
    pulse(edr_cons_inc);
    expect_reg(12'h090, 32'd0, "EDR_CONS wraps in a ring of two");
    wr(12'h0A8, 32'd8);
    for (int chunk = 0; chunk < 3; chunk++) begin
      wr(12'h0B0, 32'((100 * chunk) % 256));
      for (int n = 0; n < 100; n++) begin
        @(negedge clk);
        esr_prod_inc = 1'b1;
      end
      @(negedge clk);
      esr_prod_inc = 1'b0;
    end
    expect_reg(12'h0AC, 32'(300 % 256), "ESR_PROD in a ring of 256");
    check(esr.phase == 1'b0, "ESR phase after one wrap");
  endtask

  // COUNTERS
  task automatic test_counters();
    longint expected[NUM_CNT];
    foreach (expected[c]) expected[c] = 0;
    for (int n = 0; n < 300; n++) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CNT; c++) begin
        cnt_inc[c] = ($urandom_range(0, 3) == 0) ? CNT_INC_W'($urandom) : '0;
        if (n % 50 == 0) cnt_inc[c] = '1;
        expected[c] += longint'(cnt_inc[c]);
      end
    end
    @(negedge clk);
    cnt_inc = '0;
    for (int c = 0; c < NUM_CNT; c++) begin
      expect_reg(12'h100 + 12'(4 * c), 32'(expected[c]), $sformatf("counter %0d sum", c));
    end
  endtask

  // Saturation of every counter, from a value placed near the top
  task automatic test_saturation();
    @(negedge clk);
    for (int c = 0; c < NUM_CNT; c++) dut.cnt_r[c] = 32'hFFFF_FFE0 + 32'(c);
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      cnt_inc = '1;
    end
    @(negedge clk);
    cnt_inc = '0;
    for (int c = 0; c < NUM_CNT; c++) begin
      expect_reg(12'h100 + 12'(4 * c), 32'hFFFF_FFFF, $sformatf("counter %0d saturates", c));
    end
    @(negedge clk);
    cnt_inc[CNT_UNC_ENC] = 5'd1;
    @(negedge clk);
    cnt_inc = '0;
    expect_reg(12'h138, 32'hFFFF_FFFF, "CNT_UNC_ENC stays saturated");

  endtask

  // Log RAM errors reach CNT_ECC_CORR, CNT_ECC_UNCORR and CNT_UNC_LOG. The
  // log is filled with three entries, the second gets a double flip and the
  // third a single flip, and each pop reads the next head from the RAM.
  task automatic test_log_ecc();
    bit [31:0] corr;
    bit [31:0] uncorr;
    bit [31:0] unc_log;
    bit [31:0] others  [NUM_CNT];
    int        head;

    for (int c = 0; c < NUM_CNT; c++) rd(12'h100 + 12'(4 * c), others[c]);
    corr    = others[CNT_ECC_CORR];
    uncorr  = others[CNT_ECC_UNCORR];
    unc_log = others[CNT_UNC_LOG];
    for (int n = 0; n < 3; n++) log_send(0, random_word(LOG_ECC));
    expect_reg(12'h140, 32'd3, "ERRLOG_STAT before the flips");
    head = int'(dut.u_log.rd_ptr_r);
    dut.u_log.u_ram.g_flop.flip_bit(4'(head + 1), 8'd3);
    dut.u_log.u_ram.g_flop.flip_bit(4'(head + 1), 8'd77);
    dut.u_log.u_ram.g_flop.flip_bit(4'(head + 2), 8'd140);
    wr(12'h158, 32'h1);
    cycles(2);
    expect_reg(12'h104, uncorr + 1, "CNT_ECC_UNCORR after a double flip in the log RAM");
    expect_reg(12'h13C, unc_log + 1, "CNT_UNC_LOG after a double flip in the log RAM");
    expect_reg(12'h100, corr, "CNT_ECC_CORR after a double flip in the log RAM");
    wr(12'h158, 32'h1);
    cycles(2);
    expect_reg(12'h100, corr + 1, "CNT_ECC_CORR after a single flip in the log RAM");
    expect_reg(12'h13C, unc_log + 1, "CNT_UNC_LOG after a single flip in the log RAM");
    for (int c = 0; c < NUM_CNT; c++) begin
      if (fth_cnt_e'(c) inside {CNT_ECC_CORR, CNT_ECC_UNCORR, CNT_UNC_LOG}) continue;
      expect_reg(12'h100 + 12'(4 * c), others[c], $sformatf("counter %0d moved by log errors", c));
    end
    wr(12'h158, 32'h1);
    expect_reg(12'h140, 32'd0, "ERRLOG_STAT after the flipped entries");
    wr(12'h0E0, 32'h7);
  endtask

  // INTERRUPT COALESCING
  task automatic wait_irq(int limit, output int waited);
    waited = 0;
    while (!irq && waited < limit) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
  endtask

  task automatic test_coalescing();
    int waited;
    int post_cycle;

    // rings large enough that no post meets a full ring
    for (int r = 1; r < 4; r += 2) begin
      bit [31:0] prod;
      wr(12'h048 + 12'(32 * r), 32'd8);
      rd(12'h04C + 12'(32 * r), prod);
      wr(12'h050 + 12'(32 * r), prod);
    end
    wr(12'h0E0, 32'h7);
    wr(12'h0E4, 32'h1);

    // by count
    wr(12'h0E8, 32'd3);
    wr(12'h0EC, 32'd0);
    for (int n = 0; n < 2; n++) begin
      pulse(ssr_prod_inc);
      cycles(3);
      check(!irq, "SRCH_DONE before COAL_COUNT statuses");
    end
    pulse(esr_prod_inc);
    cycles(3);
    check(!irq, "an encode status counted toward SRCH_DONE");
    pulse(ssr_prod_inc);
    wait_irq(4, waited);
    check(irq, "no SRCH_DONE after COAL_COUNT statuses");
    expect_reg(12'h0E0, 32'h1, "IRQ_STATUS after three searches and one encode");

    // statuses posted while the bit is set do not count toward the next one
    pulse(ssr_prod_inc);
    pulse(ssr_prod_inc);
    wr(12'h0E0, 32'h1, 4'h0);
    cycles(2);
    check(!irq, "SRCH_DONE not cleared by W1C, which takes no strobes");
    pulse(ssr_prod_inc);
    pulse(ssr_prod_inc);
    cycles(3);
    check(!irq, "SRCH_DONE counted statuses posted while it was set");
    pulse(ssr_prod_inc);
    wait_irq(4, waited);
    check(irq, "SRCH_DONE not set again after three more statuses");
    wr(12'h0E0, 32'h3);

    // by timer
    wr(12'h0E8, 32'd200);
    wr(12'h0EC, 32'd40);
    cycles(2);
    check(!irq, "interrupt left after W1C");
    @(negedge clk);
    ssr_prod_inc = 1'b1;
    @(posedge clk);
    #0.1;
    post_cycle = int'(cycle);
    @(negedge clk);
    ssr_prod_inc = 1'b0;
    pulse(ssr_prod_inc);
    wait_irq(100, waited);
    check(irq, "no SRCH_DONE from the timer");
    check(int'(cycle) - post_cycle >= 40 && int'(cycle) - post_cycle <= 42, $sformatf(
          "timer interrupt %0d cycles after the first status, expected 40 to 42",
          int'(cycle) - post_cycle
          ));
    wr(12'h0E0, 32'h1);
    cycles(60);
    check(!irq, "timer fired with no unsignalled status");

    // encode by count, masked and unmasked
    wr(12'h0E0, 32'h7);
    wr(12'h0E8, 32'd1);
    wr(12'h0EC, 32'd0);
    pulse(esr_prod_inc);
    cycles(3);
    check(!irq, "ENC_DONE raised o_irq while masked");
    expect_reg(12'h0E0, 32'h2, "ENC_DONE set by one status at COAL_COUNT 1");
    wr(12'h0E4, 32'h2);
    cycles(2);
    check(irq, "ENC_DONE unmasked gives no interrupt");
    wr(12'h0E0, 32'h2);
    cycles(2);
    check(!irq, "o_irq after clearing ENC_DONE");
    wr(12'h0E4, 32'h0);
    wr(12'h0E8, 32'd1);
  endtask

  // ERROR LOG
  fth_log_word_t expected_log[$];

  task automatic log_send(int port, fth_log_word_t word);
    @(negedge clk);
    log_valid[port] = 1'b1;
    log_word[port]  = word;
    #0.1;
    while (!log_ready[port]) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    log_valid[port] = 1'b0;
  endtask

  function automatic fth_log_word_t random_word(fth_log_kind_e kind);
    fth_log_word_t word;
    word      = fth_log_word_t'($urandom);
    word.kind = kind;
    word.rsvd = '0;
    return word;
  endfunction

  function automatic fth_status_t random_status();
    fth_status_t status;
    status = fth_status_t'({$urandom, $urandom, $urandom, $urandom});
    return status;
  endfunction

  task automatic expect_head(fth_log_word_t word, fth_status_t status, string what);
    expect_reg(12'h144, word, {what, " word 0"});
    for (int w = 0; w < 4; w++)
      expect_reg(12'h148 + 12'(4 * w), status[32*w+:32], {what, " status word"});
  endtask

  task automatic test_error_log();
    bit            [31:0] data;
    fth_status_t          held;
    fth_status_t          direct;
    fth_log_word_t        status_word;
    int                   drops;

    status_word      = '0;
    status_word.kind = LOG_STATUS;
    wr(12'h0E0, 32'h7);
    wr(12'h0E4, 32'h4);

    // a failed status into an empty log goes straight in
    direct = random_status();
    @(negedge clk);
    slog_valid  = 1'b1;
    slog_status = direct;
    @(negedge clk);
    slog_valid = 1'b0;
    expect_reg(12'h140, 32'd1, "ERRLOG_STAT after a failed status");
    expect_head(status_word, direct, "failed status entry");
    cycles(1);
    check(irq, "ERROR not raised by a log entry");
    wr(12'h158, 32'h1);
    expect_reg(12'h140, 32'd0, "ERRLOG_STAT after pop");
    expect_reg(12'h144, 32'd0, "ERRLOG_DATA0 of an empty log");
    wr(12'h0E0, 32'h4);

    // fill from every port, simultaneous offers included
    expected_log.delete();
    for (int n = 0; n < 12; n++) begin
      fth_log_word_t word = random_word(fth_log_kind_e'($urandom_range(1, 4)));
      log_send(n % LOG_PORTS, word);
      expected_log.push_back(word);
    end
    begin
      fth_log_word_t words[LOG_PORTS];
      int order[$];
      @(negedge clk);
      for (int p = 0; p < LOG_PORTS; p++) begin
        words[p] = random_word(LOG_AXI);
        log_valid[p] = 1'b1;
        log_word[p] = words[p];
      end
      while (log_valid != '0) begin
        int got = -1;
        #0.1;
        for (int p = 0; p < LOG_PORTS; p++) if (log_valid[p] && log_ready[p]) got = p;
        @(negedge clk);
        if (got >= 0) begin
          order.push_back(got);
          log_valid[got] = 1'b0;
        end
      end
      check(order.size() == LOG_PORTS, "every port served once");
      foreach (order[i]) expected_log.push_back(words[order[i]]);
    end
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT full");

    // a port entry at a full log is dropped and counted
    rd(12'h11C, data);
    drops = int'(data);
    log_send(1, random_word(LOG_LLR));
    expect_reg(12'h11C, 32'(drops + 1), "CNT_LOG_DROP");
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT after a drop");

    // a failed status at a full log waits in the holding register
    held = random_status();
    @(negedge clk);
    slog_valid  = 1'b1;
    slog_status = held;
    @(negedge clk);
    slog_valid = 1'b0;
    #0.1;
    check(log_hold_busy, "holding register not busy");
    expect_reg(12'h140, 32'h110, "ERRLOG_STAT with a held status");
    rd(12'h11C, data);
    check(int'(data) == drops + 1, "held status counted as a drop");
    log_send(2, random_word(LOG_ECC));
    expect_reg(12'h11C, 32'(drops + 2), "CNT_LOG_DROP while a status is held");

    // popping moves the held status in behind the others
    expect_head(expected_log[0], '0, "head before pop");
    wr(12'h158, 32'h1);
    void'(expected_log.pop_front());
    #0.1;
    check(!log_hold_busy, "holding register still busy after a pop");
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT after the held status moved");
    wr(12'h158, 32'h0);
    expect_reg(12'h140, 32'd16, "POP written as 0 popped");
    // each pop is followed at once by a read of the new head
    for (int n = 0; n < 15; n++) begin
      bit [31:0] next_word;
      bit        slverr;
      expect_head(expected_log[0], '0, $sformatf("entry %0d", n + 1));
      void'(expected_log.pop_front());
      next_word = (expected_log.size() != 0) ? 32'(expected_log[0]) : 32'(status_word);
      apb_drv.write_read(12'h158, 32'h1, 12'h144, data, slverr);
      check(!slverr && data == next_word, $sformatf(
            "ERRLOG_DATA0 read straight after pop %0d: 0x%08h, expected 0x%08h", n + 1, data,
            next_word));
    end
    expect_head(status_word, held, "held status entry");
    wr(12'h158, 32'h1);
    expect_reg(12'h140, 32'd0, "ERRLOG_STAT after draining");
    wr(12'h158, 32'h1);
    expect_reg(12'h140, 32'd0, "pop of an empty log");
    wr(12'h0E0, 32'h7);
    wr(12'h0E4, 32'h0);
  endtask

  // POP OF A FULL LOG
  // Offers a port entry in the access phase of an ERRLOG_POP write. The port
  // holds it until it is taken, as the error sources do.
  task automatic pop_with_entry(int port, fth_log_word_t word);
    bit taken;
    @(negedge clk);
    apb_drv.setup_phase(1'b1, 12'h158, 32'h1, 4'hF);
    @(negedge clk);
    apb.penable     = 1'b1;
    log_valid[port] = 1'b1;
    log_word[port]  = word;
    #0.1;
    check(apb.pready, "PREADY low in the access phase of a pop");
    taken = log_ready[port];
    @(negedge clk);
    apb_drv.idle();
    while (!taken) begin
      #0.1;
      taken = log_ready[port];
      @(negedge clk);
    end
    log_valid[port] = 1'b0;
  endtask

  task automatic test_log_full_pop();
    fth_log_word_t words[$];
    fth_status_t   statuses[$];
    fth_log_word_t status_word;
    fth_log_word_t late;
    fth_status_t   held;
    bit     [31:0] data;
    int            drops;

    status_word      = '0;
    status_word.kind = LOG_STATUS;
    wr(12'h0E4, 32'h4);
    for (int n = 0; n < 16; n++) begin
      words.push_back(random_word(fth_log_kind_e'($urandom_range(1, 4))));
      statuses.push_back('0);
      log_send($urandom_range(0, LOG_PORTS - 1), words[$]);
    end
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT full before the pop");
    rd(12'h11C, data);
    drops = int'(data);

    // port entry in the pop cycle takes the freed place
    wr(12'h0E0, 32'h7);
    late = random_word(fth_log_kind_e'($urandom_range(1, 4)));
    pop_with_entry($urandom_range(0, LOG_PORTS - 1), late);
    void'(words.pop_front());
    void'(statuses.pop_front());
    words.push_back(late);
    statuses.push_back('0);
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT after a pop with an entry offered");
    expect_reg(12'h11C, 32'(drops), "CNT_LOG_DROP after a pop with an entry offered");
    expect_reg(12'h0E0, 32'h4, "IRQ_STATUS after an entry took the popped place");

    // held status and a port entry in the pop cycle
    held = random_status();
    @(negedge clk);
    slog_valid  = 1'b1;
    slog_status = held;
    @(negedge clk);
    slog_valid = 1'b0;
    expect_reg(12'h140, 32'h110, "ERRLOG_STAT with a status held at a full log");
    wr(12'h0E0, 32'h7);
    expect_reg(12'h0E0, 32'h0, "IRQ_STATUS while the status is held");
    pop_with_entry($urandom_range(0, LOG_PORTS - 1), random_word(LOG_AXI));
    void'(words.pop_front());
    void'(statuses.pop_front());
    words.push_back(status_word);
    statuses.push_back(held);
    #0.1;
    check(!log_hold_busy, "holding register busy after a pop with an entry offered");
    expect_reg(12'h140, 32'd16, "ERRLOG_STAT after the held status moved beside a port entry");
    expect_reg(12'h11C, 32'(drops + 1), "CNT_LOG_DROP after the port entry lost to the status");
    expect_reg(12'h0E0, 32'h4, "IRQ_STATUS after the held status moved");

    // drain in order
    foreach (words[n]) begin
      expect_head(words[n], statuses[n], $sformatf("full-log pop, entry %0d", n));
      wr(12'h158, 32'h1);
    end
    expect_reg(12'h140, 32'd0, "ERRLOG_STAT after draining the full-log pops");
    wr(12'h0E0, 32'h7);
    wr(12'h0E4, 32'h0);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_midway();
    bit [31:0] cons;
    wr(12'h048, 32'd8);
    rd(12'h050, cons);
    wr(12'h04C, cons + 32'd50);
    fork
      begin
        wr(12'h014, 32'h3);
        wr(12'h0EC, 32'h55);
        wr(12'h0C4, 32'h7);
      end
      begin
        repeat (10) begin
          @(negedge clk);
          sdr_cons_inc = 1'b1;
          cnt_inc[0]   = CNT_INC_W'(3);
        end
      end
    join
    @(negedge clk);
    sdr_cons_inc = 1'b0;
    cnt_inc = '0;
    apb_drv.idle();
    apply_reset(3);
    release_with_access(12'h014, 32'hF);
    test_reset_values();

    // Reset sampled at one edge only, which is also the setup edge of a read
    wr(12'h014, 32'h3);
    wr(12'h0E8, 32'h9);
    @(negedge clk);
    rst_n = 1'b0;
    release_with_access(12'h014, 32'hF);
    wr(12'h0E8, 32'h9);
    @(negedge clk);
    rst_n = 1'b0;
    release_with_access(12'h0E8, 32'h1);
    test_reset_values();
  endtask

  // COUNTER INCREMENTS OF FTH_TOP
  logic                                     cnt_rst_n = 1'b0;
  logic [            1:0]                   unit_dma_corr = '0;
  logic [            1:0]                   unit_dma_uncorr = '0;
  logic [            1:0]                   unit_dma_axi = '0;
  logic                                     unit_dma_drop = 1'b0;
  logic [  CNT_INC_W-1:0]                   unit_llr_corr = '0;
  logic [  CNT_INC_W-1:0]                   unit_llr_uncorr = '0;
  logic [  CNT_INC_W-1:0]                   unit_llr_drop = '0;
  logic [  CNT_INC_W-1:0]                   unit_llr_err = '0;
  logic                                     unit_frz_corr = 1'b0;
  logic                                     unit_frz_uncorr = 1'b0;
  logic [MAX_ENGINES-1:0]                   unit_pe_corr = '0;
  logic [MAX_ENGINES-1:0][PE_ERR_KINDS-1:0] unit_pe_uncorr = '0;
  logic                                     unit_enc_corr = 1'b0;
  logic                                     unit_enc_uncorr = 1'b0;
  logic                                     unit_rm_corr = 1'b0;
  logic                                     unit_rm_uncorr = 1'b0;
  logic [MAX_ENGINES-1:0]                   unit_wdog = '0;
  logic [MAX_ENGINES-1:0]                   unit_restart = '0;
  logic [    NUM_CNT-1:0][   CNT_INC_W-1:0] unit_inc;

  fth_top_cnt u_top_cnt (
      .i_clk           (clk),
      .i_rst_n         (cnt_rst_n),
      .i_dma_ecc_corr  (unit_dma_corr),
      .i_dma_ecc_uncorr(unit_dma_uncorr),
      .i_dma_axi_err   (unit_dma_axi),
      .i_dma_log_drop  (unit_dma_drop),
      .i_llr_ecc_corr  (unit_llr_corr),
      .i_llr_ecc_uncorr(unit_llr_uncorr),
      .i_llr_drop      (unit_llr_drop),
      .i_llr_err       (unit_llr_err),
      .i_frz_ecc_corr  (unit_frz_corr),
      .i_frz_ecc_uncorr(unit_frz_uncorr),
      .i_pe_ecc_corr   (unit_pe_corr),
      .i_pe_ecc_uncorr (unit_pe_uncorr),
      .i_enc_ecc_corr  (unit_enc_corr),
      .i_enc_ecc_uncorr(unit_enc_uncorr),
      .i_rm_ecc_corr   (unit_rm_corr),
      .i_rm_ecc_uncorr (unit_rm_uncorr),
      .i_ras_wdog      (unit_wdog),
      .i_ras_restart   (unit_restart),
      .o_cnt_inc       (unit_inc)
  );

  // Expected increments of the unit inputs, worked out from the counter table
  function automatic void unit_sums(output int sums[NUM_CNT]);
    int pe_kind[PE_ERR_KINDS];
    foreach (sums[c]) sums[c] = 0;
    foreach (pe_kind[k]) pe_kind[k] = 0;
    for (int e = 0; e < MAX_ENGINES; e++) begin
      for (int k = 0; k < PE_ERR_KINDS; k++) pe_kind[k] += int'(unit_pe_uncorr[e][k]);
      sums[CNT_ECC_CORR] += int'(unit_pe_corr[e]);
      sums[CNT_WDOG] += int'(unit_wdog[e]);
      sums[CNT_RESTART] += int'(unit_restart[e]);
    end
    sums[CNT_ECC_CORR] += int'(unit_dma_corr) + int'(unit_llr_corr) + int'(unit_frz_corr) +
        int'(unit_enc_corr) + int'(unit_rm_corr);
    sums[CNT_AXI_ERR] = int'(unit_dma_axi);
    sums[CNT_LLR_DROP] = int'(unit_llr_drop);
    sums[CNT_LLR_ERR] = int'(unit_llr_err);
    sums[CNT_LOG_DROP] = int'(unit_dma_drop);
    sums[CNT_UNC_LLR] = int'(unit_llr_uncorr);
    sums[CNT_UNC_STAGE] = pe_kind[PE_ERR_STAGE];
    sums[CNT_UNC_BITS] = pe_kind[PE_ERR_BITS];
    sums[CNT_UNC_CRC] = pe_kind[PE_ERR_CRC];
    sums[CNT_UNC_PROG] = int'(unit_frz_uncorr);
    sums[CNT_UNC_DMA] = int'(unit_dma_uncorr);
    sums[CNT_UNC_ENC] = int'(unit_enc_uncorr) + int'(unit_rm_uncorr);
    sums[CNT_UNC_LOG] = 0;
    sums[CNT_ECC_UNCORR] = sums[CNT_UNC_LLR] + sums[CNT_UNC_STAGE] + sums[CNT_UNC_BITS] +
        sums[CNT_UNC_CRC] + sums[CNT_UNC_PROG] + sums[CNT_UNC_DMA] + sums[CNT_UNC_ENC];
  endfunction

  // Random events, every input at its largest value, and a reset in between.
  // Each sum must appear exactly one cycle after its events.
  task automatic test_top_cnt();
    int want[NUM_CNT];
    int largest;
    largest   = 0;
    cnt_rst_n = 1'b0;
    cycles(2);
    #0.1;
    check(unit_inc == '0, "fth_top_cnt increments during reset");
    @(negedge clk);
    cnt_rst_n = 1'b1;
    for (int n = 0; n < 600; n++) begin
      bit full;
      full = (n % 100 == 7);
      unit_dma_corr = full ? 2'd2 : 2'($urandom_range(0, 2));
      unit_dma_uncorr = full ? 2'd2 : 2'($urandom_range(0, 2));
      unit_dma_axi = full ? 2'd2 : 2'($urandom_range(0, 2));
      unit_dma_drop = full | 1'($urandom);
      unit_llr_corr = full ? CNT_INC_W'(3) : CNT_INC_W'($urandom_range(0, 3));
      unit_llr_uncorr = full ? CNT_INC_W'(3) : CNT_INC_W'($urandom_range(0, 3));
      unit_llr_drop = full ? '1 : CNT_INC_W'($urandom);
      unit_llr_err = full ? '1 : CNT_INC_W'($urandom);
      unit_frz_corr = full | 1'($urandom);
      unit_frz_uncorr = full | 1'($urandom);
      unit_pe_corr = full ? '1 : MAX_ENGINES'($urandom);
      unit_pe_uncorr = full ?
          '1 : ($urandom_range(0, 1) == 0 ? '0 : (MAX_ENGINES * PE_ERR_KINDS)'($urandom));
      unit_enc_corr = full | 1'($urandom);
      unit_enc_uncorr = full | 1'($urandom);
      unit_rm_corr = full | 1'($urandom);
      unit_rm_uncorr = full | 1'($urandom);
      unit_wdog = full ? '1 : MAX_ENGINES'($urandom);
      unit_restart = full ? '1 : MAX_ENGINES'($urandom);
      unit_sums(want);
      if (n == 300) begin
        cnt_rst_n = 1'b0;
        @(negedge clk);
        #0.1;
        check(unit_inc == '0, "fth_top_cnt increments in the reset cycle");
        cnt_rst_n = 1'b1;
        continue;
      end
      @(negedge clk);
      #0.1;
      for (int c = 0; c < NUM_CNT; c++) begin
        check(int'(unit_inc[c]) == want[c], $sformatf(
              "fth_top_cnt counter %0d: increment %0d, expected %0d", c, unit_inc[c], want[c]));
      end
      if (want[CNT_ECC_UNCORR] > largest) largest = want[CNT_ECC_UNCORR];
    end
    check(largest == 20, $sformatf("largest CNT_ECC_UNCORR increment %0d, expected 20", largest));
    unit_dma_corr = '0;
    unit_dma_uncorr = '0;
    unit_dma_axi = '0;
    unit_dma_drop = 1'b0;
    unit_llr_corr = '0;
    unit_llr_uncorr = '0;
    unit_llr_drop = '0;
    unit_llr_err = '0;
    unit_frz_corr = 1'b0;
    unit_frz_uncorr = 1'b0;
    unit_pe_corr = '0;
    unit_pe_uncorr = '0;
    unit_enc_corr = 1'b0;
    unit_enc_uncorr = 1'b0;
    unit_rm_corr = 1'b0;
    unit_rm_uncorr = 1'b0;
    unit_wdog = '0;
    unit_restart = '0;
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_table();
    apb_drv = new(apb);
    apb_drv.idle();

    apply_reset(4);
    release_with_access(12'h000, 32'h4653_4C31);
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_outputs();
    test_rings();
    test_counters();
    test_coalescing();
    test_error_log();
    test_log_full_pop();
    test_log_ecc();
    test_top_cnt();
    test_saturation();
    test_reset_midway();

    $display("tb_csr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_csr: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #(CYCLE_LIMIT * 2.604);
    $display("tb_csr: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_csr: time limit reached");
  end

endmodule
