# sur_ram_sp on one 256x64 macro, a shared black box, read data compared in the cycle after a read

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top ram_read_view --blackboxed-module fakeram_256x64 -v @ROOT@/dv/models/fakeram_256x64.v @ROOT@/rtl/sur_ram_sp.v @ROOT@/dv/formal/mutants/ram_read_view.v
hierarchy -top ram_read_view
proc
flatten
memory
expose -evert ram_read_view/t:fakeram*
rename ram_read_view gold
design -stash gold

read_slang -D SYNTHESIS --top ram_read_view --blackboxed-module fakeram_256x64 -v @ROOT@/dv/models/fakeram_256x64.v @GATE@/sur_ram_sp.v @ROOT@/dv/formal/mutants/ram_read_view.v
hierarchy -top ram_read_view
proc
flatten
memory
expose -evert ram_read_view/t:fakeram*
rename ram_read_view gate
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
