# Surin-PTR timing constraints (ASAP7 works in picoseconds)

set clock_period 3125
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n feeds only the reset synchronizer, whose first stage is asynchronous
set_false_path -from [get_ports rst_n]
