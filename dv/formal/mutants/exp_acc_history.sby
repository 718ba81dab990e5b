# sur_exp_acc at 16 accounts, its table a shared black box
#
# The history addresses are equal again three cycles after any state, so depth 5
# is enough. Bitwuzla closes the induction step, where yices at depth 8 had not
# finished after fifteen minutes once the accumulators took execution reports.

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp_acc -G ACCOUNTS=16 --blackboxed-module sur_tbl -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v @ROOT@/rtl/sur_tbl.v @ROOT@/rtl/sur_exp_acc.v
hierarchy -top sur_exp_acc
proc
flatten
memory
expose -evert sur_exp_acc/t:sur_tbl*
expose -dff sur_exp_acc/w:* sur_exp_acc/w:hist_account_q* %d
rename sur_exp_acc gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp_acc -G ACCOUNTS=16 --blackboxed-module sur_tbl -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v @ROOT@/rtl/sur_tbl.v @GATE@/sur_exp_acc.v
hierarchy -top sur_exp_acc
proc
flatten
memory
expose -evert sur_exp_acc/t:sur_tbl*
expose -dff sur_exp_acc/w:* sur_exp_acc/w:hist_account_q* %d
rename sur_exp_acc gate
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
