# Reset release timing of a synthesized top

# Options come as a Tcl list of option and value pairs in SYNTH_OPTIONS
set options [dict create -macros {} -dont_use {} -threads 1]
foreach {name value} $::env(SYNTH_OPTIONS) {
  dict set options $name $value
}
foreach name {-out -top -sdc -libs -fast_libs -lefs -rc} {
  if {![dict exists $options $name]} {
    puts "reset release: missing $name"
    exit 1
  }
}
set top [dict get $options -top]
set out [dict get $options -out]
set result $out/reset_release.txt
set paths_file $out/reset_paths.txt
file delete -force $result $paths_file
set_thread_count [dict get $options -threads]

# Read the slow cells for WC and the fast ones for BC. The macro views have
# one corner only and serve both.
puts "reset release: $top: reading the netlist"
foreach lef [dict get $options -lefs] {
  read_lef $lef
}
define_corners WC BC
foreach {corner libs} [list WC [dict get $options -libs] BC [dict get $options -fast_libs]] {
  foreach lib [concat $libs [dict get $options -macros]] {
    read_liberty -corner $corner $lib
  }
}
read_verilog $out/$top.v
link_design $top
read_sdc [dict get $options -sdc]
source [dict get $options -rc]
if {[llength [dict get $options -dont_use]] > 0} {
  set_dont_use [dict get $options -dont_use]
}

# A top without the synchronizer has nothing to report
set synchronizer [get_cells -quiet {u_rst_sync.*}]
if {[llength $synchronizer] == 0} {
  set handle [open $result w]
  puts $handle "synchronizer none"
  close $handle
  puts "reset release: $top: no reset synchronizer"
  exit 0
}

# Buffer every net by load and slew before timing, the reset net among
# them. Synthesis leaves that one net to every clear, and no cell is placed
# yet, so wires come from the wire load model and the clock stays ideal.
puts "reset release: $top: buffering"
set before [llength [get_cells *]]
repair_design -pre_placement
set added [expr {[llength [get_cells *]] - $before}]

# Time recovery at the slow corner and removal at the fast one, from the
# synchronizer to the clears behind it
set handle [open $result w]
puts $handle "synchronizer [llength $synchronizer]"
puts $handle "buffers $added"
foreach {check corner delay} {recovery WC max removal BC min} {
  set paths [find_timing_paths -from $synchronizer -path_delay $delay -corner $corner \
               -path_group asynchronous -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "reset release: $top: no $check path at $corner"
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $handle "$check $corner [format %.1f $slack] $start $end"
  puts "reset release: $top: $check slack at $corner [format %.1f $slack] ps, to $end"
  report_checks -from $synchronizer -path_delay $delay -corner $corner -path_group asynchronous \
    -format full -fields {fanout cap slew} -digits 1 >> $paths_file
}
close $handle
