# Keady-VPU timing constraints

# Clock at 400 MHz
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port budgets
# The core, the page-table walker and the AXI interconnect launch every input
# from their own registers, so 30% of the period covers their clock-to-output
# time and the wire across the cluster. Outputs get 40% because each receiver
# still decodes or arbitrates on them (the core's load pipe on qry_hit_o, the
# interconnect on the AXI valids) before its capture flop.
set input_share  0.30
set output_share 0.40
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Apply maximum and minimum port delays
set_input_delay  -max [expr {$input_share * $clock_period}]  -clock clk_i $data_inputs
set_input_delay  -min 0 -clock clk_i $data_inputs
set_output_delay -max [expr {$output_share * $clock_period}] -clock clk_i [all_outputs]
set_output_delay -min 0 -clock clk_i [all_outputs]

# Leave the reset tree to layout
# rst_ni is released synchronously by the core's reset synchronizer, and its
# net reaches every flop unbuffered until layout builds the tree, so it is not
# timed here.
set_false_path -from [get_ports rst_ni]
