# Constraints of the sur_wot unit run

source [file join [file dirname [info script]] sur_top.sdc]

# The table command reaches sur_wot from the command copy of sur_csr
# (tbl_table, held_addr and held_data), through sur_evt as plain wires. In the
# chip these inputs are a flop's clock-to-output and a buffered route across
# the die, not logic that takes 30% of the cycle, so they get 15% of the
# period.
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk [get_ports {ctl_table_p0* ctl_addr_p0* ctl_data_p0*}]

# vdt_commit_p11 is the commit register of sur_vdt, ari_notional_p9 and
# ari_price_p9 the P9 registers of sur_arith, and csr_scrub_en a control
# register of sur_csr. All four reach sur_wot straight from their flops, so
# they get the same 15%.
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk \
  [get_ports {vdt_commit_p11 ari_notional_p9* ari_price_p9* csr_scrub_en}]

# The operation (op_*_p0) leaves the launch mux of sur_evt, whose inputs are
# all registers: the C2 stage of sur_ing, the command copy of sur_csr and the
# staged event of sur_evt. In the sur_evt unit run the mux settles at most
# 327 ps after its inputs, timed as written, so with those inputs at 15% the
# operation is there by about 800 ps. It gets 26% of the period.
set_input_delay -max [expr {0.26 * $clock_period}] -clock clk [get_ports {op_valid_p0 op_kind_p0* op_session_p0* op_desc_p0*}]
