source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The reset trees exist after routing, so recovery and removal are timed again.
unset_path_exceptions -to [all_registers -async_pins]

if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

# nets with pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted_nets $unrouted"

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  puts "drc_violations $violations"
} else {
  puts "drc_violations unknown"
}

foreach corner $::env(CORNERS) {
  puts "setup_slack_ps_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "hold_slack_ps_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# paths between the clocks, bounded by the maximum delays of the constraints
foreach corner $::env(CORNERS) {
  foreach {from to} {pclk clk clk pclk} {
    set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
      -corner $corner -group_path_count 1]
    if {[llength $ends] == 0} {
      puts "crossing_slack_ps_${from}_${to}_$corner none"
    } else {
      puts "crossing_slack_ps_${from}_${to}_$corner [format %.1f [get_property [lindex $ends 0] slack]]"
    }
  }
}
