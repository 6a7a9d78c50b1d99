source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/mpim_signoff.txt w]

# worst slack per corner in ps
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack -corner $corner -$min_max]
    puts $report [format "%s %s %.1f" $corner $check $slack]
  }
}

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# cells and area without fillers, decaps and tap cells
set physical [find_physical_only_masters]
set cells 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report [format "area %.1f" $area]

close $report

# clock insertion delay per corner, the figure behind the SDC's partner latency
set latency_file $::env(REPORTS_DIR)/mpim_clock_latency.txt
file delete $latency_file
foreach corner $::env(CORNERS) {
  sta::redirect_file_append_begin $latency_file
  puts "corner $corner"
  report_clock_latency -scenes $corner
  sta::redirect_file_end
}
