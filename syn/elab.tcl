# Structural checks on the whole design: latches, loops, undriven and multiply driven nets.
yosys -import

set ec $::env(EC)
set tr $::env(TR)
set bq $::env(BQ)

set flist rtl/pk_dfe.f
if {[info exists ::env(RTL_F)]} {
  set flist $::env(RTL_F)
}

set files {}
set fh [open $flist r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+*" $line] || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend files $line
}
close $fh

read_slang -I rtl/include --top pk_dfe_top -G EC_ENABLE=$ec -G TR_ENABLE=$tr -G BIQUAD_ENABLE=$bq {*}$files
hierarchy -check -top pk_dfe_top
yosys proc
yosys flatten
opt_clean

# Every latch is unintended in this design.
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

check -assert -initdrv
log "ELAB CLEAN"
