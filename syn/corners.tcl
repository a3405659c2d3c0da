# Routed timing of each corner and the nets left without wire, read from the final database.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
source [file join [file dirname [file normalize [info script]]] slack.tcl]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  group_slacks $corner
}

# UNROUTED NETS
# A signal net with more than one pin and no wire was left open by the router.
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr open_nets
    if {$open_nets <= 20} {
      puts "open net [$net getName]"
    }
  }
}
puts "UNROUTED $open_nets"
