# Voted register survival check

lassign $argv out_dir top expected_bits libs sources owners complete excused defines
file mkdir $out_dir

# Synthesize at the slow corner, with the defines of the build
puts "tmr check: synthesizing $top, defines: [expr {$defines eq "" ? "none" : $defines}]"
read_liberty {*}$libs
set rtl_options [list -top $top -include rtl/common]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$sources
link_design $top
synthesize
write_netlist -flat $out_dir/netlist.v
write_register_record -flat $out_dir/registers.tsv

# Collect the sequential cells of the netlist
set handle [open $out_dir/netlist.v r]
set netlist [read $handle]
close $handle
set flops [dict create]
foreach {match cell name} [regexp -all -inline {\n\s*([A-Za-z]\w*)\s+\\?(\S+)\s*\(} $netlist] {
  if {[regexp {^(DFF|SDF|DHL|DLL|ASYNC)} $cell]} {
    dict set flops $name $cell
  }
}

# Group the register bits of every copy by instance and bit
set handle [open $out_dir/registers.tsv r]
set record [split [read $handle] "\n"]
close $handle
set failures 0
set holders [dict create]
foreach line $record {
  if {$line eq "" || [string match #* $line]} {
    continue
  }
  lassign [split $line "\t"] source fate instance
  if {![regexp {^(.*)\.g_copy\[(\d+)\]\.u_copy[./]value_q(?:\[(\d+)\])?$} $source -> owner copy bit]} {
    continue
  }
  if {$bit eq ""} {
    set bit 0
  }
  set key "$owner bit $bit"
  if {$fate ne "kept"} {
    puts "tmr check: $key, copy $copy has no flip-flop of its own ($fate: [lindex [split $line "\t"] end])"
    incr failures
  } elseif {![dict exists $flops $instance]} {
    puts "tmr check: $key, copy $copy names $instance, which is no flip-flop of the netlist"
    incr failures
  }
  dict lappend holders $key [list $copy $instance]
}

# Expect three copies of every bit, each in a flip-flop of its own
set voted_flops 0
dict for {key entries} $holders {
  set copies [lsort -unique [lmap entry $entries {lindex $entry 0}]]
  set cells [lsort -unique [lmap entry $entries {lindex $entry 1}]]
  if {[llength $entries] != 3 || $copies ne {0 1 2} || [llength $cells] != 3} {
    puts "tmr check: $key is held by [llength $cells] flip-flops (copies $copies)"
    incr failures
  }
  incr voted_flops [llength $cells]
}

# Count the voted bits of each register, and require every named one
set owner_bits [dict create]
dict for {key entries} $holders {
  dict incr owner_bits [lindex [split $key " "] 0]
}
foreach owner $owners {
  if {![dict exists $owner_bits $owner]} {
    puts "tmr check: $top has no voted bits in $owner"
    incr failures
  }
}
dict for {owner count} $owner_bits {
  puts "tmr check: $top $owner, $count voted bits"
}

# A complete unit keeps every flip-flop in a voted copy
set voted_cells [dict create]
dict for {key entries} $holders {
  foreach entry $entries {
    dict set voted_cells [lindex $entry 1] 1
  }
}
set plain [lsort [lmap cell [dict keys $flops] {
  if {[dict exists $voted_cells $cell]} continue
  set cell
}]]

# Take out the flip-flops that the caller excuses by name, and fail a
# pattern that matches none, so that a stale exception is seen
foreach pattern $excused {
  set matched [lsearch -all -inline -glob $plain $pattern]
  puts "tmr check: $top excuses [llength $matched] flip-flops outside the copies as $pattern"
  if {[llength $matched] == 0} {
    puts "tmr check: $top has no flip-flop that matches the exception $pattern"
    incr failures
  }
  set plain [lsearch -all -inline -not -glob $plain $pattern]
}
puts "tmr check: $top has [llength $plain] other flip-flops outside the voted copies"
if {$complete eq "1" && [llength $plain] != 0} {
  puts "tmr check: $top must vote every flip-flop, first of the others: [lrange $plain 0 4]"
  incr failures
}

# A design without voted bits, or with fewer than expected, has lost them
set bits [dict size $holders]
if {$bits == 0} {
  puts "tmr check: $top has no voted register bits"
  incr failures
}
if {$expected_bits > 0} {
  if {$bits != $expected_bits} {
    puts "tmr check: $top has $bits voted bits, expected $expected_bits"
    incr failures
  }
  if {[dict size $flops] != $voted_flops} {
    puts "tmr check: $top has [dict size $flops] flip-flops, [expr {[dict size $flops] - $voted_flops}] of them outside the copies"
    incr failures
  }
}

if {$failures != 0} {
  puts "tmr check: $top FAILED, $failures faults in $bits voted bits"
  exit 1
}
puts "tmr check: $top passed, $voted_flops flip-flops, three for each of $bits voted bits"
