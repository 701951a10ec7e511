// Port trace of fth_top for the gate-level replay, bound into the RTL run.
module tb_net_record
  import fth_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_irq,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [           2:0] i_pprot,
    input logic [APB_DATA_W-1:0] o_prdata,
    input logic                  o_pready,
    input logic                  o_pslverr,
    input logic                  o_axi_awvalid,
    input logic                  i_axi_awready,
    input logic [  AXI_ID_W-1:0] o_axi_awid,
    input logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    input logic [           7:0] o_axi_awlen,
    input logic [           2:0] o_axi_awsize,
    input logic [           1:0] o_axi_awburst,
    input logic                  o_axi_awlock,
    input logic [           3:0] o_axi_awcache,
    input logic [           2:0] o_axi_awprot,
    input logic                  o_axi_wvalid,
    input logic                  i_axi_wready,
    input logic [AXI_DATA_W-1:0] o_axi_wdata,
    input logic [AXI_STRB_W-1:0] o_axi_wstrb,
    input logic                  o_axi_wlast,
    input logic                  i_axi_bvalid,
    input logic                  o_axi_bready,
    input logic [  AXI_ID_W-1:0] i_axi_bid,
    input logic [           1:0] i_axi_bresp,
    input logic                  o_axi_arvalid,
    input logic                  i_axi_arready,
    input logic [  AXI_ID_W-1:0] o_axi_arid,
    input logic [AXI_ADDR_W-1:0] o_axi_araddr,
    input logic [           7:0] o_axi_arlen,
    input logic [           2:0] o_axi_arsize,
    input logic [           1:0] o_axi_arburst,
    input logic                  o_axi_arlock,
    input logic [           3:0] o_axi_arcache,
    input logic [           2:0] o_axi_arprot,
    input logic                  i_axi_rvalid,
    input logic                  o_axi_rready,
    input logic [  AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [           1:0] i_axi_rresp,
    input logic                  i_axi_rlast,
    input logic                  i_llr_tvalid,
    input logic                  o_llr_tready,
    input logic [LLR_DATA_W-1:0] i_llr_tdata,
    input logic [ LLR_LANES-1:0] i_llr_tkeep,
    input logic                  i_llr_tlast,
    input logic [LLR_USER_W-1:0] i_llr_tuser,
    input logic                  o_cb_tvalid,
    input logic                  i_cb_tready,
    input logic [ CB_DATA_W-1:0] o_cb_tdata,
    input logic                  o_cb_tlast,
    input logic [ CB_USER_W-1:0] o_cb_tuser
);

  `include "tb_net_ports.svh"

  int fd;
  longint cycles;

  initial begin
    string path;
    fd = 0;
    cycles = 0;
    if ($value$plusargs("NET_TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "tb_net_record: cannot write %0s", path);
    end
  end

  // Inputs as the design samples them at the edge, and the outputs of the
  // cycle that the edge ends
  always @(posedge i_clk) begin
    if (fd != 0) begin
      $fwrite(fd, "%h %h\n", `NET_INPUTS, `NET_OUTPUTS);
      cycles++;
    end
  end

  final begin
    if (fd != 0) begin
      $fwrite(fd, "end %0d\n", cycles);
      $fclose(fd);
    end
  end

endmodule

bind fth_top tb_net_record u_net_record (.*);
