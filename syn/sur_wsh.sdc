# Constraints of the sur_wsh unit run

source [file join [file dirname [info script]] sur_top.sdc]

# vdt_commit_p11 leaves the commit register of sur_vdt and in the chip reaches
# sur_wsh after that flop's clock-to-output and the buffered net to the six
# units that take it, not 30% into the cycle like an input that logic outside
# the unit drives. The unit run gives it 15% of the period for that.
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk [get_ports vdt_commit_p11]

# wot_token_p11 is the spare token of the allocator or the token of the target
# record, both registers in sur_wot, behind one 2:1 mux whose select decodes the
# registered kind of the operation. It gets 20% of the period.
set_input_delay -max [expr {0.20 * $clock_period}] -clock clk [get_ports wot_token_p11*]
