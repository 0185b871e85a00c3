`verilator_config

// Line and branch points in the design only; the checkers and testbench keep
// their cover properties and covergroups
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
