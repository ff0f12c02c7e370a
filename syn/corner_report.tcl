# slack at each corner, cell counts, area and wiring of the final layout,
# written to 6_corners.rpt beside the flow's 6_finish.rpt

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# slack by corner
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $side \
      [worst_slack -$side -corner $corner] \
      [total_negative_slack -$side -corner $corner]]
  }
}

# cells, leaving out fillers, decaps and taps as the netlist does
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "utilization %.4f" [expr {$cell_area / $core_area}]]

# wiring
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "antenna_violations [check_antennas -report_file $::env(REPORTS_DIR)/6_antennas.rpt]"

close $report
