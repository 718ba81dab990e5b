# sur_ecc_q with four operation sources, two scrub sources and 32 entries, every register compared

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_ecc_q -G SOURCES=4 -G SCRUBS=2 -G DEPTH=32 -G STALL_LEVEL=4 -G SCRUB_LEVEL=2 @ROOT@/rtl/sur_ecc_q.v
hierarchy -top sur_ecc_q
proc
flatten
memory
expose -dff sur_ecc_q/w:*
rename sur_ecc_q gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_ecc_q -G SOURCES=4 -G SCRUBS=2 -G DEPTH=32 -G STALL_LEVEL=4 -G SCRUB_LEVEL=2 @GATE@/sur_ecc_q.v
hierarchy -top sur_ecc_q
proc
flatten
memory
expose -dff sur_ecc_q/w:*
rename sur_ecc_q gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_slang --top mutant_proof @ROOT@/dv/formal/mutants/mutant_proof.sv
hierarchy -top mutant_proof
flatten
memory
setundef -zero
setundef -undriven -anyseq
setundef -zero -init
