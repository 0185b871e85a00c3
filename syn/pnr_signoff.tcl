# Sign-off figures of the routed block, read by scripts/pnr_report.py

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Area and cell counts
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set macro_area 0.0
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {$type eq "CORE_SPACER" || $type eq "CORE_WELLTAP"} {
    continue
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "macro_area_um2 %.1f" $macro_area]
puts $report [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
puts $report "cells $cells"
puts $report "macros $macros"

# Signal nets with two or more pins and no wire are unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"
close $report

# Worst slack of each corner, one table per check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set file [open $::env(REPORTS_DIR)/6_signoff.rpt a]
    puts $file "slack $check $corner"
    close $file
    report_checks -scenes $corner -path_delay $delay -format slack_only \
      >> $::env(REPORTS_DIR)/6_signoff.rpt
  }
}
