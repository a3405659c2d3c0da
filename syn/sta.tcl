# Timing of the synthesized netlist at both corners, before placement.
set netlist $::env(STA_NETLIST)
set top $::env(STA_TOP)
set sdc $::env(STA_SDC)

define_corners WC BC
foreach lib $::env(STA_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STA_FAST_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# The reset is one unbuffered net until placement, so only data pins are timed
# and paths from the reset synchronizer are left to the placed design.
set sta_recovery_removal_checks_enabled 0
set reset_cells [get_cells -quiet {u_rst_sync.*}]
if {[llength $reset_cells] > 0} {
  set_false_path -from $reset_cells
}

proc path_line {label path_end} {
  if {$path_end eq ""} {
    puts "$label none"
    return
  }
  set slack [format %.1f [get_property $path_end slack]]
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  puts "$label $slack $from $to"
}

# SUMMARY
path_line "SLACK all" [lindex [find_timing_paths -path_delay max -corner WC] 0]
path_line "SLACK reg2reg" [lindex [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
path_line "SLACK in2reg" [lindex [find_timing_paths -path_delay max -corner WC \
  -from [all_inputs -no_clocks] -to [all_registers -data_pins]] 0]
path_line "SLACK reg2out" [lindex [find_timing_paths -path_delay max -corner WC \
  -from [all_registers -clock_pins] -to [all_outputs]] 0]
path_line "SLACK in2out" [lindex [find_timing_paths -path_delay max -corner WC \
  -from [all_inputs -no_clocks] -to [all_outputs]] 0]
foreach corner {WC BC} {
  path_line "CORNER $corner setup" [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  path_line "CORNER $corner hold" [lindex [find_timing_paths -path_delay min -corner $corner] 0]
}
report_tns -digits 1

# DETAIL
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1
report_checks -path_delay max -corner WC -group_path_count 100 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1
