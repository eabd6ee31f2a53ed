set report [open $::env(REPORTS_DIR)/6_vae_unit.rpt w]

# CELLS AND AREA
set physical [find_physical_only_masters]
set cells 0
set cell_area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set cell_area [expr {$cell_area / double($dbu * $dbu)}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report "SECTION design"
puts $report "cells $cells"
puts $report [format "area %.2f" $cell_area]
puts $report [format "utilization %.2f" [expr {100.0 * $cell_area / $core_area}]]

# SLACK PER CORNER
puts $report "SECTION timing"
foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.1f" $corner [worst_slack -corner $corner -max]]
  puts $report [format "hold %s %.1f" $corner [worst_slack -corner $corner -min]]
}

# ROUTING
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "SECTION routing"
puts $report "unrouted $unrouted"
puts $report "SECTION end"
close $report
