# Arithmetic unit timing constraints

# Clock at 400 MHz
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets
# A unit takes its request straight from registers of its own pipe, and
# its results pass a write select before the next register.
set input_share  0.10
set output_share 0.20
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Apply maximum and minimum port delays
set_input_delay  -max [expr {$input_share * $clock_period}] -clock clk_i $data_inputs
set_input_delay  -min 0 -clock clk_i $data_inputs
set_output_delay -max [expr {$output_share * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

# Leave the reset tree to layout
set_false_path -from [get_ports rst_ni]
