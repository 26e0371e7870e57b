# SLACK PER CORNER
set report [open $::env(REPORTS_DIR)/6_final_checks.rpt w]
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts $report [format "slack %s %s %.1f %.1f" $corner $check \
      [sta::worst_slack -$check -scene $corner] \
      [sta::total_negative_slack -$check -scene $corner]]
  }
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
