# CLOCK
# Times are in picoseconds, the time unit of the ASAP7 libraries.
set clock_period 1876
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORT DELAYS
# Logic outside the block may use up to 30 % of the period on each side of a
# port, which leaves 1313 ps inside, room for one 32-bit add of 1.1 ns. The 5 %
# minimum stands for the neighbour's shortest clock-to-output delay and keeps
# hold repair at the ports small.
set port_max [expr {0.30 * $clock_period}]
set port_min [expr {0.05 * $clock_period}]

# The reset is asserted asynchronously but released synchronously to clk_i.
# It takes the budget of the data inputs, which times its release against
# the recovery and removal checks of the flops.
set timed_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_max -clock clk_i $timed_inputs
set_input_delay -min $port_min -clock clk_i $timed_inputs
set_output_delay -max $port_max -clock clk_i [all_outputs]
set_output_delay -min $port_min -clock clk_i [all_outputs]

# The regulators' fields, gates, wait flags and enables leave registers in the
# slice, so the units that take them keep only the neighbour's shortest delay
# there.
set register_inputs [get_ports -quiet {ctrl_i* bw_open_i* bw_wait_i* bw_enabled_i*}]
if {[llength $register_inputs] > 0} {
  set_input_delay -max $port_min -clock clk_i $register_inputs
}
