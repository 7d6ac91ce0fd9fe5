# Voted register survival check

lassign $argv out_dir width libs sources
file mkdir $out_dir

# Synthesize at the slow corner
puts "tmr check: synthesizing mg_tmr_survival"
read_liberty {*}$libs
read_rtl -top mg_tmr_survival -include rtl/common {*}$sources
link_design mg_tmr_survival
synthesize
write_netlist -flat $out_dir/netlist.v

# Read back the sequential cells
set handle [open $out_dir/netlist.v r]
set netlist [read $handle]
close $handle

set failures 0
set flops 0
foreach {match cell name} [regexp -all -inline {\n\s*([A-Za-z]\w*)\s+\\?(\S+)\s*\(} $netlist] {
  if {![regexp {^(DFF|SDF|DHL|DLL)} $cell]} {
    continue
  }
  incr flops
  if {[regexp {g_copy\[(\d+)\]\.u_copy\.value_q\[(\d+)\]} $name -> copy bit]} {
    lappend holders($bit) $copy
  } else {
    puts "tmr check: unexpected sequential cell $cell $name"
    incr failures
  }
}

# Expect three copies of every bit
for {set bit 0} {$bit < $width} {incr bit} {
  if {![info exists holders($bit)]} {
    set holders($bit) {}
  }
  set copies [lsort -unique $holders($bit)]
  if {[llength $holders($bit)] != 3 || [llength $copies] != 3} {
    puts "tmr check: bit $bit is held by [llength $holders($bit)] flip-flops (copies $copies)"
    incr failures
  }
}

if {$failures != 0 || $flops != 3 * $width} {
  puts "tmr check: FAILED, $flops flip-flops for $width voted bits"
  exit 1
}
puts "tmr check: passed, $flops flip-flops, three for each of $width voted bits"
