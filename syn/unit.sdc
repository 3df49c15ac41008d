# ----------------------------------------------------------------------------
# unit.sdc : clocks and port delays of one unit synthesized alone
# ----------------------------------------------------------------------------
# Times are in picoseconds. A unit clocked by clk runs in the core domain.
# The time unit has both core_clk and adc_clk, and its ports are taken in
# the core domain, which is the stricter of the two.

set core_period 1739
set adc_period  12219

set core_port [get_ports -quiet clk]
if {[llength $core_port] == 0} {
  set core_port [get_ports core_clk]
}
create_clock -name core_clk -period $core_period $core_port

set adc_port [get_ports -quiet adc_clk]
if {[llength $adc_port] > 0} {
  create_clock -name adc_clk -period $adc_period $adc_port
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks adc_clk] -to [get_clocks core_clk]
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks core_clk] -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks adc_clk]
}

# ============================================================================
# Ports
# ============================================================================

# A unit's inputs come from registers of its neighbours and its outputs go
# to their registers, so each side is given 30% of the period.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock core_clk -max 520 $data_inputs
set_input_delay  -clock core_clk -min 40  $data_inputs
set_output_delay -clock core_clk -max 520 [all_outputs]
set_output_delay -clock core_clk -min 40  [all_outputs]
