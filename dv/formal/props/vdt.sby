[options]
mode bmc
depth 27

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL_WORDS=32 -f rtl/sur.f dv/formal/props/macros.sv dv/formal/props/vdt.sv --top vdt_proof
prep -top vdt_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/macros.sv dv/formal/props/macros.sv
dv/formal/props/vdt.sv dv/formal/props/vdt.sv
