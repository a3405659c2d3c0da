# Routed timing of each corner and the nets left without wire, read from the final database.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc path_line {corner check path_end} {
  if {$path_end eq ""} {
    puts "CORNER $corner $check none"
    return
  }
  set slack [format %.1f [get_property $path_end slack]]
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  puts "CORNER $corner $check $slack $from $to"
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  path_line $corner setup [lindex [find_timing_paths -path_delay max -corner $corner] 0]
  path_line $corner hold [lindex [find_timing_paths -path_delay min -corner $corner] 0]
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
