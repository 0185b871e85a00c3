# Setup timing, worst paths and macro count of the synthesized netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The reset net has no buffer tree before placement, so its fanout of
# thousands of flops would swamp the report. It is timed after placement.
set_false_path -from [get_ports rst_n]

set report $::env(STA_REPORT)
report_checks -path_delay max -group_path_count 10 -format summary > $report
report_checks -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 10 -format summary >> $report
report_checks -path_delay max -group_path_count 3 -format full -digits 1 >> $report

# Worst paths into flops, one per endpoint, with the macros left out, so the
# paths between units and through the glue of wtn_top show past the RAM write
# data, whose many endpoints fill the plain report
set flops [list]
foreach cell [all_registers -cells] {
  if {![string match fakeram* [get_property [get_lib_cells -of_objects $cell] name]]} {
    lappend flops $cell
  }
}
report_checks -path_delay max -to [get_pins -of_objects $flops -filter "direction == input"] \
  -group_path_count 200 -endpoint_path_count 1 -format summary >> $report
report_wns -digits 1 >> $report
report_tns -digits 1 >> $report
report_worst_slack -max -digits 1 >> $report

set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
set file [open $report a]
puts $file "macros [llength $macros]"
close $file
