`verilator_config

// Line and branch points are kept for the RTL only. The cover properties and covergroups of the
// checkers still count, because coverage_off leaves user coverage alone.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*verilated_std.sv"
