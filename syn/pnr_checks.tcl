# Sign-off reports by corner

set report_dir $::env(REPORTS_DIR)

# Report every violating endpoint and the worst paths of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set endpoints $report_dir/6_${corner}_${check}_endpoints.rpt
    report_checks -corner $corner -path_delay $delay -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 1 > $endpoints
    set paths $report_dir/6_${corner}_${check}_paths.rpt
    report_checks -corner $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 > $paths
  }
}

# Count signal nets with pins but no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  incr signal_nets
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals > 1 && [$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set handle [open $report_dir/6_routed_nets.rpt w]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted_nets"
close $handle

# Check that every port has min and max delays and every endpoint is timed
set complete [check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops]
set handle [open $report_dir/6_constraints.rpt w]
puts $handle "constraint check [expr {$complete ? "passed" : "failed"}]"
close $handle
