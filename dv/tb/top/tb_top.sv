module tb_top #(
    parameter int ENGINES = fth_pkg::MAX_ENGINES
);

  import tb_top_pkg::*;

  // 384 MHz
  logic clk = 1'b0;
  always #1302 clk = !clk;

  fth_ctl_if ctl (.clk(clk));
  fth_apb_if apb (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_axi_if axi (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_llr_if llr (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_cb_if cb (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // LOOPBACK PORTS FOR THE SELFCHECK TEST
  fth_apb_if apb_loop (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_axi_if axi_loop (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_llr_if llr_loop (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  fth_cb_if cb_loop (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // DESIGN UNDER TEST
  fth_top #(
      .NUM_ENGINES(ENGINES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (ctl.rst_n),
      .o_irq        (ctl.irq),
      .i_psel       (apb.psel),
      .i_penable    (apb.penable),
      .i_pwrite     (apb.pwrite),
      .i_paddr      (apb.paddr),
      .i_pwdata     (apb.pwdata),
      .i_pstrb      (apb.pstrb),
      .i_pprot      (apb.pprot),
      .o_prdata     (apb.prdata),
      .o_pready     (apb.pready),
      .o_pslverr    (apb.pslverr),
      .o_axi_awvalid(axi.awvalid),
      .i_axi_awready(axi.awready),
      .o_axi_awid   (axi.awid),
      .o_axi_awaddr (axi.awaddr),
      .o_axi_awlen  (axi.awlen),
      .o_axi_awsize (axi.awsize),
      .o_axi_awburst(axi.awburst),
      .o_axi_awlock (axi.awlock),
      .o_axi_awcache(axi.awcache),
      .o_axi_awprot (axi.awprot),
      .o_axi_wvalid (axi.wvalid),
      .i_axi_wready (axi.wready),
      .o_axi_wdata  (axi.wdata),
      .o_axi_wstrb  (axi.wstrb),
      .o_axi_wlast  (axi.wlast),
      .i_axi_bvalid (axi.bvalid),
      .o_axi_bready (axi.bready),
      .i_axi_bid    (axi.bid),
      .i_axi_bresp  (axi.bresp),
      .o_axi_arvalid(axi.arvalid),
      .i_axi_arready(axi.arready),
      .o_axi_arid   (axi.arid),
      .o_axi_araddr (axi.araddr),
      .o_axi_arlen  (axi.arlen),
      .o_axi_arsize (axi.arsize),
      .o_axi_arburst(axi.arburst),
      .o_axi_arlock (axi.arlock),
      .o_axi_arcache(axi.arcache),
      .o_axi_arprot (axi.arprot),
      .i_axi_rvalid (axi.rvalid),
      .o_axi_rready (axi.rready),
      .i_axi_rid    (axi.rid),
      .i_axi_rdata  (axi.rdata),
      .i_axi_rresp  (axi.rresp),
      .i_axi_rlast  (axi.rlast),
      .i_llr_tvalid (llr.tvalid),
      .o_llr_tready (llr.tready),
      .i_llr_tdata  (llr.tdata),
      .i_llr_tkeep  (llr.tkeep),
      .i_llr_tlast  (llr.tlast),
      .i_llr_tuser  (llr.tuser),
      .o_cb_tvalid  (cb.tvalid),
      .i_cb_tready  (cb.tready),
      .o_cb_tdata   (cb.tdata),
      .o_cb_tlast   (cb.tlast),
      .o_cb_tuser   (cb.tuser)
  );

  // RUN WATCHDOG
  initial begin
    longint max_cycles;
    max_cycles = 50_000_000;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    wait (ctl.cycle > max_cycles);
    $fatal(1, "tb_top: run exceeded %0d cycles", max_cycles);
  end

  // TEST SEQUENCE
  initial begin
    fth_top_env env;
    fth_top_tests tests;
    int unsigned seed;
    string list;
    string names[$];
    string all_tests[$];

    all_tests = '{
        "selfcheck",
        "al_levels",
        "dci_sizes",
        "random",
        "overlap",
        "illegal",
        "decerr",
        "late_llrs",
        "llr_errors",
        "abort",
        "abort_deadline",
        "ingest_rate",
        "ingest_levels",
        "reset",
        "reset_one_edge",
        "throughput"
    };
    ctl.cycle = 0;
    ctl.rst_n = 1'b0;

    // Loopback ports idle until the selfcheck test starts their partners
    apb_loop.psel = 1'b0;
    apb_loop.penable = 1'b0;
    apb_loop.pready = 1'b0;
    axi_loop.arvalid = 1'b0;
    axi_loop.awvalid = 1'b0;
    axi_loop.wvalid = 1'b0;
    axi_loop.rvalid = 1'b0;
    axi_loop.bvalid = 1'b0;
    axi_loop.rready = 1'b0;
    axi_loop.bready = 1'b0;
    llr_loop.tvalid = 1'b0;
    llr_loop.tready = 1'b0;
    cb_loop.tvalid = 1'b0;
    cb_loop.tready = 1'b0;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    list = "all";
    void'($value$plusargs("TEST=%s", list));
    if (list == "all") begin
      names = all_tests;
    end else begin
      int start;
      start = 0;
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          names.push_back(list.substr(start, i - 1));
          start = i + 1;
        end
      end
    end

    env = new(ctl, apb, axi, llr, cb, seed);
    tests = new(env);
    tests.apb_loop = apb_loop;
    tests.axi_loop = axi_loop;
    tests.llr_loop = llr_loop;
    tests.cb_loop = cb_loop;
    env.start();

    foreach (names[i]) tests.run(names[i]);

    $display("tb_top: %0d passed, %0d failed", tests.passed, tests.failed);
    if (tests.failed != 0) $fatal(1, "tb_top: failures");
    $finish;
  end

endmodule
