# Sign-off figures of the routed unit, read by pnr_report.py

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]

# Slack in ps at each corner; a positive figure is the worst slack, met
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# Logic cells, without taps and fillers
set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type in {CORE BLOCK} || [string match CORE_* $type] && $type ni {CORE_SPACER CORE_WELLTAP}} {
    incr cells
  }
}
puts $report "cells $cells"

# A signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"
close $report
