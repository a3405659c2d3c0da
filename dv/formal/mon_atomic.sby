[options]
mode prove
depth 4
timeout 270

[engines]
smtbmc yices

[script]
read_slang -I . --top pk_mon_formal -G PROVE_REGION=0 pk_mon_formal.sv pk_mon.v pk_mon_bank.v pk_mon_region.v pk_mon_project.v pk_mon_recip.v pk_mon_prop.v
prep -top pk_mon_formal
async2sync

[files]
rtl/include/pk_unit.vh
rtl/include/pk_defs.vh
rtl/include/pk_regmap.vh
dv/formal/pk_mon_formal.sv
rtl/pk_mon.v
rtl/pk_mon_bank.v
rtl/pk_mon_region.v
rtl/pk_mon_project.v
rtl/pk_mon_recip.v
rtl/pk_mon_prop.v
