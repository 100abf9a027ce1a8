# Port timing of one synthesized unit

# Read the slow corner and the unit's netlist
set unit $::env(PORT_UNIT)
set netlist $::env(PORT_NETLIST)
set lib_dir $::env(PORT_LIB_DIR)
set out_file $::env(PORT_OUT)
foreach lib [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {![string match "*FAKE*" $lib]} {
    read_liberty $lib
  }
}
read_liberty $lib_dir/fakeregfile_64x64.lib
read_verilog $netlist
link_design $unit

# Time every port against an edge at 0 ps
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay 0 -clock clk_i $data_inputs
set_output_delay 0 -clock clk_i [all_outputs]
set_false_path -from [get_ports rst_ni]
set out [open $out_file w]

# Return the worst path end of each endpoint as pairs of name and slack
proc path_ends {count args} {
  set ends {}
  foreach path_end [find_timing_paths {*}$args -group_path_count $count -endpoint_path_count 1 \
                      -sort_by_slack] {
    lappend ends [get_full_name [[$path_end path] pin]] [expr {[$path_end slack] * 1e12}]
  }
  return $ends
}

# Record register to output delays
foreach {name slack} [path_ends 100000 -from [all_registers -clock_pins] -to [all_outputs]] {
  puts $out [format "reg_out %s %.0f" $name [expr {$clock_period - $slack}]]
}

# Record input to register and input to output delays, bus by bus
set buses {}
foreach port $data_inputs {
  regsub {\[.*$} [get_full_name $port] {} bus
  if {[lsearch -exact $buses $bus] < 0} {
    lappend buses $bus
  }
}
foreach bus $buses {
  set ports [get_ports "${bus}*"]
  set ports [lsearch -all -inline -regexp [lmap port $ports {get_full_name $port}] "^${bus}(\\\[.*)?$"]
  foreach {name slack} [path_ends 1 -from [get_ports $ports] -to [all_registers -data_pins]] {
    puts $out [format "in_reg %s %.0f" $bus [expr {$clock_period - $slack}]]
  }
  foreach {name slack} [path_ends 100000 -from [get_ports $ports] -to [all_outputs]] {
    puts $out [format "in_out %s %s %.0f" $bus $name [expr {$clock_period - $slack}]]
  }
}
close $out
puts "port timing: $unit written to $out_file"
