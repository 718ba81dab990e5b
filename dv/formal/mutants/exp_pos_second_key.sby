# sur_exp_pos at 16 sets, both sub-tables shared black boxes. Their banks are
# macros at this depth, so the model of the macro is read as a library.
#
# Bitwuzla closes the induction step in about a minute, where yices at depth 3 had
# not finished in six minutes.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp_pos -G POS_SETS=16 --blackboxed-module sur_tbl -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v @ROOT@/rtl/sur_tbl.v @ROOT@/rtl/sur_exp_pos.v
hierarchy -top sur_exp_pos
proc
flatten
memory
expose -evert sur_exp_pos/t:sur_tbl*
expose -dff sur_exp_pos/w:* sur_exp_pos/w:second_key9_q %d
rename sur_exp_pos gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_exp_pos -G POS_SETS=16 --blackboxed-module sur_tbl -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v @ROOT@/rtl/sur_tbl.v @GATE@/sur_exp_pos.v
hierarchy -top sur_exp_pos
proc
flatten
memory
expose -evert sur_exp_pos/t:sur_tbl*
expose -dff sur_exp_pos/w:* sur_exp_pos/w:second_key9_q %d
rename sur_exp_pos gate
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
