# sur_map at 64 accounts and 16 groups and limits, every table and the report queue a shared
# black box, lock write data compared only with its write enable and findings only with their push
#
# lock_write_data_q and lock_report_double_q take the P10 lock view whether or not
# it is used, so we leave them out of the compared registers. The lock table sees
# the first only on a write and the report queue the second only on a push.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_map -G ACCOUNTS=64 -G GROUPS=16 -G LIMITS=16 --blackboxed-module table_pins --blackboxed-module report_pins --blackboxed-module sur_rec_ram -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v -v @ROOT@/dv/formal/mutants/table_pins.v -v @ROOT@/dv/formal/mutants/report_pins.v @ROOT@/dv/formal/mutants/table_write_view.v @ROOT@/dv/formal/mutants/report_push_view.v @ROOT@/rtl/sur_rec_ram.v @ROOT@/rtl/sur_lap_join.v @ROOT@/rtl/sur_map.v
hierarchy -top sur_map
proc
flatten
memory
expose -evert sur_map/t:table_pins* sur_map/t:report_pins* sur_map/t:sur_rec_ram*
expose -dff sur_map/w:* sur_map/w:lock_write_data_q sur_map/w:lock_report_double_q %u %d
rename sur_map gold
design -stash gold

read_slang -D SYNTHESIS -I @ROOT@/rtl/include --top sur_map -G ACCOUNTS=64 -G GROUPS=16 -G LIMITS=16 --blackboxed-module table_pins --blackboxed-module report_pins --blackboxed-module sur_rec_ram -v @ROOT@/rtl/sur_ecc_enc.v -v @ROOT@/rtl/sur_ecc_dec.v -v @ROOT@/rtl/sur_ram_sp.v -v @ROOT@/dv/models/fakeram7_256x256.v -v @ROOT@/dv/models/fakeram7_2048x39.v -v @ROOT@/dv/models/fakeram7_256x32.v -v @ROOT@/dv/models/fakeram_256x64.v -v @ROOT@/dv/models/fakeram_256x128.v -v @ROOT@/dv/formal/mutants/table_pins.v -v @ROOT@/dv/formal/mutants/report_pins.v @ROOT@/dv/formal/mutants/table_write_view.v @ROOT@/dv/formal/mutants/report_push_view.v @ROOT@/rtl/sur_rec_ram.v @ROOT@/rtl/sur_lap_join.v @GATE@/sur_map.v
hierarchy -top sur_map
proc
flatten
memory
expose -evert sur_map/t:table_pins* sur_map/t:report_pins* sur_map/t:sur_rec_ram*
expose -dff sur_map/w:* sur_map/w:lock_write_data_q sur_map/w:lock_report_double_q %u %d
rename sur_map gate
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
