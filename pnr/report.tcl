source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set reports $::env(REPORTS_DIR)
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1 > $reports/jfh_setup_wc.rpt
report_checks -path_delay min -corner BC -fields {fanout cap slew} -digits 1 > $reports/jfh_hold_bc.rpt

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
set out [open $reports/jfh_nets.rpt w]
puts $out "unrouted nets $unrouted"
close $out
