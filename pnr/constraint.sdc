# asap7 times are in picoseconds and capacitances in femtofarads
set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# The uncertainty stands for the skew between the clock trees of two units,
# which no unit run sees, plus margin. The skew is taken here once and not
# again in the minimum delays.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# boundary budgets
set boundary_arrival [expr {$clk_period / 2}]

# The earliest change at an input is a neighbour's flop, DFFHQNx1 clock to
# QN at the fast corner (32 ps). An output is held only past the hold
# uncertainty, because the neighbour's own input check carries its flop's
# hold time.
set clock_to_q_fast 30
set output_hold 0

# Arrival at the boundary for ports whose driver is known to settle early
# or late, as port name and picoseconds after the clock edge, each with its
# driver and the reason. The driver's output delay is the period less this
# arrival and the receiver's input delay is the arrival, so the two sum to
# exactly one period.
set port_arrival [dict create]

# environment
set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

# Port delays count from the clock arrival at a flop of the unit, which in
# the assembled block stands for the launching or capturing flop of the
# neighbour. Counted from the ideal edge, a propagated tree would ask hold
# repair to cover the whole insertion delay at every input.
set reference_flop {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_flop $pin
    break
  }
}
set reference {}
if {[llength $reference_flop]} {
  set reference [list -reference_pin $reference_flop]
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# In jfh_top rst_n is the asynchronous reset and only reaches the reset
# synchronizer. In a unit it is the synchronizer's output and is timed like
# data.
if {[current_design] eq "jfh_top"} {
  set_false_path -from [get_ports rst_n]
}

# ports grouped by arrival
set input_groups [dict create]
foreach port $inputs {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  set arrival $boundary_arrival
  if {[dict exists $port_arrival $base]} {
    set arrival [dict get $port_arrival $base]
  }
  dict lappend input_groups $arrival $port
}
set output_groups [dict create]
foreach port $outputs {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  set arrival $boundary_arrival
  if {[dict exists $port_arrival $base]} {
    set arrival [dict get $port_arrival $base]
  }
  dict lappend output_groups $arrival $port
}

dict for {arrival ports} $input_groups {
  set_input_delay -max $arrival -clock clk {*}$reference $ports
  set_input_delay -min $clock_to_q_fast -clock clk {*}$reference $ports
}
dict for {arrival ports} $output_groups {
  set_output_delay -max [expr {$clk_period - $arrival}] -clock clk {*}$reference $ports
  set_output_delay -min $output_hold -clock clk {*}$reference $ports
}

set_driving_cell -lib_cell $port_driver -pin Y $inputs
set_load $port_load $outputs
