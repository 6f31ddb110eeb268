source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# setup and hold at both corners, one section each
set timing $::env(REPORTS_DIR)/jfh_timing.rpt
close [open $timing w]
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    set out [open $timing a]
    puts $out "section $check $corner"
    close $out
    report_checks -path_delay $delay -corner $corner -fields {fanout cap slew} -digits 1 >> $timing
    set out [open $timing a]
    puts $out "end $check $corner"
    close $out
  }
}

# signal nets left without a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set out [open $::env(REPORTS_DIR)/jfh_nets.rpt w]
puts $out "unrouted nets $unrouted"
close $out
