# =============================================================================
# corners.tcl
# Worst slack per corner and unrouted nets after routing
# =============================================================================

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set paths_file  $::env(REPORTS_DIR)/6_corners_paths.rpt
set report      [open $report_file w]

# slack per corner
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report [format "corner %-4s setup %10.2f hold %10.2f" $corner $setup $hold]
}

# signal nets with two or more pins and no wire
set unrouted 0
set block    [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "unrouted nets %d" $unrouted]
close $report

# worst path of each check and corner
file delete $paths_file
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 1 \
      -fields {fanout} -digits 1 >> $paths_file
  }
}
