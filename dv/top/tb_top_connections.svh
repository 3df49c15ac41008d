// ============================================================================
// tb_top_connections.svh : kg_top port connections by name
// ============================================================================

// AXI4 manager address channel, aw or ar
`ifndef TB_TOP_AXI_ADDRESS_PORTS
`define TB_TOP_AXI_ADDRESS_PORTS(channel) \
    .m_axi_``channel``valid(m_axi_``channel``valid), \
    .m_axi_``channel``ready(m_axi_``channel``ready), \
    .m_axi_``channel``id   (m_axi_``channel``id), \
    .m_axi_``channel``addr (m_axi_``channel``addr), \
    .m_axi_``channel``len  (m_axi_``channel``len), \
    .m_axi_``channel``size (m_axi_``channel``size), \
    .m_axi_``channel``burst(m_axi_``channel``burst), \
    .m_axi_``channel``lock (m_axi_``channel``lock), \
    .m_axi_``channel``cache(m_axi_``channel``cache), \
    .m_axi_``channel``prot (m_axi_``channel``prot), \
    .m_axi_``channel``qos  (m_axi_``channel``qos),
`endif

    .adc_clk       (adc_clk),
    .adc_rst_n     (adc_rst_n),
    .core_clk      (core_clk),
    .core_rst_n    (core_rst_n),
    .adc_l1_i      (adc_l1_i),
    .adc_l1_q      (adc_l1_q),
    .adc_l5        (adc_l5),
    .agc_l1_gain   (agc_l1_gain),
    .agc_l5_gain   (agc_l5_gain),
    .event_in      (event_in),
    .pps_out       (pps_out),
    .pps_qerr      (pps_qerr),
    .pps_qerr_valid(pps_qerr_valid),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    `TB_TOP_AXI_ADDRESS_PORTS(aw)
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    `TB_TOP_AXI_ADDRESS_PORTS(ar)
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .irq_ring      (irq_ring),
    .irq_acq       (irq_acq),
    .irq_time      (irq_time),
    .irq_error     (irq_error)
