// Port order of the gate-level trace, shared by the recorder and the replay
`define NET_INPUTS {i_rst_n, \
    i_psel, i_penable, i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pprot, \
    i_axi_awready, i_axi_wready, i_axi_bvalid, i_axi_bid, i_axi_bresp, \
    i_axi_arready, i_axi_rvalid, i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast, \
    i_llr_tvalid, i_llr_tdata, i_llr_tkeep, i_llr_tlast, i_llr_tuser, \
    i_cb_tready}

`define NET_OUTPUTS {o_irq, o_prdata, o_pready, o_pslverr, \
    o_axi_awvalid, o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst, \
    o_axi_awlock, o_axi_awcache, o_axi_awprot, \
    o_axi_wvalid, o_axi_wdata, o_axi_wstrb, o_axi_wlast, o_axi_bready, \
    o_axi_arvalid, o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst, \
    o_axi_arlock, o_axi_arcache, o_axi_arprot, o_axi_rready, \
    o_llr_tready, o_cb_tvalid, o_cb_tdata, o_cb_tlast, o_cb_tuser}
