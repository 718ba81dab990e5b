[options]
mode bmc
depth 14

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL_WORDS=2 -f rtl/sur.f dv/formal/props/macros.sv dv/formal/props/tbl.sv --top tbl_proof
prep -top tbl_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/macros.sv dv/formal/props/macros.sv
dv/formal/props/tbl.sv dv/formal/props/tbl.sv
