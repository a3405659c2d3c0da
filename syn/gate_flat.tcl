# Flattens a synthesized netlist into plain gates and flops from the cell functions of the Liberty files.
yosys -import

foreach lib $::env(GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog $::env(GATE_NETLIST)
hierarchy -check -top $::env(GATE_TOP)
flatten
opt_clean
rename $::env(GATE_TOP) $::env(GATE_TOP)_gate

# A cell without a Liberty function would stay an empty box and pass anything.
select -assert-none t:*ASAP7*
write_verilog -noattr $::env(GATE_OUT)
