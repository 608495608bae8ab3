# Sign-off figures of a finished layout, run by the flow after its final
# report: worst setup and hold slack at every corner, and the nets that carry
# no wire. The figures go to 6_layout_checks.rpt for the layout check.

set report $::env(REPORTS_DIR)/6_layout_checks.rpt
set channel [open $report w]
puts $channel "design $::env(DESIGN_NAME)"
close $channel

# Slack by corner, with the extracted parasitics that the final report read.
# Recovery and removal from rst_n count with setup and hold.
set channel [open $report a]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $channel [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
close $channel

# Routing. A signal net with two or more pins must carry a wire.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

set channel [open $report a]
puts $channel "nets routed $routed"
puts $channel "nets unrouted $unrouted"
close $channel

# Clock arrival at the registers by corner, against which a unit's minimum
# port delays count. Not read by the layout check.
set latency_report $::env(REPORTS_DIR)/6_clock_latency.rpt
file delete $latency_report
foreach corner $::env(CORNERS) {
  set channel [open $latency_report a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -corner $corner >> $latency_report
}
