// ============================================================================
// tb_gates_top.sv : kg_top in front of the synthesized netlist
// ============================================================================

// The netlist has no parameters, so its module is renamed kg_top_netlist and
// this stand-in takes the parameters of the testbench. They must match the
// build that was synthesized, which the make target passes as defines.
module kg_top
  import kg_pkg::*;
#(
    parameter int NUM_CHANNELS   = DEFAULT_CHANNELS,
    parameter int NUM_ENGINES    = DEFAULT_ENGINES,
    parameter int NUM_LANES      = DEFAULT_LANES,
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    // Clocks and resets
    input logic adc_clk,
    input logic adc_rst_n,
    input logic core_clk,
    input logic core_rst_n,

    // ADC inputs and AGC
    input  logic [ ADC_W-1:0] adc_l1_i,
    input  logic [ ADC_W-1:0] adc_l1_q,
    input  logic [ ADC_W-1:0] adc_l5,
    output logic [GAIN_W-1:0] agc_l1_gain,
    output logic [GAIN_W-1:0] agc_l5_gain,

    // Time
    input  logic        event_in,
    output logic        pps_out,
    output logic [31:0] pps_qerr,
    output logic        pps_qerr_valid,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [    BEAT_W-1:0] m_axi_wdata,
    output logic [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [    BEAT_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Interrupts
    output logic irq_ring,
    output logic irq_acq,
    output logic irq_time,
    output logic irq_error
);

  if (NUM_CHANNELS != `GATES_NUM_CHANNELS || NUM_ENGINES != `GATES_NUM_ENGINES ||
      NUM_LANES != `GATES_NUM_LANES || FFT_MAX_POINTS != `GATES_FFT_MAX_POINTS)
  begin : gen_build_check
    $error("kg_top: testbench parameters differ from the synthesized build");
  end

  kg_top_netlist u_netlist (
      `include "tb_top_connections.svh"
  );

endmodule
