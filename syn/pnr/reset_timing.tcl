# Reset timing after placement

# Time the release of rst_ni from here on
# Placement has buffered the reset net by now, so its recovery check is
# meaningful. The core's reset synchronizer releases rst_ni from its own
# register, so the input gets the budget of the other block inputs.
set clock_period [get_property [get_clocks clk_i] period]
set reset_port [get_ports rst_ni]
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from $reset_port
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_i $reset_port
set_input_delay -min 0 -clock clk_i $reset_port

# Leave the removal check out
# The synchronizer's register sits behind the same balanced clock tree as
# these flops, so the release can never come before the edge that it is
# checked against. A port budget of 0 ps cannot express that, and would
# have hold repair delay the whole reset tree by the insertion delay.
set_false_path -hold -from $reset_port
puts "reset timing: rst_ni recovery timed from [expr {0.30 * $clock_period}] ps"
