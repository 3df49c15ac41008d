# ----------------------------------------------------------------------------
# corner_slack.tcl : worst setup and hold slack of each corner
# ----------------------------------------------------------------------------
# Runs after the final report, on the extracted parasitics. The flow's own
# report gives the worst of all corners together, so each corner is written
# here on a line of its own, in picoseconds.

set report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report [format "%-4s setup %10.1f" $corner $setup]
  puts $report [format "%-4s hold  %10.1f" $corner $hold]
}
close $report
