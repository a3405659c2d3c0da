# CLOCK
# ASAP7 libraries are in picoseconds and femtofarads.
set clk_period 3000
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# PORT BUDGETS
# Every other port meets a flop of the surrounding logic on the same clock.
# We give that logic 30 % of the cycle on each side (clock-to-q and route in,
# route and setup out), which leaves 70 % for a port-to-flop path and 40 % for
# a combinational feedthrough such as the APB read mux.
# The minimum input delay is the clock-to-q of a flop next to the boundary at
# the fast corner with no wire, which is the earliest launch hold must survive.
# The minimum output delay is minus the hold time of the receiving flop at the
# fast corner. Our outputs must stay stable that long after the edge.
set in_max [expr {0.30 * $clk_period}]
set in_min 20
set out_max [expr {0.30 * $clk_period}]
set out_min -20

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max $data_outputs
set_output_delay -clock clk -min $out_min $data_outputs

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# RESET
# rst_n asserts at once and is released through the two-flop synchronizer, so
# no path from the port is timed. In a run of a single unit the port stands for
# the synchronized reset, whose recovery check belongs to the whole block after
# the reset tree is built. A piece without a reset port has nothing to except.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
