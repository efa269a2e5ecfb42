# Timing constraints of a single unit

# Times are in picoseconds, the unit of the ASAP7 libraries
set clk_period 2222
set host_period 2222

# Take the port budget of the top level (see dsg_top.sdc)
set io_max_share 0.4
set io_min 20

# Match ports of the host domain by name, every other port is in the channel domain
set host_pattern {^(host_.*|psel|penable|pwrite|paddr|pwdata|pstrb|pprot|pready|prdata|pslverr|irq|m_axis_.*|s_axis_.*|stat_valid|stat)(\[.*\])?$}

# Match inputs that enter through a synchronizer or only assert resets
set async_pattern {^(rst_n|host_rst_n|chan_xing_rst_n|host_xing_rst_n|read_gate|write_gate)$}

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

# Apply input and output delays
if {[llength $clk_inputs] > 0} {
  set_input_delay -max [expr {$io_max_share * $clk_period}] -clock clk [get_ports $clk_inputs]
  set_input_delay -min $io_min -clock clk [get_ports $clk_inputs]
}
if {[llength $clk_outputs] > 0} {
  set_output_delay -max [expr {$io_max_share * $clk_period}] -clock clk [get_ports $clk_outputs]
  set_output_delay -min $io_min -clock clk [get_ports $clk_outputs]
}
if {[llength $host_inputs] > 0} {
  set_input_delay -max [expr {$io_max_share * $host_period}] -clock host_clk [get_ports $host_inputs]
  set_input_delay -min $io_min -clock host_clk [get_ports $host_inputs]
}
if {[llength $host_outputs] > 0} {
  set_output_delay -max [expr {$io_max_share * $host_period}] -clock host_clk [get_ports $host_outputs]
  set_output_delay -min $io_min -clock host_clk [get_ports $host_outputs]
}

# Cut resets and gates for the reason given in dsg_top.sdc
if {[llength $async_inputs] > 0} {
  set_false_path -from [get_ports $async_inputs]
}
