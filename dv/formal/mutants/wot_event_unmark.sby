# sur_wot_event with its unmark flag compared only beside an event at P10
#
# gate_q is left out of the compared registers. It is set only by an event,
# and sur_wsh reads the unmark flag only with its own event at P10, which the
# reset clears, so the reset value of gate_q never reaches the wash table.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top wot_event_unmark_view @ROOT@/rtl/sur_wot_evcheck.v @ROOT@/rtl/sur_wot_event.v @ROOT@/dv/formal/mutants/wot_event_unmark_view.v
hierarchy -top wot_event_unmark_view
proc
flatten
memory
expose -dff wot_event_unmark_view/w:* wot_event_unmark_view/w:u_event.gate_q %d
rename wot_event_unmark_view gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top wot_event_unmark_view @ROOT@/rtl/sur_wot_evcheck.v @GATE@/sur_wot_event.v @ROOT@/dv/formal/mutants/wot_event_unmark_view.v
hierarchy -top wot_event_unmark_view
proc
flatten
memory
expose -dff wot_event_unmark_view/w:* wot_event_unmark_view/w:u_event.gate_q %d
rename wot_event_unmark_view gate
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
