# Appended to the flow's final report step, which has the extracted
# parasitics loaded. The stock reports give one worst slack over both corners,
# so the corners and the net counts are written here for syn/pnr_report.py.

# TIMING PER CORNER
# Recovery and removal checks of the asynchronous resets are part of the
# setup and hold figures, and are written apart as well.
set sta_recovery_removal_checks_enabled 1
set summary [open $::env(REPORTS_DIR)/6_bdo_summary.txt w]
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_slack_%s %.1f" $corner [worst_slack -max -scene $corner]]
  puts $summary [format "hold_slack_%s %.1f" $corner [worst_slack -min -scene $corner]]
  report_checks -path_delay max -scenes $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_bdo_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_bdo_hold_$corner.rpt
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $delay -scene $corner -to $reset_pins]
    if {[llength $paths] == 0} {
      error "no $check check at $corner"
    }
    puts $summary [format "%s_slack_%s %.1f" $check $corner [get_property [lindex $paths 0] slack]]
    report_checks -path_delay $delay -scenes $corner -to $reset_pins -format full_clock_expanded \
      > $::env(REPORTS_DIR)/6_bdo_${check}_$corner.rpt
  }
}

# ROUTED NETS
# A signal net with two or more pins and no routed wire is unrouted.
set routed 0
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
  } else {
    incr routed
  }
}
puts $summary "nets_routed $routed"
puts $summary "nets_unrouted $unrouted"
close $summary
