# sur_wot_xid at 64 sets, the table a shared black box that shows write data only with its enable
#
# view_q, written_q and hist_word_q are left out of the compared registers. A
# stage takes its view from the table read only behind a report, the history
# word is used only while its valid is set, and both resets clear those flags,
# so the reset value of the views is overwritten before any report reads it.

[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_wot_xid -G SETS=64 --blackboxed-module table_pins -v @ROOT@/dv/formal/mutants/table_pins.v @ROOT@/dv/formal/mutants/table_write_view.v @ROOT@/rtl/sur_wot_xid.v
hierarchy -top sur_wot_xid
proc
flatten
memory
expose -evert sur_wot_xid/t:table_pins*
expose -dff sur_wot_xid/w:* sur_wot_xid/w:view_q* sur_wot_xid/w:written_q sur_wot_xid/w:hist_word_q* %u %u %d
rename sur_wot_xid gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_wot_xid -G SETS=64 --blackboxed-module table_pins -v @ROOT@/dv/formal/mutants/table_pins.v @ROOT@/dv/formal/mutants/table_write_view.v @GATE@/sur_wot_xid.v
hierarchy -top sur_wot_xid
proc
flatten
memory
expose -evert sur_wot_xid/t:table_pins*
expose -dff sur_wot_xid/w:* sur_wot_xid/w:view_q* sur_wot_xid/w:written_q sur_wot_xid/w:hist_word_q* %u %u %d
rename sur_wot_xid gate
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
