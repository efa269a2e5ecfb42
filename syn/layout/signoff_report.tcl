# Sign-off figures of one routed unit, sourced after the final report

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# Count signal nets with two or more pins and no wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "== routing"
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted"
close $channel

# Give the worst slack of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $report_file
  }
}
puts "signoff: figures in $report_file"
