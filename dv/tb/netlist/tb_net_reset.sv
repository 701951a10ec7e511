// Starts the synthesized fth_top from X and checks its control outputs through reset and the scrub.
`timescale 1ns / 1ps
module tb_net_reset;
  import fth_pkg::*;

  localparam real PERIOD = 2.604;
  localparam int RESET_CYCLES = 8;
  localparam int SCRUB_LIMIT = 4096;  // cycles allowed for the scrub
  localparam int AFTER_SCRUB = 1000;  // cycles checked after it
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_ENGINE_EN = 12'h014;
  localparam logic [11:0] REG_ENGINE_STATE = 12'h018;
  localparam logic [31:0] ID_VALUE = 32'h4653_4C31;

  // PORTS
  logic                  i_clk;
  logic                  i_rst_n;
  logic                  i_psel;
  logic                  i_penable;
  logic                  i_pwrite;
  logic [APB_ADDR_W-1:0] i_paddr;
  logic [APB_DATA_W-1:0] i_pwdata;
  logic [           3:0] i_pstrb;
  logic [           2:0] i_pprot;
  logic                  i_axi_awready;
  logic                  i_axi_wready;
  logic                  i_axi_bvalid;
  logic [  AXI_ID_W-1:0] i_axi_bid;
  logic [           1:0] i_axi_bresp;
  logic                  i_axi_arready;
  logic                  i_axi_rvalid;
  logic [  AXI_ID_W-1:0] i_axi_rid;
  logic [AXI_DATA_W-1:0] i_axi_rdata;
  logic [           1:0] i_axi_rresp;
  logic                  i_axi_rlast;
  logic                  i_llr_tvalid;
  logic [LLR_DATA_W-1:0] i_llr_tdata;
  logic [ LLR_LANES-1:0] i_llr_tkeep;
  logic                  i_llr_tlast;
  logic [LLR_USER_W-1:0] i_llr_tuser;
  logic                  i_cb_tready;
  wire                   o_irq;
  wire  [APB_DATA_W-1:0] o_prdata;
  wire                   o_pready;
  wire                   o_pslverr;
  wire                   o_axi_awvalid;
  wire  [  AXI_ID_W-1:0] o_axi_awid;
  wire  [AXI_ADDR_W-1:0] o_axi_awaddr;
  wire  [           7:0] o_axi_awlen;
  wire  [           2:0] o_axi_awsize;
  wire  [           1:0] o_axi_awburst;
  wire                   o_axi_awlock;
  wire  [           3:0] o_axi_awcache;
  wire  [           2:0] o_axi_awprot;
  wire                   o_axi_wvalid;
  wire  [AXI_DATA_W-1:0] o_axi_wdata;
  wire  [AXI_STRB_W-1:0] o_axi_wstrb;
  wire                   o_axi_wlast;
  wire                   o_axi_bready;
  wire                   o_axi_arvalid;
  wire  [  AXI_ID_W-1:0] o_axi_arid;
  wire  [AXI_ADDR_W-1:0] o_axi_araddr;
  wire  [           7:0] o_axi_arlen;
  wire  [           2:0] o_axi_arsize;
  wire  [           1:0] o_axi_arburst;
  wire                   o_axi_arlock;
  wire  [           3:0] o_axi_arcache;
  wire  [           2:0] o_axi_arprot;
  wire                   o_axi_rready;
  wire                   o_llr_tready;
  wire                   o_cb_tvalid;
  wire  [ CB_DATA_W-1:0] o_cb_tdata;
  wire                   o_cb_tlast;
  wire  [ CB_USER_W-1:0] o_cb_tuser;

  // The netlist has no parameters left, and the RTL run of the benches sets
  // the engine count of the netlist.
`ifdef NET_RTL
  fth_top #(
      .NUM_ENGINES(`NET_RTL)
  ) dut (
`else
  fth_top dut (
`endif
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_irq        (o_irq),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_llr_tvalid (i_llr_tvalid),
      .o_llr_tready (o_llr_tready),
      .i_llr_tdata  (i_llr_tdata),
      .i_llr_tkeep  (i_llr_tkeep),
      .i_llr_tlast  (i_llr_tlast),
      .i_llr_tuser  (i_llr_tuser),
      .o_cb_tvalid  (o_cb_tvalid),
      .i_cb_tready  (i_cb_tready),
      .o_cb_tdata   (o_cb_tdata),
      .o_cb_tlast   (o_cb_tlast),
      .o_cb_tuser   (o_cb_tuser)
  );

  // CLOCK
  initial begin
    i_clk = 1'b0;
    forever #(PERIOD / 2) i_clk = !i_clk;
  end

  // CONTROL OUTPUT CHECK
  // Every handshake output, TLAST, WLAST, PREADY, PSLVERR and the interrupt
  // must be 0 or 1 in every cycle from the first cycle after reset release.
  longint cycle;
  longint checked;
  int errors;
  bit checking;

  logic [14:0] control;

  assign control = {o_irq, o_pready, o_pslverr, o_axi_awvalid, o_axi_wvalid, o_axi_wlast,
                    o_axi_bready, o_axi_arvalid, o_axi_rready, o_llr_tready, o_cb_tvalid,
                    o_cb_tlast, 3'b000};

  always @(negedge i_clk) begin
    if (checking) begin
      checked++;
      if ((^control) === 1'bx) begin
        errors++;
        if (errors <= 20) begin
          $display("tb_net_reset: cycle %0d after release: unknown control output, irq %b pready %b pslverr %b aw %b w %b wlast %b b %b ar %b r %b llr %b cb %b tlast %b",
                   cycle, o_irq, o_pready, o_pslverr, o_axi_awvalid, o_axi_wvalid, o_axi_wlast,
                   o_axi_bready, o_axi_arvalid, o_axi_rready, o_llr_tready, o_cb_tvalid, o_cb_tlast);
        end
      end
    end
  end

  always @(posedge i_clk) if (checking) cycle++;

  // APB READ
  // Inputs change a quarter period after the edge.
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge i_clk);
    #(PERIOD / 4);
    i_psel = 1'b1;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = addr;
    @(posedge i_clk);
    #(PERIOD / 4);
    i_penable = 1'b1;
    #(PERIOD / 2);
    if (o_pready !== 1'b1) begin
      errors++;
      $display("tb_net_reset: cycle %0d: PREADY %b in the access phase of 0x%03h", cycle, o_pready, addr);
    end
    if (o_pslverr !== 1'b0) begin
      errors++;
      $display("tb_net_reset: cycle %0d: PSLVERR %b on 0x%03h", cycle, o_pslverr, addr);
    end
    data = o_prdata;
    @(posedge i_clk);
    #(PERIOD / 4);
    i_psel = 1'b0;
    i_penable = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] data;
    int engines;
    longint scrub_end;

    errors = 0;
    checked = 0;
    cycle = 0;
    checking = 1'b0;
    engines = 1;
    void'($value$plusargs("ENGINES=%d", engines));

    i_rst_n = 1'b0;
    i_psel = 1'b0;
    i_penable = 1'b0;
    i_pwrite = 1'b0;
    i_paddr = '0;
    i_pwdata = '0;
    i_pstrb = '0;
    i_pprot = '0;
    i_axi_awready = 1'b0;
    i_axi_wready = 1'b0;
    i_axi_bvalid = 1'b0;
    i_axi_bid = '0;
    i_axi_bresp = '0;
    i_axi_arready = 1'b0;
    i_axi_rvalid = 1'b0;
    i_axi_rid = '0;
    i_axi_rdata = '0;
    i_axi_rresp = '0;
    i_axi_rlast = 1'b0;
    i_llr_tvalid = 1'b0;
    i_llr_tdata = '0;
    i_llr_tkeep = '0;
    i_llr_tlast = 1'b0;
    i_llr_tuser = '0;
    i_cb_tready = 1'b1;

    repeat (RESET_CYCLES) @(posedge i_clk);
    #(PERIOD / 4);
    i_rst_n = 1'b1;
    checking = 1'b1;

    // A register read in the first cycle after release
    i_psel = 1'b1;
    i_paddr = REG_ID;
    @(posedge i_clk);
    #(PERIOD / 4);
    i_penable = 1'b1;
    #(PERIOD / 2);
    if (o_pready !== 1'b1 || o_prdata !== ID_VALUE) begin
      errors++;
      $display("tb_net_reset: first read after release: PREADY %b, ID %h", o_pready, o_prdata);
    end
    @(posedge i_clk);
    #(PERIOD / 4);
    i_psel = 1'b0;
    i_penable = 1'b0;

    // Scrub
    scrub_end = -1;
    while (scrub_end < 0 && cycle < SCRUB_LIMIT) begin
      apb_read(REG_STATUS, data);
      if (data[0] === 1'b0) scrub_end = cycle;
      else if (data[0] !== 1'b1) begin
        errors++;
        $display("tb_net_reset: cycle %0d: STATUS reads %h", cycle, data);
      end
      repeat (13) @(posedge i_clk);
    end
    if (scrub_end < 0) begin
      errors++;
      $display("tb_net_reset: scrub still busy after %0d cycles", SCRUB_LIMIT);
    end else begin
      $display("tb_net_reset: SCRUB_BUSY read 0 at cycle %0d after release", scrub_end);
    end

    // After the scrub
    apb_read(REG_ENGINE_EN, data);
    if (data !== 32'((1 << engines) - 1)) begin
      errors++;
      $display("tb_net_reset: ENGINE_EN reads %h for %0d engines", data, engines);
    end
    apb_read(REG_ENGINE_STATE, data);
    if (data !== 32'h0) begin
      errors++;
      $display("tb_net_reset: ENGINE_STATE reads %h", data);
    end
    repeat (AFTER_SCRUB) @(posedge i_clk);

    $display("tb_net_reset: %0d cycles checked, %0d errors", checked, errors);
    if (errors == 0 && scrub_end >= 0) $display("tb_net_reset: PASS");
    else $display("tb_net_reset: FAIL");
    $finish;
  end

endmodule
