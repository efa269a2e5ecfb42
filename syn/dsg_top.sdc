# Timing constraints of dsg_top

# Times are in picoseconds, the unit of the ASAP7 libraries
set clk_period 2222
set host_period 2222

# Take 40% of the period for the logic outside each port and leave 60% inside.
set io_max_share 0.4

# Set the minimum delays from the registers outside the block. An input is
# driven by a register whose clock-to-output is more than 20 ps. The host's
# registers and the input registers of the front end and write driver are taken
# to be ASAP7 registers, clocked at the edge that the port delays refer to and
# reached through no logic, so an output's minimum is their worst hold time
# negated, 19.4 ps at WC and 6.0 ps at BC in the platform's Liberty files, and
# the larger serves both corners.
set input_min 20
set output_min -20

# Create the two clocks
create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name host_clk -period $host_period [get_ports host_clk]

# Bound the paths between the two clocks
# The clocks are asynchronous, but the bits of a gray pointer must all arrive
# within one period of the reading clock, and the FIFO words and bundle data
# read beside a synchronized pointer or toggle must settle before it has passed
# the two synchronizer flops. Every path from one clock to the other therefore
# gets one period of the capturing clock without clock latency, and no hold
# check, in place of a clock group.
set_max_delay $host_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks host_clk]
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks host_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks host_clk]
set_false_path -hold -from [get_clocks host_clk] -to [get_clocks clk]

# List ports by domain
set clk_inputs [get_ports {adc_valid adc_sample* read_gate write_gate servo_gate rst_n}]
set clk_outputs [get_ports {fe_phase* fe_gain* fe_pole* wd_valid wd_nrz* wd_precomp*}]
set host_inputs [get_ports {host_rst_n psel penable pwrite paddr* pwdata* pstrb* pprot* m_axis_tready s_axis_tvalid s_axis_tdata* s_axis_tlast}]
set host_outputs [get_ports {pready prdata* pslverr m_axis_tvalid m_axis_tdata* m_axis_tlast s_axis_tready irq srv_valid srv_result*}]

# Apply input and output delays
set_input_delay -max [expr {$io_max_share * $clk_period}] -clock clk $clk_inputs
set_input_delay -min $input_min -clock clk $clk_inputs
set_output_delay -max [expr {$io_max_share * $clk_period}] -clock clk $clk_outputs
set_output_delay -min $output_min -clock clk $clk_outputs
set_input_delay -max [expr {$io_max_share * $host_period}] -clock host_clk $host_inputs
set_input_delay -min $input_min -clock host_clk $host_inputs
set_output_delay -max [expr {$io_max_share * $host_period}] -clock host_clk $host_outputs
set_output_delay -min $output_min -clock host_clk $host_outputs

# Both resets assert asynchronously and are released through reset
# synchronizers, and the three gates enter through two-flop synchronizers.
# Their port delays above only document the budget, so the paths from these
# ports are cut.
set_false_path -from [get_ports {rst_n host_rst_n read_gate write_gate servo_gate}]
