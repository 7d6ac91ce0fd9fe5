# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/signoff.txt w]

# Report setup and hold at each corner
foreach corner {WC BC} {
  foreach delay {max min} {
    puts $report "slack $corner $delay [format %.1f [worst_slack -corner $corner -$delay]]"
  }
}

# Report recovery and removal of the asynchronous clears at each corner. The
# floorplan leaves these checks on in the constraints it writes, and where
# they are off no figure is written, so the unit fails.
if {$::sta_recovery_removal_checks_enabled} {
  foreach corner {WC BC} {
    foreach {check delay} {recovery max removal min} {
      set ends [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner \
        -group_path_count 1]
      if {[llength $ends] > 0} {
        puts $report "$check $corner [format %.1f [get_property [lindex $ends 0] slack]]"
      }
    }
  }

  # Keep the worst paths of both checks at each corner
  set paths $::env(REPORTS_DIR)/reset_release.txt
  file delete $paths
  foreach corner {WC BC} {
    report_checks -path_group asynchronous -path_delay min_max -scenes $corner -format full_clock \
      -fields {fanout slew cap} >> $paths
  }
}

# Count signal nets with two pins or more that have no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire eq "" || $wire eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"
close $report
