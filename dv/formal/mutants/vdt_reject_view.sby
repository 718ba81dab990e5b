# sur_vdt with reject data compared only while its valid is high
#
# rej_out is left out of the compared registers. Every load that raises
# rej_valid also writes rej_out, so its reset value never reaches a beat.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top vdt_reject_view -v @ROOT@/rtl/sur_ram_1r1w.v -v @ROOT@/dv/models/fakeregfile_128x64.v -v @ROOT@/dv/models/fakeregfile_32x46.v -v @ROOT@/dv/models/fakeregfile_64x64.v @ROOT@/rtl/sur_fifo.v @ROOT@/rtl/sur_vdt_cancel.v @ROOT@/rtl/sur_vdt.v @ROOT@/dv/formal/mutants/vdt_reject_view.v
hierarchy -top vdt_reject_view
proc
flatten
memory
expose -dff vdt_reject_view/w:* vdt_reject_view/w:u_vdt.rej_out %d
rename vdt_reject_view gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top vdt_reject_view -v @ROOT@/rtl/sur_ram_1r1w.v -v @ROOT@/dv/models/fakeregfile_128x64.v -v @ROOT@/dv/models/fakeregfile_32x46.v -v @ROOT@/dv/models/fakeregfile_64x64.v @ROOT@/rtl/sur_fifo.v @ROOT@/rtl/sur_vdt_cancel.v @GATE@/sur_vdt.v @ROOT@/dv/formal/mutants/vdt_reject_view.v
hierarchy -top vdt_reject_view
proc
flatten
memory
expose -dff vdt_reject_view/w:* vdt_reject_view/w:u_vdt.rej_out %d
rename vdt_reject_view gate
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
