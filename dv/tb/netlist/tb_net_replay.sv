// Replays a port trace of the RTL on the synthesized fth_top and compares its outputs.
`timescale 1ns / 1ps
module tb_net_replay;
  import fth_pkg::*;

  localparam real PERIOD = 2.604;

  // PORTS
  `include "tb_net_dut.svh"
  `include "tb_net_ports.svh"

  localparam int IN_W = $bits(`NET_INPUTS);
  localparam int OUT_W = $bits(`NET_OUTPUTS);

  logic [IN_W-1:0] in_rec;
  logic [OUT_W-1:0] out_rec;
  logic [OUT_W-1:0] out_now;
  logic [OUT_W-1:0] out_want;

  assign out_now = `NET_OUTPUTS;

  // The recorded outputs, unpacked by the same order
  logic                  w_irq;
  logic [APB_DATA_W-1:0] w_prdata;
  logic                  w_pready;
  logic                  w_pslverr;
  logic                  w_awvalid;
  logic [  AXI_ID_W-1:0] w_awid;
  logic [AXI_ADDR_W-1:0] w_awaddr;
  logic [           7:0] w_awlen;
  logic [           2:0] w_awsize;
  logic [           1:0] w_awburst;
  logic                  w_awlock;
  logic [           3:0] w_awcache;
  logic [           2:0] w_awprot;
  logic                  w_wvalid;
  logic [AXI_DATA_W-1:0] w_wdata;
  logic [AXI_STRB_W-1:0] w_wstrb;
  logic                  w_wlast;
  logic                  w_bready;
  logic                  w_arvalid;
  logic [  AXI_ID_W-1:0] w_arid;
  logic [AXI_ADDR_W-1:0] w_araddr;
  logic [           7:0] w_arlen;
  logic [           2:0] w_arsize;
  logic [           1:0] w_arburst;
  logic                  w_arlock;
  logic [           3:0] w_arcache;
  logic [           2:0] w_arprot;
  logic                  w_rready;
  logic                  w_tready;
  logic                  w_cb_tvalid;
  logic [ CB_DATA_W-1:0] w_cb_tdata;
  logic                  w_cb_tlast;
  logic [ CB_USER_W-1:0] w_cb_tuser;

  assign {w_irq, w_prdata, w_pready, w_pslverr,
          w_awvalid, w_awid, w_awaddr, w_awlen, w_awsize, w_awburst, w_awlock, w_awcache, w_awprot,
          w_wvalid, w_wdata, w_wstrb, w_wlast, w_bready,
          w_arvalid, w_arid, w_araddr, w_arlen, w_arsize, w_arburst, w_arlock, w_arcache, w_arprot,
          w_rready, w_tready, w_cb_tvalid, w_cb_tdata, w_cb_tlast, w_cb_tuser} = out_want;

  // COMPARISON
  // Handshake signals, the interrupt and PREADY and PSLVERR must equal the
  // RTL in every cycle, X included. Payloads are compared only while their
  // valid is asserted, because the RTL started from random flop values.
  longint cycle;
  longint compared;
  int errors;

  task automatic expect_equal(input string name, input logic [255:0] got, input logic [255:0] want);
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("tb_net_replay: cycle %0d: %0s is %h, RTL %h", cycle, name, got, want);
    end
  endtask

  task automatic compare();
    compared++;
    expect_equal("o_irq", o_irq, w_irq);
    expect_equal("o_pready", o_pready, w_pready);
    expect_equal("o_pslverr", o_pslverr, w_pslverr);
    expect_equal("o_axi_awvalid", o_axi_awvalid, w_awvalid);
    expect_equal("o_axi_wvalid", o_axi_wvalid, w_wvalid);
    expect_equal("o_axi_bready", o_axi_bready, w_bready);
    expect_equal("o_axi_arvalid", o_axi_arvalid, w_arvalid);
    expect_equal("o_axi_rready", o_axi_rready, w_rready);
    expect_equal("o_llr_tready", o_llr_tready, w_tready);
    expect_equal("o_cb_tvalid", o_cb_tvalid, w_cb_tvalid);
    if (i_psel && i_penable && !i_pwrite && w_pready) expect_equal("o_prdata", o_prdata, w_prdata);
    if (w_awvalid) begin
      expect_equal("aw", {o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst,
                          o_axi_awlock, o_axi_awcache, o_axi_awprot},
                   {w_awid, w_awaddr, w_awlen, w_awsize, w_awburst, w_awlock, w_awcache, w_awprot});
    end
    if (w_wvalid) begin
      expect_equal("o_axi_wdata", o_axi_wdata, w_wdata);
      expect_equal("w", {o_axi_wstrb, o_axi_wlast}, {w_wstrb, w_wlast});
    end
    if (w_arvalid) begin
      expect_equal("ar", {o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst,
                          o_axi_arlock, o_axi_arcache, o_axi_arprot},
                   {w_arid, w_araddr, w_arlen, w_arsize, w_arburst, w_arlock, w_arcache, w_arprot});
    end
    if (w_cb_tvalid) begin
      expect_equal("cb", {o_cb_tdata, o_cb_tlast, o_cb_tuser}, {w_cb_tdata, w_cb_tlast, w_cb_tuser});
    end
  endtask

  // REPLAY
  // Each line holds the inputs that the RTL sampled at one clock edge and
  // the outputs just before it. The inputs are applied after the previous
  // edge and the outputs compared a quarter period before the next one.
  initial begin
    string path;
    string word;
    int fd;
    int status;
    longint ends;
    longint reset_cycles;
    bit done;
    bit started;

    errors = 0;
    cycle = 0;
    compared = 0;
    reset_cycles = 0;
    done = 1'b0;
    started = 1'b0;
    i_clk = 1'b0;
    if (!$value$plusargs("NET_TRACE=%s", path)) $fatal(1, "tb_net_replay: no +NET_TRACE");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_net_replay: cannot read %0s", path);

    while (!done) begin
      status = $fscanf(fd, "%s", word);
      if (status != 1) begin
        $display("tb_net_replay: trace ends after %0d cycles without its end line", cycle);
        errors++;
        done = 1'b1;
      end else if (word == "end") begin
        status = $fscanf(fd, "%d", ends);
        if (status != 1 || ends != cycle) begin
          $display("tb_net_replay: end line counts %0d cycles, trace has %0d", ends, cycle);
          errors++;
        end
        done = 1'b1;
      end else begin
        status = $sscanf(word, "%h", in_rec);
        if (status == 1) status = $fscanf(fd, "%h", out_rec);
        if (status != 1) begin
          $display("tb_net_replay: unparsed line at cycle %0d", cycle);
          errors++;
          done = 1'b1;
        end else begin
          `NET_INPUTS = in_rec;
          out_want = out_rec;
          #(PERIOD / 4);
          // From the second reset cycle on, as the reset is synchronous
          if (started) compare();
          if (!i_rst_n) reset_cycles++;
          if (reset_cycles >= 2) started = 1'b1;
          #(PERIOD / 4);
          i_clk = 1'b1;
          #(PERIOD / 2);
          i_clk = 1'b0;
          cycle++;
        end
      end
    end

    $display("tb_net_replay: %0d cycles, %0d compared, %0d mismatches", cycle, compared, errors);
    if (errors == 0 && compared > 0) $display("tb_net_replay: PASS");
    else $display("tb_net_replay: FAIL");
    $finish;
  end

endmodule
