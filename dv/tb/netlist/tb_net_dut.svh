// Ports and instance of fth_top, shared by the gate-level benches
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
