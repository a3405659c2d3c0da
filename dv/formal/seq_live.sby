[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 64
timeout 270

[engines]
smtbmc yices

[script]
read_slang -I . --top pk_seq_formal pk_seq_formal.sv pk_seq.v pk_seq_mse.v
hierarchy -top pk_seq_formal
cutpoint pk_seq/u_mse
prep -top pk_seq_formal
async2sync

[files]
rtl/include/pk_unit.vh
rtl/include/pk_defs.vh
rtl/include/pk_regmap.vh
dv/formal/pk_seq_formal.sv
rtl/pk_seq.v
rtl/pk_seq_mse.v
