# FMA timing constraints

# Clock at 400 MHz
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets
# The FP pipe drives the operands from its operand registers through the
# sign and NaN-boxing muxes, so inputs get 30% of the period. Results leave
# from the last stage register and still pass the pipe's write-back merge,
# so outputs get 40%.
set input_share  0.30
set output_share 0.40
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Apply maximum and minimum port delays
set_input_delay  -max [expr {$input_share * $clock_period}]  -clock clk_i $data_inputs
set_input_delay  -min 0 -clock clk_i $data_inputs
set_output_delay -max [expr {$output_share * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

# Leave the reset tree to layout
set_false_path -from [get_ports rst_ni]
