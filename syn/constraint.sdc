# Timing constraints for wtn_top and for each of its units alone, 320 MHz
# core clock (ASAP7 units are ps)

set clock_period 3125
set io_max [expr {0.2 * $clock_period}]
set io_min 50

create_clock -name core_clock -period $clock_period [get_ports clk]

# Port delays. For a unit synthesized alone they stand in for its
# neighbours, which get a fifth of the period on each side of the boundary.
# The reset is synchronous, so rst_n is timed like any data input. Only the
# timing of make synth, before placement, leaves it out, because its buffer
# tree is built in placement.
set clock_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]
