# SIGN-OFF FIGURES
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]

# CELLS AND AREA
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
}
set units [$block getDbUnitsPerMicron]
set cell_area [expr { $cell_area / ($units * $units) }]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($units * $units) }]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $cell_area]
puts $report [format "core_area %.1f" $core_area]

# ROUTING
# Nets with fewer than two pins carry no wire and are left out of the count.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "routed_nets $routed_nets"

# TIMING BY CORNER
# Every failing endpoint is listed once, with its worst path, so their sum is the TNS.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst none
    foreach path [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack] {
      set slack [get_property $path slack]
      if { $worst eq "none" || $slack < $worst } {
        set worst $slack
      }
    }
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -corner $corner -path_delay $delay -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
        incr failing
      }
    }
    puts $report "$corner $check worst $worst total $total failing $failing"
  }
}

close $report
