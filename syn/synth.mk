# SYNTHESIS AND PLACE AND ROUTE ON ASAP7

BUILD ?= build
SYN_TOP ?= pk_dfe_top
SYN_UNITS ?= pk_ffe pk_dfe pk_lc pk_mon pk_seq pk_regs
SYN_CORES ?= 2

# Register pairs reported in full, and the setup slack (ps) below which a pair is listed
SYN_PATHS ?= 20
SYN_MARGIN ?= 150

SYN_CONFIG := $(abspath syn/config.mk)
SYN_ROOT = $(abspath $(BUILD))/syn

.PHONY: synth synth-units pnr

synth: export SYN_STA_TCL_TEXT = $(value SYN_STA_TCL)
synth: export SYN_SUMMARY_AWK_TEXT = $(value SYN_SUMMARY_AWK)
synth-unit-%: export SYN_STA_TCL_TEXT = $(value SYN_STA_TCL)
synth-unit-%: export SYN_SUMMARY_AWK_TEXT = $(value SYN_SUMMARY_AWK)

synth:
	$(call syn_synth,$(SYN_TOP))

synth-units: $(addprefix synth-unit-,$(SYN_UNITS))

synth-unit-%:
	$(call syn_synth,$*)

pnr:
	$(call syn_pnr,$(SYN_TOP))

# FLOW CALLS
# syn_orfs: top, then flow targets and variables
syn_orfs = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) SYN_TOP=$(1) SYN_SRC=$(SYN_ROOT)/$(1)/src \
  WORK_HOME=$(SYN_ROOT)/$(1) NUM_CORES=$(SYN_CORES) $(2)

# Every run reads its own copy of rtl/, because the RTL is edited while the
# flow runs. The copy keeps the time stamps and an unchanged snapshot is not
# synthesized again.
define syn_snapshot
test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }; \
rm -rf $(SYN_ROOT)/$(1)/src; \
mkdir -p $(SYN_ROOT)/$(1)/src; \
cp -rp rtl $(SYN_ROOT)/$(1)/src/rtl; \
{ \
  echo "head $$(git rev-parse HEAD 2>/dev/null || echo none)"; \
  git diff --name-only HEAD -- rtl 2>/dev/null | sed 's/^/modified /'; \
  git ls-files --others --exclude-standard -- rtl 2>/dev/null | sed 's/^/untracked /'; \
  (cd $(SYN_ROOT)/$(1)/src && find rtl -type f | sort | xargs sha256sum); \
} > $(SYN_ROOT)/$(1)/src/manifest.txt
endef

define syn_synth
@set -euo pipefail; \
export TMPDIR=/tmp; \
dir=$(SYN_ROOT)/$(1); \
rpt=$$dir/reports/asap7/$(1)/base; \
$(call syn_snapshot,$(1)); \
printf '%s\n' "$$SYN_STA_TCL_TEXT" > $$dir/syn_sta.tcl; \
echo "synth $(1): snapshot of rtl/ in $$dir/src"; \
t0=$$(date +%s); \
$(call syn_orfs,$(1),synth) > $$dir/synth.log 2>&1 \
  || { tail -40 $$dir/synth.log; echo "synth $(1): synthesis failed, see $$dir/synth.log"; exit 1; }; \
t1=$$(date +%s); \
rm -f $$rpt/syn_summary.txt $$rpt/syn_timing.rpt $$dir/syn_summary.txt $$dir/syn_timing.rpt; \
$(call syn_orfs,$(1),run RUN_SCRIPT=$$dir/syn_sta.tcl RUN_LOG_NAME_STEM=1_9_syn_sta \
  SYN_PATHS=$(SYN_PATHS) SYN_MARGIN=$(SYN_MARGIN)) > $$dir/sta.log 2>&1 \
  || { grep -v STA-1111 $$dir/sta.log | tail -40; echo "synth $(1): timing failed, see $$dir/sta.log"; exit 1; }; \
t2=$$(date +%s); \
problems=$$(sed -n 's/^Found and reported \([0-9][0-9]*\) problems\.$$/\1/p' $$rpt/synth_check.txt 2>/dev/null | tail -1); \
for f in syn_summary.txt syn_timing.rpt; do \
  test -s $$rpt/$$f || { echo "synth $(1): $$rpt/$$f is missing"; exit 1; }; \
  cp $$rpt/$$f $$dir/$$f; \
done; \
awk -v top=$(1) -v tsyn=$$((t1 - t0)) -v tsta=$$((t2 - t1)) -v problems="$$problems" \
  -v report=$$dir/syn_timing.rpt "$$SYN_SUMMARY_AWK_TEXT" $$dir/syn_summary.txt \
  | tee $$dir/syn_result.txt
endef

define syn_pnr
@set -euo pipefail; \
export TMPDIR=/tmp; \
dir=$(SYN_ROOT)/$(1); \
$(call syn_snapshot,$(1)); \
echo "pnr $(1): snapshot of rtl/ in $$dir/src"; \
$(call syn_orfs,$(1),) > $$dir/pnr.log 2>&1 \
  || { tail -40 $$dir/pnr.log; echo "pnr $(1): flow failed, see $$dir/pnr.log"; exit 1; }; \
echo "pnr $(1): final reports in $$dir/reports/asap7/$(1)/base"
endef

# SUMMARY CHECK
# Every key must be present and numeric, and nothing else may appear.
define SYN_SUMMARY_AWK
NF != 2 { unparsed = unparsed " " NR; next }
{ value[$1] = $2 }
END {
  number = "^-?[0-9]+(\\.[0-9]+)?$"
  count = split("cells flops latches reset_nets loops " \
    "setup_WC hold_WC failing_WC tns_WC hold_failing_WC " \
    "setup_BC hold_BC failing_BC tns_BC hold_failing_BC", keys, " ")
  for (i = 1; i <= count; i++) {
    if (!(keys[i] in value) || value[keys[i]] !~ number) missing = missing " " keys[i]
  }
  if (!("from_WC" in value) || !("to_WC" in value)) missing = missing " worst_path"
  if (problems !~ /^[0-9]+$/) missing = missing " synth_check"

  printf "synth %s: %s cells, %s flops, %s latches, synthesis %d s, timing %d s\n", \
    top, value["cells"], value["flops"], value["latches"], tsyn, tsta
  split("WC BC", corners, " ")
  for (i = 1; i <= 2; i++) {
    c = corners[i]
    printf "  %s setup slack %s ps (%s endpoints failing, TNS %s ps), hold slack %s ps (%s failing)\n", \
      c, value["setup_" c], value["failing_" c], value["tns_" c], value["hold_" c], value["hold_failing_" c]
  }
  printf "  worst WC setup path %s -> %s\n", value["from_WC"], value["to_WC"]
  printf "  report %s\n", report

  status = 0
  if (unparsed != "") { print "  FAIL unparsed summary lines:" unparsed; status = 1 }
  if (missing != "") { print "  FAIL missing report sections:" missing; status = 1 }
  if (value["setup_WC"] < 0 || value["setup_BC"] < 0) { print "  FAIL negative setup slack"; status = 1 }
  if (value["latches"] > 0) { print "  FAIL latches in the netlist"; status = 1 }
  if (value["loops"] > 0) { print "  FAIL combinational loops"; status = 1 }
  if (problems > 0) { print "  FAIL Yosys check found " problems " problems"; status = 1 }
  if (status == 0) print "  PASS"
  exit status
}
endef

# POST-SYNTHESIS TIMING
# Runs inside the flow with its corners loaded and writes syn_timing.rpt and
# syn_summary.txt next to the synthesis reports.
define SYN_STA_TCL
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file [file join $::env(REPORTS_DIR) syn_timing.rpt]
set summary_file [file join $::env(REPORTS_DIR) syn_summary.txt]
set path_limit $::env(SYN_PATHS)
set margin $::env(SYN_MARGIN)
set corners $::env(CORNERS)

# RESET NETS
# The reset nets have no buffer tree before placement, so recovery and removal
# checks are switched off and every path through a reset net is cut. Only data
# pins are timed here.
set sta_recovery_removal_checks_enabled 0
set reset_nets {}
foreach net [get_nets -of_objects [all_registers -async_pins]] {
  dict set reset_nets [get_full_name $net] $net
}
if {[dict size $reset_nets] > 0} {
  set_false_path -through [dict values $reset_nets]
}

# NAMES
proc syn_group {pin} {
  set name [get_full_name $pin]
  set slash [string last / $name]
  if {$slash >= 0} {
    set name [string range $name 0 [expr {$slash - 1}]]
  }
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

proc syn_cell_type {ref} {
  regsub {_ASAP7_75t_[A-Z]+$} $ref {} ref
  regsub {x[0-9p]*f?$} $ref {} ref
  return $ref
}

# Logic levels and the most frequent cell types between the two registers
proc syn_logic {path_end} {
  set types [dict create]
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if {[regexp {^(DFF|DHL|DLL|SDF|ICG)} $ref]} {
      continue
    }
    incr levels
    dict incr types [syn_cell_type $ref]
  }
  set ranked [lsort -integer -decreasing -stride 2 -index 1 $types]
  set text {}
  foreach {type count} [lrange $ranked 0 9] {
    lappend text "$type $count"
  }
  return [list $levels [join $text ", "]]
}

proc syn_worst {delay corner} {
  set worst {}
  foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack] {
    set slack [get_property $path_end slack]
    if {$worst eq {} || $slack < [dict get $worst slack]} {
      set worst [dict create slack $slack \
        from [get_full_name [get_property $path_end startpoint]] \
        to [get_full_name [get_property $path_end endpoint]]]
    }
  }
  return $worst
}

# Path ends live only until the next search, so every caller reads them at once.
proc syn_ends {delay corner slack_max {count 1000000} args} {
  return [find_timing_paths -path_delay $delay -scenes $corner -group_path_count $count \
    -endpoint_path_count 1 -slack_max $slack_max -sort_by_slack {*}$args]
}

proc syn_tns {delay corner} {
  set count 0
  set tns 0.0
  foreach path_end [syn_ends $delay $corner 0] {
    set slack [get_property $path_end slack]
    if {$slack < 0} {
      incr count
      set tns [expr {$tns + $slack}]
    }
  }
  return [list $count $tns]
}

# One row per register pair, worst endpoint first
proc syn_pairs {delay corner slack_max {count 1000000} args} {
  set pairs [dict create]
  foreach path_end [syn_ends $delay $corner $slack_max $count {*}$args] {
    set from [get_property $path_end startpoint]
    set to [get_property $path_end endpoint]
    set key [list [syn_group $from] [syn_group $to]]
    if {[dict exists $pairs $key]} {
      dict with pairs $key {
        incr endpoints
      }
      continue
    }
    if {![get_property $from is_port]} {
      set from [get_cells -of_objects $from]
    }
    lassign [syn_logic $path_end] levels types
    dict set pairs $key [dict create slack [get_property $path_end slack] endpoints 1 \
      levels $levels types $types from $from to $to]
  }
  return $pairs
}

set summary [open $summary_file w]
set report [open $report_file w]

# SIZE
set cell_count [llength [get_cells *]]
set flop_count [llength [all_registers -cells -edge_triggered]]
set latch_count [llength [all_registers -cells -level_sensitive]]
puts $summary "cells $cell_count"
puts $summary "flops $flop_count"
puts $summary "latches $latch_count"
puts $summary "reset_nets [dict size $reset_nets]"
puts $report "Post-synthesis timing of $::env(DESIGN_NAME), data pins only, clock period [get_property [get_clocks clk] period] ps"
puts $report "cells $cell_count, flops $flop_count, latches $latch_count, reset nets cut [dict size $reset_nets]"

# CONSTRAINT CHECKS
close $report
check_setup -verbose >> $report_file
set report [open $report_file a]
set loops 0
foreach error [sta::check_timing_cmd 0 0 0 0 0 1 0] {
  if {![regexp {([0-9]+) combinational loop} [lindex $error 0] -> loops]} {
    set loops 1
  }
}
puts $summary "loops $loops"
puts $report "combinational loops $loops"

# SLACK PER CORNER
foreach corner $corners {
  foreach {delay kind} {max setup min hold} {
    set worst [syn_worst $delay $corner]
    if {$worst eq {}} {
      puts $report "$corner $kind: no constrained path"
      continue
    }
    lassign [syn_tns $delay $corner] failing tns
    puts $summary [format "%s_%s %.1f" $kind $corner [dict get $worst slack]]
    if {$kind eq "setup"} {
      puts $summary "failing_$corner $failing"
      puts $summary [format "tns_%s %.1f" $corner $tns]
      puts $summary "from_$corner [dict get $worst from]"
      puts $summary "to_$corner [dict get $worst to]"
    } else {
      puts $summary "hold_failing_$corner $failing"
    }
    puts $report [format "%s %s: worst slack %.1f ps, %d endpoints failing, TNS %.1f ps" \
      $corner $kind [dict get $worst slack] $failing $tns]
  }
}
close $summary

# SETUP PAIRS
# Register-to-register pairs and port paths are listed apart, so that the
# port budgets of a unit run do not hide its internal paths. The first corner
# lists at least the worst few of each kind, the others only the tight ones.
proc syn_merge {args} {
  set rows {}
  foreach pairs $args {
    dict for {key row} $pairs {
      lappend rows [list [dict get $row slack] $key $row]
    }
  }
  set merged [dict create]
  foreach item [lsort -real -index 0 $rows] {
    lassign $item slack key row
    if {![dict exists $merged $key]} {
      dict set merged $key $row
    }
  }
  return $merged
}

proc syn_setup_pairs {corner kind slack_max count} {
  if {$kind eq "register"} {
    return [syn_pairs max $corner $slack_max $count \
      -from [all_registers -cells] -to [all_registers -data_pins]]
  }
  return [syn_merge \
    [syn_pairs max $corner $slack_max $count -from [all_inputs -no_clocks]] \
    [syn_pairs max $corner $slack_max $count -to [all_outputs]]]
}

proc syn_first {pairs limit} {
  set first [dict create]
  foreach key [lrange [dict keys $pairs] 0 [expr {$limit - 1}]] {
    dict set first $key [dict get $pairs $key]
  }
  return $first
}

set worst_register_pairs [dict create]
foreach corner $corners {
  foreach kind {register port} {
    set pairs [syn_setup_pairs $corner $kind $margin 1000000]
    set title "$kind paths below $margin ps"
    if {$corner eq [lindex $corners 0] && [dict size $pairs] < $path_limit} {
      set pairs [syn_first [syn_setup_pairs $corner $kind 1e9 10000] $path_limit]
      set title "the worst $path_limit $kind paths"
    }
    if {$corner eq [lindex $corners 0] && $kind eq "register"} {
      set worst_register_pairs $pairs
    }
    puts $report ""
    puts $report "$corner setup, $title, one row per register pair"
    puts $report [format "%9s %5s %6s  %s" slack ends levels "start -> end : cells on the worst path"]
    dict for {key row} $pairs {
      puts $report [format "%9.1f %5d %6d  %s -> %s : %s" [dict get $row slack] \
        [dict get $row endpoints] [dict get $row levels] [lindex $key 0] [lindex $key 1] \
        [dict get $row types]]
    }
  }
}

# HOLD PAIRS
foreach corner $corners {
  set pairs [syn_pairs min $corner 0]
  puts $report ""
  puts $report "$corner hold, failing paths, one row per register pair"
  dict for {key row} $pairs {
    puts $report [format "%9.1f %5d  %s -> %s" [dict get $row slack] \
      [dict get $row endpoints] [lindex $key 0] [lindex $key 1]]
  }
}
close $report

# FULL PATHS
set corner [lindex $corners 0]
dict for {key row} [syn_first $worst_register_pairs $path_limit] {
  report_checks -from [dict get $row from] -to [dict get $row to] -path_delay max -scenes $corner \
    -format full -fields {fanout capacitance slew} -digits 1 >> $report_file
}
foreach corner $corners {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -format full \
      -fields {fanout capacitance slew} -digits 1 >> $report_file
  }
}
endef
