suppress_msg 1212

set top $::env(MPIM_TOP)
set out_dir $::env(MPIM_OUT)

# standard cells first, so that the constraints are read in their units
foreach lib $::env(MPIM_LIBS) {
  read_liberty $lib
}

# units from earlier runs come in as the timing models written below, which
# keeps the top level small enough to time in one run
foreach netlist $::env(MPIM_UNIT_NETLISTS) {
  read_liberty [file dirname $netlist]/model.lib
}
read_verilog $out_dir/netlist.v
link_design $top
read_sdc $::env(MPIM_SDC)

# the reset tree is only built during placement, so before placement the
# reset is left untimed and only data pins are checked
set_false_path -from [get_ports rst_ni]

# cell outputs along the path, not counting the launching register, with and
# without buffers and inverters
proc logic_depth {path_end} {
  set cells 0
  set logic 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_driver] || [$pin is_top_level_port]} {
      continue
    }
    incr cells
    set lib_cell [[$pin instance] liberty_cell]
    if {![$lib_cell is_buffer] && ![$lib_cell is_inverter]} {
      incr logic
    }
  }
  if {![[get_property $path_end startpoint] is_top_level_port]} {
    incr cells -1
    incr logic -1
  }
  return [list $logic $cells]
}

proc path_summary {path_ends} {
  set lines {}
  foreach path_end $path_ends {
    lassign [logic_depth $path_end] logic cells
    lappend lines [format "%9.1f %5d %5d  %s -> %s" \
      [get_property $path_end slack] $logic $cells \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  return $lines
}

set summary [open $out_dir/timing.txt w]
puts $summary "design $top, clock period [format %.0f [get_property [get_clocks clk] period]] ps"
puts $summary "setup wns [format %.1f [expr {[sta::worst_slack_cmd max] * 1e12}]] ps, tns [format %.1f [expr {[sta::total_negative_slack_cmd max] * 1e12}]] ps"
puts $summary ""
puts $summary "worst setup paths per group (slack ps, logic levels, cells with buffers, start -> end)"
foreach group {reg2reg in2reg reg2out in2out clk} {
  set path_ends [find_timing_paths -path_delay max -group_path_count 3 -path_group $group]
  if {[llength $path_ends] == 0} {
    continue
  }
  puts $summary "$group"
  foreach line [path_summary $path_ends] {
    puts $summary $line
  }
}
puts $summary ""
puts $summary "worst 20 endpoints"
set path_ends [find_timing_paths -path_delay max -group_path_count 20 -sort_by_slack]
foreach line [path_summary [lrange $path_ends 0 19]] {
  puts $summary $line
}
close $summary

report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1 > $out_dir/setup_paths.txt
report_checks -path_delay min -group_path_count 3 -digits 1 > $out_dir/hold_paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators -max_count 20 > $out_dir/design_rules.txt
write_timing_model -library_name $top -cell_name $top $out_dir/model.lib
