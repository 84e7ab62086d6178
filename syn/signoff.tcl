# Sign-off figures of the routed unit, read by pnr_report.py

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check \
      [worst_slack -$side -corner $corner] [total_negative_slack -$side -corner $corner]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Exceptions left on the reset port
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set reset_paths [llength [find_timing_paths -from $reset_ports -path_delay min_max]]
  puts $report "reset_paths $reset_paths"
}
close $report
