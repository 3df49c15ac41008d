# ----------------------------------------------------------------------------
# unit.sdc : clocks and port delays of one unit synthesized alone
# ----------------------------------------------------------------------------
# Times are in picoseconds. A unit clocked by clk runs in the core domain.
# The time unit has both core_clk and adc_clk.
#
# The core-domain ports are timed against core_ports, a virtual clock of the
# core period that stands for the registers of the neighbouring units. The
# router gives it the arrival of the unit's own clock tree, since at the top
# both sides hang on one tree. Against the bare clock edge every input that
# meets a register would fail hold by the depth of the tree.

set core_period 1739
set adc_period  12219

# A unit of logic alone has no clock port and takes core_clk as a virtual
# clock.
set core_port [get_ports -quiet clk]
if {[llength $core_port] == 0} {
  set core_port [get_ports -quiet core_clk]
}
if {[llength $core_port] > 0} {
  create_clock -name core_clk -period $core_period $core_port
} else {
  create_clock -name core_clk -period $core_period
}
create_clock -name core_ports -period $core_period

set adc_port [get_ports -quiet adc_clk]
if {[llength $adc_port] > 0} {
  create_clock -name adc_clk -period $adc_period $adc_port
  set core_clocks [get_clocks {core_clk core_ports}]
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks adc_clk] -to $core_clocks
  set_max_delay -ignore_clock_latency $core_period \
    -from $core_clocks -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to $core_clocks
  set_false_path -hold -from $core_clocks -to [get_clocks adc_clk]
}

# ============================================================================
# Ports
# ============================================================================

# A unit's inputs come from registers of its neighbours and its outputs go
# to their registers, so each side is given 30% of the period. The resets
# and the ports of the ADC domain keep the delays of the top's own ports,
# since a unit takes those straight from the top.
set core_resets {rst_n core_rst_n}
set adc_resets  {adc_rst_n}
set adc_names   {
  adc_l1_i  adc_l1_q        adc_l5
  adc_count adc_count_valid event_in
  agc_l1_gain agc_l5_gain
  pps_out   pps_qerr        pps_qerr_valid
}

set core_inputs  {}
set core_outputs {}
set reset_inputs {}
set adc_reset_inputs {}
set adc_inputs   {}
set adc_outputs  {}
foreach port [all_inputs -no_clocks] {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  if {[lsearch -exact $core_resets $name] >= 0} {
    lappend reset_inputs $port
  } elseif {[lsearch -exact $adc_resets $name] >= 0} {
    lappend adc_reset_inputs $port
  } elseif {[lsearch -exact $adc_names $name] >= 0} {
    lappend adc_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" name
  if {[lsearch -exact $adc_names $name] >= 0} {
    lappend adc_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# A neighbour's buffer drives every input, and every output carries the
# input of a few cells and the wire to them.
set port_driver BUFx2_ASAP7_75t_R
set port_load   4.0

set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

set_input_delay  -clock core_ports -max 520 $core_inputs
set_input_delay  -clock core_ports -min 40  $core_inputs
set_output_delay -clock core_ports -max 520 $core_outputs
set_output_delay -clock core_ports -min 40  $core_outputs

if {[llength $reset_inputs] > 0} {
  set_input_delay -clock core_ports -max 100 $reset_inputs
  set_input_delay -clock core_ports -min 20  $reset_inputs
}

if {[llength $adc_port] > 0} {
  if {[llength $adc_inputs] > 0} {
    set_input_delay -clock adc_clk -max 3000 $adc_inputs
    set_input_delay -clock adc_clk -min 200  $adc_inputs
  }
  if {[llength $adc_outputs] > 0} {
    set_output_delay -clock adc_clk -max 3000 $adc_outputs
    set_output_delay -clock adc_clk -min 200  $adc_outputs
  }
  if {[llength $adc_reset_inputs] > 0} {
    set_input_delay -clock adc_clk -max 600 $adc_reset_inputs
    set_input_delay -clock adc_clk -min 20  $adc_reset_inputs
  }
}
