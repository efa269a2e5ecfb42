# Slow-corner synthesis of one top with gatesyn

proc fail {message} {
  puts stderr "synth: error: $message"
  exit 1
}

# Read the arguments
if {[llength $argv] < 4} {
  fail "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUT_DIR \[PARAMETER=VALUE ..\]"
}
lassign $argv top filelist sdc out_dir
set parameters [lrange $argv 4 end]
if {![info exists ::env(FLOW_HOME)]} {
  fail "FLOW_HOME is not set"
}
set mock_memories [expr {[info exists ::env(SYNTH_MEMORY_MOCK)] && $::env(SYNTH_MEMORY_MOCK) eq "1"}]
set threads 2
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
file mkdir $out_dir
puts "synth: $top from $filelist into $out_dir"

# Expand the file list, with names relative to the list's folder
set list_dir [file dirname [file normalize $filelist]]
set sources {}
set defines {}
set channel [open $filelist r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $line -> words]} {
    foreach word [split $words +] {
      if {$word ne ""} {
        lappend defines $word
      }
    }
    continue
  }
  if {[string match "+*" $line] || [string match "-*" $line]} {
    fail "file list option not understood: $line"
  }
  lappend sources [file join $list_dir $line]
}
close $channel

# Read the slow-corner RVT cells, then the RAM macros
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set found [glob -nocomplain $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
  if {[llength $found] != 1} {
    fail "expected one slow-corner library for $group in $lib_dir, found [llength $found]"
  }
  lappend cell_libs [lindex $found 0]
}
set macro_libs [lsort [glob -nocomplain $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
if {[llength $macro_libs] == 0} {
  fail "no RAM macro libraries in $lib_dir"
}
puts "synth: [llength $cell_libs] cell libraries, [llength $macro_libs] macro libraries"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$cell_libs
read_liberty {*}$macro_libs

# Name the sources
set options [list -top $top -ignore_assertions]
foreach define $defines {
  lappend options -define $define
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl {*}$options {*}$sources

# State the settings
set_thread_count $threads
set_design_rules -same_polarity
if {$mock_memories} {
  puts "synth: memories over the limit are cut to one word, so this netlist is for timing trials only"
  set_memory_limit -mock -keep_mocked 4096
} else {
  set_memory_limit 4096
}

# Read the constraints and build
read_sdc $sdc
synthesize -stages $out_dir/stages

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
foreach clock {clk host_clk} {
  if {[llength [get_clocks -quiet $clock]] > 0} {
    report_checks -path_count 5 -to [get_clocks $clock] > $out_dir/paths_$clock.txt
  }
}

# List failing paths that start or end at a port, with ideal clocks
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set input_names [dict create]
foreach port $inputs {
  dict set input_names [get_full_name $port] 1
}
if {[llength $inputs] > 0} {
  report_checks -from $inputs -slack_max 0 -path_count 1000000 -format end > $out_dir/ports_from.txt
} else {
  close [open $out_dir/ports_from.txt w]
}
if {[llength $outputs] > 0} {
  report_checks -to $outputs -slack_max 0 -path_count 1000000 -format end > $out_dir/ports_to.txt
} else {
  close [open $out_dir/ports_to.txt w]
}

# Name every input that reaches an output without a register between them
set channel [open $out_dir/ports_through.txt w]
puts $channel "# output <- inputs in its fan-in with no register between"
foreach port $outputs {
  set starts {}
  foreach start [get_fanin -to $port -startpoints_only] {
    set name [get_full_name $start]
    if {[dict exists $input_names $name]} {
      lappend starts $name
    }
  }
  if {[llength $starts] > 0} {
    puts $channel "[get_full_name $port] <- [join [lsort -unique $starts] { }]"
  }
}
close $channel
puts "synth: done, reports in $out_dir"
