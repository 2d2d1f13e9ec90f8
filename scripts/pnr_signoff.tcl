# Sign-off figures of a finished layout, run by make pnr through the flow's run target

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/7_signoff.rpt
set report [open $report_file w]
puts $report "signoff $::env(DESIGN_NAME)"

# Routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "routing nets $signal_nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted net $name"
}

# Cells and area, without fill, tap and decap cells
set microns [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE" && ![regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
set flops [llength [all_registers -cells]]
puts $report [format "cells %d flops %d macros %d cell_area %.1f macro_area %.1f core_area %.1f" \
  $cells $flops $macros $cell_area $macro_area $core_area]

# Timing at each corner. Recovery and removal are the checks on the asynchronous set and reset pins,
# reported apart so that the reset tree is seen to be timed.
proc worst_slack {corner delay args} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1 {*}$args]
  if {[llength $ends] == 0} {
    return none
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

proc violations {corner delay args} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 -group_path_count 100000 \
    -endpoint_path_count 1 {*}$args]
  return [llength $ends]
}

set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $report "timing $corner $check worst [worst_slack $corner $delay] violations [violations $corner $delay]"
  }
  if {[llength $async_pins]} {
    foreach {check delay} {recovery max removal min} {
      set slack [worst_slack $corner $delay -to $async_pins]
      puts $report "timing $corner $check worst $slack endpoints [llength $async_pins]"
    }
  } else {
    puts $report "timing $corner recovery none endpoints 0"
    puts $report "timing $corner removal none endpoints 0"
  }
}
puts $report "end of figures"
close $report

# Worst paths of each corner for the reader, after the figures
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -fields {slew cap fanout} -digits 1 >> $report_file
  }
  if {[llength $async_pins]} {
    report_checks -path_delay max -corner $corner -to $async_pins -digits 1 >> $report_file
    report_checks -path_delay min -corner $corner -to $async_pins -digits 1 >> $report_file
  }
}
puts "signoff figures in $report_file"
