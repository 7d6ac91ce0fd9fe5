# Setup slack of named endpoints in a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Report the latest path to each endpoint at the slow corner
set names [split [string trim [read [open $::env(PNR_ENDPOINTS_FILE) r]]] "\n"]
set report [open $::env(REPORTS_DIR)/endpoints.txt w]
file delete $::env(REPORTS_DIR)/endpoints_full.txt
foreach name $names {
  set pins [get_pins -quiet $name]
  if {[llength $pins] != 1} {
    puts $report "endpoint $name missing"
    continue
  }
  set path [find_timing_paths -to $pins -corner WC -path_delay max]
  if {[llength $path] == 0} {
    puts $report "endpoint $name untimed"
    continue
  }
  set start [get_full_name [get_property $path startpoint]]
  puts $report "endpoint $name slack [format %.1f [get_property $path slack]] from $start"
  report_checks -to $pins -corner WC -path_delay max -fields {fanout cap slew} -digits 1 >> $::env(REPORTS_DIR)/endpoints_full.txt
}
close $report
