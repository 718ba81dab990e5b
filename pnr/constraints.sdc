# Layout constraints: those of synthesis for the block, timed the same way

set block $::env(DESIGN_NAME)
set block_sdc [expr {[file exists syn/$block.sdc] ? "syn/$block.sdc" : "syn/sur_top.sdc"}]

if {$block eq "sur_top"} {
  source $block_sdc
  return
}

# In the chip a unit's ports are driven and read by registers of other units
# on the same clock tree, so its port delays count from the clock's arrival at
# one of its own registers (-reference_pin), at each corner. Counted from the
# ideal clock they would ask for the whole latency of the tree, 200 to 450 ps,
# in hold buffers on every input bit. The register is the first by name.
set flop_clocks {}
foreach pin [all_registers -clock_pins] {
  if {[get_name $pin] eq "CLK"} {
    lappend flop_clocks [get_full_name $pin]
  }
}
set reference [get_pins [lindex [lsort $flop_clocks] 0]]

rename set_input_delay chip_set_input_delay
rename set_output_delay chip_set_output_delay
proc set_input_delay {args} {
  chip_set_input_delay -reference_pin $::reference {*}$args
}
proc set_output_delay {args} {
  chip_set_output_delay -reference_pin $::reference {*}$args
}
source $block_sdc

# rst_n comes from the second flop of the reset synchronizer, so it is timed
# like a registered input, recovery and removal included, in place of the
# false path that the chip's asynchronous port has.
unset_path_exceptions -from [get_ports rst_n]
set_input_delay -max [expr {0.15 * $clock_period}] -clock clk [get_ports rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]

rename set_input_delay {}
rename set_output_delay {}
rename chip_set_input_delay set_input_delay
rename chip_set_output_delay set_output_delay
