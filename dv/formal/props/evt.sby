[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL_WORDS=64 -D FORMAL_FREE_DATA -f rtl/sur.f dv/formal/props/macros.sv dv/formal/props/evt.sv --top evt_proof
prep -top evt_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/macros.sv dv/formal/props/macros.sv
dv/formal/props/evt.sv dv/formal/props/evt.sv
