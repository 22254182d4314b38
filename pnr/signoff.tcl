# =============================================================================
# signoff.tcl  Slack by corner and unrouted nets of the final layout
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack by corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $report [format "slack %s %s worst %.4f total %.4f" $corner $check \
      [worst_slack -$delay -corner $corner] [total_negative_slack -$delay -corner $corner]]
  }
}

# Signal nets of two or more pins that hold no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

close $report
