foreach lib $::env(JFH_LIBS) {
  read_liberty $lib
}
read_verilog $::env(JFH_NETLIST)
link_design $::env(JFH_TOP)
read_sdc $::env(JFH_SDC)
set reports $::env(JFH_REPORTS)

# the reset tree is unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports -quiet rst_n]
# Yosys drops the net's name behind the synchronizer's inverted output, so
# the tree is cut at the synchronizer's output flop
set reset_flops [get_cells -quiet u_reset_sync.rst_sync_n*]
if {[llength $reset_flops]} {
  set_false_path -from $reset_flops
  # the unbuffered tree's slew would otherwise reach every gate that Yosys
  # fed with the reset
  set_disable_timing $reset_flops
}
set reset_net [get_nets -quiet rst_sync_n]
if {[llength $reset_net]} {
  set_false_path -through $reset_net
}

proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] < 2} {
    return top
  }
  regsub -all {\[[0-9]+\]} [lindex $parts 0] {} unit
  return $unit
}

set start [clock seconds]
report_worst_slack -max > $reports/worst_slack.txt
puts "timing update took [expr {[clock seconds] - $start}] s"
report_tns > $reports/tns.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/worst_paths.txt

# leaf cells and timing endpoints per unit
set cells [dict create]
set endpoints [dict create]
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set unit [unit_of [get_full_name $inst]]
  dict incr cells $unit
  if {[string match fake* [get_property $inst ref_name]]} {
    foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
      dict lappend endpoints $unit $pin
    }
  }
}
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [unit_of [file dirname [get_full_name $pin]]] $pin
}
dict set endpoints ports [all_outputs]

set flops [dict create]
foreach inst [all_registers -cells] {
  dict incr flops [unit_of [get_full_name $inst]]
}

set out [open $reports/units.txt w]
dict for {unit count} $cells {
  puts $out "cells $unit $count"
}
dict for {unit count} $flops {
  puts $out "flops $unit $count"
}
close $out
dict for {unit pins} $endpoints {
  report_checks -path_delay max -to $pins -format end > $reports/slack_$unit.txt
}
