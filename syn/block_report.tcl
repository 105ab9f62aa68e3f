# Figures of the routed block, one labelled line each, for the summary table.
set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/block.rpt w]

# CELLS AND MACROS
set units [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $units / $units}]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report [format "utilization %.3f" [expr {$area / $core_area}]]

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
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
puts $report "unrouted $unrouted"
close $report

# SLACK
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set path [file join $::env(REPORTS_DIR) block_${corner}_${delay}.rpt]
    report_checks -path_delay $delay -scenes $corner -format end -digits 1 > $path
  }
}
