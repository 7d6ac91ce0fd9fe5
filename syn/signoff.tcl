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
