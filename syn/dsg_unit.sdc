# Timing constraints of a single unit

# Times are in picoseconds, the unit of the ASAP7 libraries
set clk_period 2222
set host_period 2222

# Split the period between the two ends of a path between units. An input has
# 60% of the period behind it and an output 30% ahead of it, which leaves 10%
# for the route between the units. A path from an input port straight to an
# output port therefore fails.
set input_max_share 0.4
set output_max_share 0.7
set io_min 20

# Match ports of the host domain by name, every other port is in the channel domain
set host_pattern {^(host_.*|psel|penable|pwrite|paddr|pwdata|pstrb|pprot|pready|prdata|pslverr|irq|m_axis_.*|s_axis_.*|stat_valid|stat)(\[.*\])?$}

# Match inputs that only assert resets
# The gate ports of a unit are driven by the output register of the gate
# synchronizer, so they are timed like any other channel input.
set async_pattern {^(rst_n|host_rst_n|chan_xing_rst_n|host_xing_rst_n)$}

# Create the clocks that the unit has
set clocks {}
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend clocks clk
}
if {[llength [get_ports -quiet host_clk]] > 0} {
  create_clock -name host_clk -period $host_period [get_ports host_clk]
  lappend clocks host_clk
}

# Keep the two clocks asynchronous, as at the top level
if {[llength $clocks] == 2} {
  set_clock_groups -asynchronous -group {clk} -group {host_clk}
}

# Pick the reference pin of each clock's port delays
# The delays are measured from the clock at a register of the unit, not from
# the ideal edge, because at the top level the registers on the far side of a
# port sit at leaves of the same clock tree. The pin is the clock pin of the
# register whose full name sorts first. It sees the ideal edge until the clock
# tree is built and the propagated clock of each corner after it.
set reference_pins [dict create]
foreach clock $clocks {
  set named {}
  foreach pin [all_registers -clock $clock -clock_pins] {
    lappend named [list [get_full_name $pin] $pin]
  }
  if {[llength $named] > 0} {
    dict set reference_pins $clock [lindex [lsort -index 0 $named] 0 1]
  }
}

# Sort ports by domain
set clk_inputs {}
set host_inputs {}
set async_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {[regexp $async_pattern $name]} {
    lappend async_inputs $name
  }
  if {[lsearch -exact $clocks host_clk] >= 0 && [regexp $host_pattern $name]} {
    lappend host_inputs $name
  } else {
    lappend clk_inputs $name
  }
}
set clk_outputs {}
set host_outputs {}
foreach port [all_outputs] {
  set name [get_name $port]
  if {[lsearch -exact $clocks host_clk] >= 0 && [regexp $host_pattern $name]} {
    lappend host_outputs $name
  } else {
    lappend clk_outputs $name
  }
}

# Apply input and output delays from the reference pin
# A clock without a register of its own keeps its port delays at the ideal
# edge, and the sign-off report fails such a run.
proc apply_port_delays {command clock period share ports} {
  if {[llength $ports] == 0} {
    return
  }
  set reference {}
  if {[dict exists $::reference_pins $clock]} {
    set reference [list -reference_pin [dict get $::reference_pins $clock]]
  }
  $command -max [expr {$share * $period}] -clock $clock {*}$reference [get_ports $ports]
  $command -min $::io_min -clock $clock {*}$reference [get_ports $ports]
}
apply_port_delays set_input_delay clk $clk_period $input_max_share $clk_inputs
apply_port_delays set_output_delay clk $clk_period $output_max_share $clk_outputs
apply_port_delays set_input_delay host_clk $host_period $input_max_share $host_inputs
apply_port_delays set_output_delay host_clk $host_period $output_max_share $host_outputs

# Cut the resets for the reason given in dsg_top.sdc
if {[llength $async_inputs] > 0} {
  set_false_path -from [get_ports $async_inputs]
}
