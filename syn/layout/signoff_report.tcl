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

# Read the reference pin of each clock's port delays from the constraints in use
set sdc_file $::env(RESULTS_DIR)/6_1_fill.sdc
set sdc [open $sdc_file r]
set port_delays [dict create]
set references [dict create]
set unreferenced [dict create]
foreach line [split [read $sdc] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line]} {
    continue
  }
  if {![regexp {\-clock \[get_clocks \{([^\}]+)\}\]} $line -> clock]} {
    set clock none
  }
  dict incr port_delays $clock
  if {[regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $line -> pin]} {
    dict lappend references $clock $pin
  } else {
    dict incr unreferenced $clock
  }
}
close $sdc
foreach clock [dict keys $port_delays] {
  set pins {}
  if {[dict exists $references $clock]} {
    set pins [lsort -unique [dict get $references $clock]]
  }
  set missing 0
  if {[dict exists $unreferenced $clock]} {
    set missing [dict get $unreferenced $clock]
  }
  puts $channel "== reference $clock"
  puts $channel "port_delays [dict get $port_delays $clock]"
  puts $channel "without_reference $missing"
  puts $channel "pins [llength $pins]"
  foreach pin $pins {
    puts $channel "pin $pin"
  }
}
close $channel

# Give the clock arrival at each reference pin at each corner
foreach clock [dict keys $references] {
  set pin [lindex [lsort -unique [dict get $references $clock]] 0]
  foreach corner $::env(CORNERS) {
    set channel [open $report_file a]
    puts $channel "== insertion $clock $corner"
    close $channel
    report_arrival -scene $corner [get_pins $pin] >> $report_file
  }
}

# Give the worst slack of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $report_file a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $report_file
  }
}

# Give the recovery and removal slack at each corner
# These checks form the asynchronous path group. The timer lists every group
# where that group is missing, which the summary refuses.
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set channel [open $report_file a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -path_group asynchronous -format slack_only \
      >> $report_file
  }
}
# Write the worst path of each group and check at each corner
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths_file w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $paths_file a]
    puts $channel "== $check $corner"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 1 >> $paths_file
  }
}
puts "signoff: figures in $report_file, worst paths in $paths_file"
