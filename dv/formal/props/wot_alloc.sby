[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL_WORDS=2 -f rtl/sur.f dv/formal/props/macros.sv dv/formal/props/wot_alloc.sv --top wot_alloc_proof
prep -top wot_alloc_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/macros.sv dv/formal/props/macros.sv
dv/formal/props/wot_alloc.sv dv/formal/props/wot_alloc.sv
