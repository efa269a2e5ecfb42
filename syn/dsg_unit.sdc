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

# Set the minimum delays from the register at the far end. An input is driven
# by another unit's register, whose clock-to-output is more than 20 ps. An
# output may reach another unit's register through no logic, so its minimum is
# that register's hold time, negated. The worst hold of a rising-edge ASAP7 RVT
# register in the platform's Liberty files is 19.4 ps at WC and 6.0 ps at BC,
# and the larger serves both corners.
set input_min 20
set output_min -20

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

# Bound the paths between the two clocks
# The clocks are asynchronous, but the bits of a gray pointer must all arrive
# within one period of the reading clock, and the FIFO words and bundle data
# read beside a synchronized pointer or toggle must settle before it has passed
# the two synchronizer flops. Every path from one clock to the other therefore
# gets one period of the capturing clock without clock latency, and no hold
# check, in place of a clock group.
if {[llength $clocks] == 2} {
  set_max_delay $host_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks host_clk]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks host_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks host_clk]
  set_false_path -hold -from [get_clocks host_clk] -to [get_clocks clk]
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

# Find the clocks of the registers behind each port
# An input takes the clock of the registers that it reaches, at their data or
# reset pins, and an output the clock of the registers that its paths start
# from. A unit with one clock has nothing to look up.
set port_clocks [dict create]
if {[llength $clocks] == 1} {
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    dict set port_clocks [get_name $port] $clocks
  }
} else {
  foreach clock $clocks {
    set ends [concat [all_registers -clock $clock -data_pins] [all_registers -clock $clock -async_pins]]
    foreach pin [get_fanin -to $ends -startpoints_only] {
      dict lappend port_clocks [get_full_name $pin] $clock
    }
    foreach pin [get_fanout -from [all_registers -clock $clock -output_pins] -endpoints_only] {
      dict lappend port_clocks [get_full_name $pin] $clock
    }
  }
}

# Sort the ports by clock
# Every reset port of a unit but the reset bridge's is driven by a register of
# the bridge and is timed like any other input. Only the bridge takes the
# block's reset pins, which reach registers of both clocks and assert and
# release asynchronously, so they are cut. A port that reaches no register,
# such as an unread bit of the zone set, is left untimed and counted.
set inputs [dict create clk {} host_clk {}]
set outputs [dict create clk {} host_clk {}]
set async_inputs {}
set untimed {}
foreach {direction ports} [list inputs [all_inputs -no_clocks] outputs [all_outputs]] {
  foreach port $ports {
    set name [get_name $port]
    set found {}
    if {[dict exists $port_clocks $name]} {
      set found [lsort -unique [dict get $port_clocks $name]]
    }
    if {[llength $found] == 1} {
      dict lappend $direction $found $name
    } elseif {[llength $found] == 0} {
      lappend untimed $name
    } elseif {$direction eq "inputs" && $name in {rst_n host_rst_n}} {
      lappend async_inputs $name
    } else {
      error "dsg_unit.sdc: port $name reaches registers of both clocks"
    }
  }
}
if {[llength $untimed] > 0} {
  puts "dsg_unit.sdc: [llength $untimed] port bits reach no register and are left untimed,\
    among them [lrange $untimed 0 3]"
}

# Apply input and output delays from the reference pin
# A clock without a register of its own keeps its port delays at the ideal
# edge, and the sign-off report fails such a run.
proc apply_port_delays {command clock max min ports} {
  if {[llength $ports] == 0} {
    return
  }
  set reference {}
  if {[dict exists $::reference_pins $clock]} {
    set reference [list -reference_pin [dict get $::reference_pins $clock]]
  }
  $command -max $max -clock $clock {*}$reference [get_ports $ports]
  $command -min $min -clock $clock {*}$reference [get_ports $ports]
}
foreach clock $clocks {
  set period [expr {$clock eq "clk" ? $clk_period : $host_period}]
  apply_port_delays set_input_delay $clock [expr {$input_max_share * $period}] $input_min \
    [dict get $inputs $clock]
  apply_port_delays set_output_delay $clock [expr {$output_max_share * $period}] $output_min \
    [dict get $outputs $clock]
}

# Cut the block's reset pins at the reset bridge
if {[llength $async_inputs] > 0} {
  set_false_path -from [get_ports $async_inputs]
}
