# sur_rec_ram at 25 words of 70 bits in two banks, the banks a shared black box
#
# scrub_decode_addr is left out of the compared registers. It is read only
# while scrub_decode_valid is set, which reset clears and which rises only the
# cycle after a scrub read has loaded the address, so its reset value is
# overwritten before anything reads it.

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_rec_ram -G DEPTH=25 -G DATA_W=70 -G ROW_LIMIT=16 --blackboxed-module sur_ram_sp -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v @ROOT@/rtl/sur_rec_ram.v
hierarchy -top sur_rec_ram
proc
flatten
memory
expose -evert sur_rec_ram/t:sur_ram_sp*
expose -dff sur_rec_ram/w:* sur_rec_ram/w:scrub_decode_addr %d
rename sur_rec_ram gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_rec_ram -G DEPTH=25 -G DATA_W=70 -G ROW_LIMIT=16 --blackboxed-module sur_ram_sp -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v @GATE@/sur_rec_ram.v
hierarchy -top sur_rec_ram
proc
flatten
memory
expose -evert sur_rec_ram/t:sur_ram_sp*
expose -dff sur_rec_ram/w:* sur_rec_ram/w:scrub_decode_addr %d
rename sur_rec_ram gate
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
