# ----------------------------------------------------------------------------
# synth.tcl : gatesyn synthesis of one build of the design
# ----------------------------------------------------------------------------
# Settings are read from the environment, where tools.mk puts them.

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 3
  }
  return $default
}

# File list reader
proc read_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    foreach word $line {
      lappend words $word
    }
  }
  close $channel
  set sources {}
  set includes {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set nested [read_list [lindex $words $index]]
      lappend sources {*}[lindex $nested 0]
      lappend includes {*}[lindex $nested 1]
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [split [string range $word 8 end] "+"] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[string match "-I*" $word]} {
      lappend includes [string range $word 2 end]
    } else {
      lappend sources $word
    }
  }
  return [list $sources $includes]
}

set top      [setting SYNTH_TOP]
set filelist [setting SYNTH_FILELIST]
set sdc      [setting SYNTH_SDC]
set out      [setting SYNTH_OUT]
set threads  [setting SYNTH_THREADS 1]
set effort   [setting SYNTH_EFFORT medium]
set params   [setting SYNTH_PARAMS " "]
set libs     [setting SYNTH_LIBS]
set dont_use [setting SYNTH_DONT_USE " "]
set resets   [setting SYNTH_RESETS " "]

file mkdir $out
set_thread_count $threads

# Libraries
foreach lib $libs {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Both resets are named, or synthesis takes the first one alone for the
# reset and folds registers on that guess.
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}

# Sources
set design [read_list $filelist]
set options [list -top $top]
foreach folder [lindex $design 1] {
  lappend options -include $folder
}
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}[lindex $design 0]

# Constraints and build
set_design_rules -same_polarity
read_sdc $sdc
synthesize -effort $effort -stages $out/stages

# Results
write_netlist $out/$top.v
report_results > $out/results.rpt
report_checks -path_count 20 > $out/timing.rpt
report_estimate > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_self_check > $out/self_check.rpt
write_reference -findings $out/reference.findings $out/reference.v
puts "worst slack with ideal clocks and unbuffered nets (ps): [worst_slack]"
