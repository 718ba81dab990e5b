[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL_WORDS=2 -f rtl/sur.f dv/formal/props/macros.sv dv/formal/props/wot_free.sv --top wot_free_proof
prep -top wot_free_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/macros.sv dv/formal/props/macros.sv
dv/formal/props/wot_free.sv dv/formal/props/wot_free.sv
