// ============================================================================
// tb_top_signals.svh : testbench nets of the kg_top ports
// ============================================================================

// AXI4 manager address channel, aw or ar
`ifndef TB_TOP_AXI_ADDRESS
`define TB_TOP_AXI_ADDRESS(channel) \
  logic                   m_axi_``channel``valid; \
  logic                   m_axi_``channel``ready; \
  logic [   AXI_ID_W-1:0] m_axi_``channel``id; \
  logic [ AXI_ADDR_W-1:0] m_axi_``channel``addr; \
  logic [            7:0] m_axi_``channel``len; \
  logic [            2:0] m_axi_``channel``size; \
  logic [            1:0] m_axi_``channel``burst; \
  logic                   m_axi_``channel``lock; \
  logic [            3:0] m_axi_``channel``cache; \
  logic [            2:0] m_axi_``channel``prot; \
  logic [            3:0] m_axi_``channel``qos;
`endif

// ADC, AGC and time
logic [            3:0] adc_l1_i;
logic [            3:0] adc_l1_q;
logic [            3:0] adc_l5;
logic [            7:0] agc_l1_gain;
logic [            7:0] agc_l5_gain;
logic                   event_in = 1'b0;
logic                   pps_out;
logic [           31:0] pps_qerr;
logic                   pps_qerr_valid;

// AXI4-Lite subordinate
logic                   s_axil_awvalid;
logic                   s_axil_awready;
logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
logic [            2:0] s_axil_awprot;
logic                   s_axil_wvalid;
logic                   s_axil_wready;
logic [AXIL_DATA_W-1:0] s_axil_wdata;
logic [            3:0] s_axil_wstrb;
logic                   s_axil_bvalid;
logic                   s_axil_bready;
logic [            1:0] s_axil_bresp;
logic                   s_axil_arvalid;
logic                   s_axil_arready;
logic [AXIL_ADDR_W-1:0] s_axil_araddr;
logic [            2:0] s_axil_arprot;
logic                   s_axil_rvalid;
logic                   s_axil_rready;
logic [AXIL_DATA_W-1:0] s_axil_rdata;
logic [            1:0] s_axil_rresp;

// AXI4 manager
`TB_TOP_AXI_ADDRESS(aw)
logic                   m_axi_wvalid;
logic                   m_axi_wready;
logic [ AXI_DATA_W-1:0] m_axi_wdata;
logic [           15:0] m_axi_wstrb;
logic                   m_axi_wlast;
logic                   m_axi_bvalid;
logic                   m_axi_bready;
logic [   AXI_ID_W-1:0] m_axi_bid;
logic [            1:0] m_axi_bresp;
`TB_TOP_AXI_ADDRESS(ar)
logic                   m_axi_rvalid;
logic                   m_axi_rready;
logic [   AXI_ID_W-1:0] m_axi_rid;
logic [ AXI_DATA_W-1:0] m_axi_rdata;
logic [            1:0] m_axi_rresp;
logic                   m_axi_rlast;

// Interrupts
logic                   irq_ring;
logic                   irq_acq;
logic                   irq_time;
logic                   irq_error;
