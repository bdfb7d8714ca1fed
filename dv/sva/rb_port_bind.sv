// Port checker binds
bind rb_top rb_axis_chk u_lane0_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s0_axis_tvalid),
    .tready(s0_axis_tready),
    .tdata (s0_axis_tdata),
    .tuser (s0_axis_tuser)
);

bind rb_top rb_axis_chk u_lane1_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s1_axis_tvalid),
    .tready(s1_axis_tready),
    .tdata (s1_axis_tdata),
    .tuser (s1_axis_tuser)
);

bind rb_top rb_apb_chk u_apb_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq)
);

bind rb_top rb_axi_wr_chk u_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready)
);
