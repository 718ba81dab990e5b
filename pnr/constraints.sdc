# Layout constraints: those of synthesis for the block, timed the same way

set block $::env(DESIGN_NAME)
if {[file exists syn/$block.sdc]} {
  source syn/$block.sdc
} else {
  source syn/sur_top.sdc
}

# In the chip a unit's rst_n comes from the second flop of the reset
# synchronizer, so it is timed like a registered input, recovery and removal
# included, in place of the false path that the chip's asynchronous port has.
if {$block ne "sur_top"} {
  unset_path_exceptions -from [get_ports rst_n]
  set_input_delay -max [expr {0.15 * $clock_period}] -clock clk [get_ports rst_n]
  set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]
}
