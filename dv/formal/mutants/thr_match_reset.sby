# sur_thr at 64 accounts, the BUCKET table a shared black box
#
# session_match9_q in sur_thr_merge is left out of the compared registers. Its
# reset value is overwritten in the first cycle after reset, and until then it
# meets no order at P9 and no session take at P11.

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_thr -G ACCOUNTS=64 --blackboxed-module sur_tbl -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v @ROOT@/rtl/sur_tbl.v @ROOT@/rtl/sur_thr_merge.v @ROOT@/rtl/sur_thr_check.v @ROOT@/rtl/sur_thr.v
hierarchy -top sur_thr
proc
flatten
memory
expose -evert sur_thr/t:sur_tbl*
expose -dff sur_thr/w:* sur_thr/w:u_merge.session_match9_q %d
rename sur_thr gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_thr -G ACCOUNTS=64 --blackboxed-module sur_tbl -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ecc_q.v -v @ROOT@/rtl/sur_tbl_wbuf.v -v @ROOT@/rtl/sur_tbl_scrub.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v @ROOT@/rtl/sur_tbl.v @GATE@/sur_thr_merge.v @ROOT@/rtl/sur_thr_check.v @ROOT@/rtl/sur_thr.v
hierarchy -top sur_thr
proc
flatten
memory
expose -evert sur_thr/t:sur_tbl*
expose -dff sur_thr/w:* sur_thr/w:u_merge.session_match9_q %d
rename sur_thr gate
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
