proc slack_line {label path_end} {
  if {$path_end eq ""} {
    puts "$label none"
    return
  }
  set slack [format %.1f [get_property $path_end slack]]
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  puts "$label $slack $from $to"
}

# SLACK PER PATH GROUP
# Each group is read on its own worst path. An unsorted query lists the groups
# in order, and the asynchronous group (recovery and removal) comes before the
# clock group. A group name goes in a list, because -path_group splits a name
# with a space and then drops the filter.
proc group_slacks {corner} {
  set clocks {}
  foreach clock [all_clocks] {
    lappend clocks [get_name $clock]
  }
  foreach delay {max min} {
    foreach group [sta::path_group_names] {
      if {$group eq "unconstrained"} {
        continue
      }
      set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
        -group_path_count 1 -path_group [list $group]] 0]
      if {$path_end eq "" && $group ni $clocks && $group ne "asynchronous"} {
        continue
      }
      if {$group eq "asynchronous"} {
        set check [expr {$delay eq "max" ? "recovery" : "removal"}]
      } else {
        set check [expr {$delay eq "max" ? "setup" : "hold"}]
      }
      slack_line "CORNER $corner [string map {" " _} $group] $check" $path_end
    }

    # Worst path over every group, for the cross-check
    slack_line "CORNER $corner all $delay" [lindex [find_timing_paths -path_delay $delay \
      -corner $corner -sort_by_slack] 0]
  }
}
