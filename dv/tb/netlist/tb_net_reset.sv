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
  `include "tb_net_dut.svh"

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
