# Keady-VPU unit layout constraints

# Clock at 400 MHz
set clock_period 2500
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Name the unit
# Synthesis and the layout flow both export PNR_UNIT, so the same file
# serves every unit.
if {![info exists ::env(PNR_UNIT)]} {
  error "kdy_unit.sdc: PNR_UNIT is not set"
}
set unit $::env(PNR_UNIT)

# Ports of the whole block
# These unit ports are also ports of kdy_vpu and keep the budgets of the
# whole design: 30% of the period on inputs, 40% on outputs.
set block_port_patterns {
  dsp_valid_i dsp_ready_o dsp_insn_i dsp_rs1_i dsp_rs2_i dsp_priv_i
  dsp_xlate_i dsp_asid_i dsp_sum_i dsp_mxr_i dsp_frm_i kill_i
  rsp_* ptw_* qry_* m_axi_* berr_*
}
set block_input_share  0.30
set block_output_share 0.40

# Ports between units
# Every net between two units gets one split point, given here as the
# share of the period that the sending unit uses from its clock edge. The
# sender's output delay is the rest of the period and the receiver's input
# delay is the share, so the two sides together fill exactly one period. A
# pattern names the net without its _i or _o, so it matches both ends.
#
# Requests (valids, register-file and scoreboard requests) leave early, at
# 35%, because the unit that answers them decodes or arbitrates in the same
# cycle and returns a ready, grant or check result by 65%. That leaves the
# requester 35% to act on the answer. Data nets split at 40%, as the whole-
# design synthesis (make synth) shows most of their logic at the receiving
# end. The idle flags leave at 50% to give the AND in front of idle_o room
# within its own 40% budget.
set crossing_shares {
  *_valid    0.35
  *_rd_req   0.35
  *_rd_eg    0.35
  *_wr_req   0.35
  *_wr_eg    0.35
  *chk_valid 0.35
  *chk_id    0.35
  *chk_eg    0.35
  *chk_write 0.35
  *_ready    0.65
  *_gnt      0.65
  *chk_ok    0.65
  *age_ok    0.65
  *_idle     0.50
}
set crossing_default_share 0.40

# Minimum delays between units
# Both ends of a crossing sit behind the same balanced clock tree, so the
# data at the boundary changes no earlier than the sender's insertion delay
# and clock-to-output. The sender must hold its outputs for 4% of the period
# (100 ps, about the insertion delay at the fast corner) after the edge, and
# the receiver may count on that, so the two minimum budgets cancel exactly
# as the maximum ones add up to the period.
set crossing_hold_share 0.04

# Ports of the arithmetic sub-blocks
# kdy_mul, kdy_div and kdy_fpu_div take their requests straight from pipe
# registers and their results pass a write select, so they keep 10% in
# front and 20% behind. The FMA lane is driven through the sign and
# NaN-boxing muxes and feeds the write-back merge, so it keeps 30% and 40%.
# Their minimum budgets are those of a crossing between units.
set sub_block_shares {
  kdy_mul     {0.10 0.20}
  kdy_div     {0.10 0.20}
  kdy_fpu_div {0.10 0.20}
  kdy_fpu_fma {0.30 0.40}
}

# Return the sender's share for one port of a crossing
proc crossing_share {port_name} {
  global crossing_shares crossing_default_share
  regsub {\[.*$} $port_name {} stem
  regsub {_[io]$} $stem {} stem
  foreach {pattern share} $crossing_shares {
    if {[string match $pattern $stem]} {
      return $share
    }
  }
  return $crossing_default_share
}

# Tell whether a port is a port of the whole block
proc is_block_port {port_name} {
  global block_port_patterns
  regsub {\[.*$} $port_name {} stem
  foreach pattern $block_port_patterns {
    if {[string match $pattern $stem]} {
      return 1
    }
  }
  return 0
}

# Group the ports by their delay as a share of the period
set input_groups [dict create]
set output_groups [dict create]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk_i" || $name eq "rst_ni"} {
    continue
  }
  if {[dict exists $sub_block_shares $unit]} {
    set share [lindex [dict get $sub_block_shares $unit] 0]
    set hold_share $crossing_hold_share
  } elseif {[is_block_port $name]} {
    set share $block_input_share
    set hold_share 0
  } else {
    set share [crossing_share $name]
    set hold_share $crossing_hold_share
  }
  dict lappend input_groups [list $share $hold_share] $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[dict exists $sub_block_shares $unit]} {
    set share [lindex [dict get $sub_block_shares $unit] 1]
    set hold_share [expr {-$crossing_hold_share}]
  } elseif {[is_block_port $name]} {
    set share $block_output_share
    set hold_share 0
  } else {
    set share [expr {1.0 - [crossing_share $name]}]
    set hold_share [expr {-$crossing_hold_share}]
  }
  dict lappend output_groups [list $share $hold_share] $port
}

# Apply maximum and minimum port delays
dict for {shares ports} $input_groups {
  lassign $shares share hold_share
  set_input_delay -max [expr {$share * $clock_period}] -clock clk_i $ports
  set_input_delay -min [expr {$hold_share * $clock_period}] -clock clk_i $ports
}
dict for {shares ports} $output_groups {
  lassign $shares share hold_share
  set_output_delay -max [expr {$share * $clock_period}] -clock clk_i $ports
  set_output_delay -min [expr {$hold_share * $clock_period}] -clock clk_i $ports
}

# Leave the reset to layout
# rst_ni reaches every flop unbuffered until placement builds its tree, so
# it is not timed before then. The layout flow times its recovery from
# clock tree synthesis on.
set_false_path -from [get_ports rst_ni]

# Report the budgets
puts "kdy_unit.sdc: $unit, [dict size $input_groups] input and [dict size $output_groups] output budgets"
