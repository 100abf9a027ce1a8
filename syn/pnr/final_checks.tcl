# Unit layout checks

set check_file $::env(REPORTS_DIR)/6_unit_checks.rpt
set check_channel [open $check_file w]

# Record the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    puts $check_channel [format "slack %s %s %.1f" $corner $check $slack]

    # Keep the failing paths of this corner
    set path_file $::env(REPORTS_DIR)/6_unit_${corner}_${check}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 20 \
      -endpoint_path_count 1 -slack_max 0 -format summary > $path_file
  }
}

# Count signal nets that connect two or more pins but carry no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $check_channel "unrouted $unrouted"
close $check_channel
puts "unit checks: written to $check_file"

# Record the port reference and the clock latency of each corner
source $::env(PNR_CLOCK_TCL)
set clock_file $::env(REPORTS_DIR)/6_unit_clock.rpt
set clock_channel [open $clock_file w]
puts $clock_channel "port reference [get_full_name [clock_reference_pin]]"
close $clock_channel
foreach corner $::env(CORNERS) {
  set clock_channel [open $clock_file a]
  puts $clock_channel "corner $corner"
  close $clock_channel
  if {[catch {report_clock_latency -scenes $corner >> $clock_file} message]} {
    puts "unit checks: no clock latency at $corner: $message"
  }
}
puts "unit checks: clock latency written to $clock_file"
