# Reset timing after placement

# Load the port reference rule
source $::env(PNR_CLOCK_TCL)

# Time the release of rst_ni from here on
# Placement has buffered the reset net by now, so its recovery and removal
# checks are meaningful. The core's reset synchronizer releases rst_ni from
# its own register behind the same balanced clock tree, so the input gets
# the budget of the other block inputs, timed from the same register clock,
# and never changes before that edge.
set clock_period [get_property [get_clocks clk_i] period]
set reset_port [get_ports rst_ni]
set reset_reference [clock_reference_pin]
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from $reset_port
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_i -reference_pin $reset_reference $reset_port
set_input_delay -min 0 -clock clk_i -reference_pin $reset_reference $reset_port
puts "reset timing: rst_ni recovery timed from [expr {0.30 * $clock_period}] ps, removal from 0 ps"
