# sur_arith at 64 symbols, its record RAMs shared black boxes
#
# notional_over_at9 is left out of the compared registers. It is loaded in
# every cycle from registers that are compared, and it reaches an output only
# through reason_p9 while checked_at[9], which the reset clears, is set.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_arith -G SYMBOLS=64 --blackboxed-module sur_rec_ram -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_lap_join.v -v @ROOT@/rtl/sur_mul.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v -v @ROOT@/rtl/sur_rec_ram.v @ROOT@/rtl/sur_arith.v
hierarchy -top sur_arith
proc
flatten
memory
expose -evert sur_arith/t:sur_rec_ram*
expose -dff sur_arith/w:* sur_arith/w:notional_over_at9 %d
rename sur_arith gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_arith -G SYMBOLS=64 --blackboxed-module sur_rec_ram -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_lap_join.v -v @ROOT@/rtl/sur_mul.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v -v @ROOT@/rtl/sur_rec_ram.v @GATE@/sur_arith.v
hierarchy -top sur_arith
proc
flatten
memory
expose -evert sur_arith/t:sur_rec_ram*
expose -dff sur_arith/w:* sur_arith/w:notional_over_at9 %d
rename sur_arith gate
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
