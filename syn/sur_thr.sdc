# sur_thr alone, with the input budget that the full chip gives it
#
# In the chip every input of sur_thr except the launch bus and time_ns comes
# straight from a register of another unit, so a unit run with the chip port
# budget of sur_top.sdc (30% of the period) would time paths that the chip
# does not have. We keep that budget for op_*_p0, which leave sur_evt through
# its launch mux, and for time_ns, a chip port, and give the register-driven
# inputs 15% of the period, a clock-to-output delay and a buffered route
# across the die.

source syn/sur_top.sdc

set registered_delay_max [expr {0.15 * $clock_period}]
set registered_inputs [get_ports {ctl_table_p0* ctl_addr_p0* evt_init_done csr_* map_account_kill_p3 vdt_commit_p11 vdt_reason_p11*}]

set_input_delay -max $registered_delay_max -clock clk $registered_inputs
set_input_delay -min $input_delay_min -clock clk $registered_inputs
