[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -f rtl/sur.f dv/formal/props/ecc_q.sv --top ecc_q_proof
prep -top ecc_q_proof
async2sync
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl rtl
dv/formal/props/ecc_q.sv dv/formal/props/ecc_q.sv
