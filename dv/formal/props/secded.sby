[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -f rtl/sur.f dv/formal/props/secded.sv --top secded_proof
prep -top secded_proof

[files]
rtl rtl
dv/formal/props/secded.sv dv/formal/props/secded.sv
