# asap7 times are in picoseconds
set clk_period 2560
set io_max [expr {$clk_period * 0.25}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]

# rst_n comes from the reset synchronizer of jfh_top, so it is timed like data
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
