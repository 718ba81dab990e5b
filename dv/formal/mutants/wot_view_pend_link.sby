# sur_wot_view with the link of an applied pending word compared only behind its replace flag
#
# sur_wot_evcheck takes the link from a pending word only when its replace flag
# is set, and sur_wot_commit reads only the valid flag of the applied pending
# words, so the link that a cancel mark carries in the view reaches no result.
# The view has no registers, so one step decides.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top wot_view_pend_link_view @ROOT@/rtl/sur_wot_view.v @ROOT@/dv/formal/mutants/wot_view_pend_link_view.v
hierarchy -top wot_view_pend_link_view
proc
flatten
rename wot_view_pend_link_view gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top wot_view_pend_link_view @GATE@/sur_wot_view.v @ROOT@/dv/formal/mutants/wot_view_pend_link_view.v
hierarchy -top wot_view_pend_link_view
proc
flatten
rename wot_view_pend_link_view gate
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
