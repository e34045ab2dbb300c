# Slack at each corner, constraint gaps and routing of the finished block

# Ports without a min or a max delay, and endpoints without a check
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $::env(REPORTS_DIR)/6_check_setup.rpt

set path $::env(REPORTS_DIR)/6_block_checks.rpt
set report [open $path w]
puts $report [format "clock_period %.2f" [get_property [get_clocks core_clock] period]]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Signal nets with two or more pins and no wire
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
puts $report "unrouted_nets $unrouted"

# Opens and other faults of the wires that the nets do have
puts $report "wiring_faults [check_wiring]"
close $report
