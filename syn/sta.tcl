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

source [file join [file dirname [file normalize [info script]]] slack.tcl]

# SUMMARY
set clock_pins [all_registers -clock_pins]
set data_pins [all_registers -data_pins]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach {kind from to} [list reg2reg $clock_pins $data_pins in2reg $inputs $data_pins \
  reg2out $clock_pins $outputs in2out $inputs $outputs] {
  slack_line "SLACK $kind" [lindex [find_timing_paths -path_delay max -corner WC -sort_by_slack \
    -from $from -to $to] 0]
}
foreach corner {WC BC} {
  group_slacks $corner
}
report_tns -digits 1

# DETAIL
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1
report_checks -path_delay max -corner WC -group_path_count 100 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1
