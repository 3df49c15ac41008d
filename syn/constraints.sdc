# ----------------------------------------------------------------------------
# constraints.sdc : clocks and port delays of kg_top
# ----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 libraries.

# ============================================================================
# Clocks
# ============================================================================

set core_period 1739
set adc_period  12219

create_clock -name core_clk -period $core_period [get_ports core_clk]
create_clock -name adc_clk  -period $adc_period  [get_ports adc_clk]

# Synthesis keeps no margin of its own and spends spare time on area, so the
# core clock carries a setup uncertainty. It leaves room for jitter and for
# the buffers that layout adds on nets of high fan-out, and it cost 0.3% of
# cells in the default build.
set core_setup_margin 150
set_clock_uncertainty -setup $core_setup_margin [get_clocks core_clk]

# ============================================================================
# Clock domain crossings
# ============================================================================

# The two clocks come from unrelated sources. Every crossing goes through the
# asynchronous FIFO, a two-flop synchronizer or the handshake wrapper, so a
# crossing path ends at a synchronizer input, at the FIFO read register or at
# the handshake data register. These paths are bounded to one core period
# without clock latency, in place of a clock group, which would leave them
# unbounded. The bound keeps the skew across a Gray pointer below one cycle
# of its faster side, and the handshake data settled before the synchronized
# request is seen. Hold is not checked between the clocks.
set cdc_max_delay $core_period

set_max_delay -ignore_clock_latency $cdc_max_delay \
  -from [get_clocks adc_clk] -to [get_clocks core_clk]
set_max_delay -ignore_clock_latency $cdc_max_delay \
  -from [get_clocks core_clk] -to [get_clocks adc_clk]
set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks adc_clk]

# ============================================================================
# Port drive and load
# ============================================================================

# Every input is driven by a buffer of the SoC, and every output carries the
# input of a few cells and the wire to them. Capacitance is in fF.
set port_driver BUFx2_ASAP7_75t_R
set port_load   4.0

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ============================================================================
# Core domain ports
# ============================================================================

set core_inputs [get_ports {
  s_axil_awvalid s_axil_awaddr  s_axil_awprot
  s_axil_wvalid  s_axil_wdata   s_axil_wstrb
  s_axil_bready
  s_axil_arvalid s_axil_araddr  s_axil_arprot
  s_axil_rready
  m_axi_awready  m_axi_wready
  m_axi_bvalid   m_axi_bid      m_axi_bresp
  m_axi_arready
  m_axi_rvalid   m_axi_rid      m_axi_rdata   m_axi_rresp  m_axi_rlast
}]

set core_outputs [get_ports {
  s_axil_awready s_axil_wready
  s_axil_bvalid  s_axil_bresp
  s_axil_arready
  s_axil_rvalid  s_axil_rdata   s_axil_rresp
  m_axi_awvalid  m_axi_awid     m_axi_awaddr  m_axi_awlen  m_axi_awsize
  m_axi_awburst  m_axi_awlock   m_axi_awcache m_axi_awprot m_axi_awqos
  m_axi_wvalid   m_axi_wdata    m_axi_wstrb   m_axi_wlast
  m_axi_bready
  m_axi_arvalid  m_axi_arid     m_axi_araddr  m_axi_arlen  m_axi_arsize
  m_axi_arburst  m_axi_arlock   m_axi_arcache m_axi_arprot m_axi_arqos
  m_axi_rready
  irq_ring       irq_acq        irq_time      irq_error
}]

set_input_delay  -clock core_clk -max 520 $core_inputs
set_input_delay  -clock core_clk -min 40  $core_inputs
set_output_delay -clock core_clk -max 520 $core_outputs
set_output_delay -clock core_clk -min 40  $core_outputs

# The reset comes from a flop of the SoC reset controller and fans out to
# every register, so it arrives early to leave the period to its buffer tree.
set_input_delay -clock core_clk -max 100 [get_ports core_rst_n]
set_input_delay -clock core_clk -min 20  [get_ports core_rst_n]

# ============================================================================
# ADC domain ports
# ============================================================================

# event_in has no phase relation to adc_clk. Its delays only bound the wire
# to the first flop of its synchronizer.
set adc_inputs [get_ports {
  adc_l1_i adc_l1_q adc_l5
  event_in
}]

set adc_outputs [get_ports {
  agc_l1_gain agc_l5_gain
  pps_out     pps_qerr    pps_qerr_valid
}]

set_input_delay  -clock adc_clk -max 3000 $adc_inputs
set_input_delay  -clock adc_clk -min 200  $adc_inputs
set_output_delay -clock adc_clk -max 3000 $adc_outputs
set_output_delay -clock adc_clk -min 200  $adc_outputs

set_input_delay -clock adc_clk -max 600 [get_ports adc_rst_n]
set_input_delay -clock adc_clk -min 20  [get_ports adc_rst_n]
