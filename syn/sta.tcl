# Setup timing and cell count of the synthesized netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design wtn_top
read_sdc $::env(STA_SDC)

# The reset net has no buffers before placement, so only data paths are
# timed here.
set_false_path -from [get_ports rst_n]

set report $::env(STA_REPORT)
report_checks -path_delay max -format full_clock_expanded -digits 1 > $report
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
set cells [get_cells *]
set macros 0
foreach cell $cells {
  if {[string match "fakeram*" [get_property [get_lib_cells -of_objects $cell] name]]} {
    incr macros
  }
}
set file [open $report a]
puts $file "cells [llength $cells]"
puts $file "macros $macros"
close $file
