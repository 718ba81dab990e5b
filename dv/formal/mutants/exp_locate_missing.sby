# sur_exp at 16 accounts, sets and symbols, every table a shared black box
#
# missing11_q is left out of the compared registers. sur_exp reads it only
# with a LOCATE at P11, and the flag pipeline clears on reset, so the reset
# value is replaced by the one of P10 before any LOCATE can reach P11.
#
# Bitwuzla closes the induction step in about six minutes.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp -G ACCOUNTS=16 -G POS_SETS=16 -G SYMBOLS=16 --blackboxed-module sur_tbl -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/rtl/sur_ram_1r1w.v -v @ROOT@/rtl/sur_fifo.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_mul.v -v @ROOT@/rtl/sur_exp_acc.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_lap_join.v -v @ROOT@/rtl/sur_hash.v @ROOT@/rtl/sur_tbl.v @ROOT@/rtl/sur_exp_pos.v @ROOT@/rtl/sur_exp.v
hierarchy -top sur_exp
proc
flatten
memory
expose -evert sur_exp/t:sur_tbl*
expose -dff sur_exp/w:* sur_exp/w:u_pos.missing11_q %d
rename sur_exp gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp -G ACCOUNTS=16 -G POS_SETS=16 -G SYMBOLS=16 --blackboxed-module sur_tbl -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/rtl/sur_ram_1r1w.v -v @ROOT@/rtl/sur_fifo.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_mul.v -v @ROOT@/rtl/sur_exp_acc.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_lap_join.v -v @ROOT@/rtl/sur_hash.v @ROOT@/rtl/sur_tbl.v @GATE@/sur_exp_pos.v @ROOT@/rtl/sur_exp.v
hierarchy -top sur_exp
proc
flatten
memory
expose -evert sur_exp/t:sur_tbl*
expose -dff sur_exp/w:* sur_exp/w:u_pos.missing11_q %d
rename sur_exp gate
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
