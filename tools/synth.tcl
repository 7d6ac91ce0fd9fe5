# Slow-corner synthesis and timing report

# Arguments come as option and value pairs
set options [dict create -defines {} -dont_use {} -macros {} -threads 1]
foreach {name value} $argv {
  dict set options $name $value
}
foreach name {-top -out -sdc -libs -sources} {
  if {![dict exists $options $name]} {
    puts "synth: missing $name"
    exit 1
  }
}
set top [dict get $options -top]
set out [dict get $options -out]
file mkdir $out

# Expand file lists, with paths from the repository root
proc read_list {path} {
  global files includes defines
  set handle [open $path r]
  set words [regsub -all {//[^\n]*} [read $handle] {}]
  close $handle
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {[string match +incdir+* $word]} {
      lappend includes {*}[lrange [split $word +] 2 end]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {$word eq "-f"} {
      read_list [lindex $words $index]
      incr index
    } elseif {$word ne ""} {
      lappend files $word
    }
  }
}

set files {}
set includes {}
set defines [dict get $options -defines]
foreach source [dict get $options -sources] {
  if {[string match *.f $source]} {
    read_list $source
  } else {
    lappend files $source
  }
}
foreach file $files {
  if {![file exists $file]} {
    puts "synth: $top: missing source $file"
    exit 1
  }
}

# Read the cells, macros last because the first library sets the units
puts "synth: $top: reading libraries"
read_liberty {*}[dict get $options -libs]
if {[llength [dict get $options -macros]] > 0} {
  read_liberty {*}[dict get $options -macros]
}
if {[llength [dict get $options -dont_use]] > 0} {
  set_dont_use -quiet [dict get $options -dont_use]
}
set_thread_count [dict get $options -threads]

# Read the design
puts "synth: $top: reading [llength $files] sources"
set rtl_options [list -top $top]
foreach include [lsort -unique $includes] {
  lappend rtl_options -include $include
}
foreach define [lsort -unique $defines] {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$files
set_reset_inputs rst_ni

# Keep register polarity so that the equivalence check can pair registers
set_design_rules -same_polarity
link_design $top
read_sdc [dict get $options -sdc]

# Aim at 95% of the period
#
# Synthesis spends every picosecond that its own estimate leaves on area, so
# each path ends just fast enough by that estimate. The timing of the whole
# design, with the longer wires of its die, then lost about 100 ps on paths
# that the estimate had met. The aim keeps 104 ps of the period free for that
# loss. The clock and the checks stay at the full period.
set_layout_estimate -figures {aim 0.95}

# Synthesize, keeping the inner stages that guide the equivalence check
puts "synth: $top: synthesizing"
synthesize -stages $out/stages
write_netlist -flat $out/$top.v
write_register_record -flat $out/registers.tsv
report_cell_usage -flat > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 > $out/paths.txt
report_results > $out/results.txt

# A path from a flip-flop or a macro lists that cell first. A path from a pin
# of a module built apart starts with the first cell of the top instead.
proc is_launch {cell} {
  return [regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF|fake)} $cell]
}

# Read the latest paths of the top in the layout estimate. Modules that are
# built apart, such as the voted register copies, follow with paths of their
# own against guessed borders, and are left out.
proc read_estimate {file top} {
  set handle [open $file r]
  set paths {}
  set in_top 0
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^Module (\S+):} $line -> module]} {
      set in_top [expr {$module eq $top}]
    } elseif {!$in_top} {
      continue
    } elseif {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start end slack]} {
      lappend paths [list $slack $start $end 0 0]
    } elseif {[llength $paths] > 0 && [regexp {^\s+[-0-9.]+\s+[-0-9.]+\s+[-0-9.]+\s+\d+\s+(\S+) \(} $line -> cell]} {
      if {[lindex $paths end 3] == 0 && [is_launch $cell]} {
        lset paths end 4 1
      }
      lset paths end 3 [expr {[lindex $paths end 3] + 1}]
    }
  }
  close $handle
  return [lsort -real -index 0 $paths]
}

# Read the worst endpoints of the netlist timing
proc read_checks {file} {
  set handle [open $file r]
  set paths {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)$} $line -> end slack]} {
      lappend paths [list $slack - $end 0 1]
    } elseif {[llength $paths] > 0 && [regexp {^Startpoint ([^\s,]+)} $line -> start]} {
      lset paths end 1 $start
      lset paths end 4 [string match */* $start]
    } elseif {[llength $paths] > 0 && [regexp { -> \S+ \(} $line]} {
      lset paths end 3 [expr {[lindex $paths end 3] + 1}]
    }
  }
  close $handle
  return $paths
}

# Print a path, leaving out the register or macro that launches it. A path
# that starts at a pin of a module built apart runs between guessed border
# times, and is marked.
proc path_row {path} {
  lassign $path slack start end cells launch
  set note ""
  if {$launch} {
    incr cells -1
  } elseif {[string match */* $start]} {
    set note "  (border)"
  }
  return [format "%8.0f %6d  %s -> %s%s" $slack $cells $start $end $note]
}

set estimated [lrange [read_estimate $out/estimate.txt $top] 0 9]
set timed [read_checks $out/paths.txt]
if {[llength $estimated] == 0 || [llength $timed] == 0} {
  puts "synth: $top: no timed path in the reports"
  exit 1
}

# Count cells, registers and macros
set handle [open $out/results.txt r]
set results [read $handle]
close $handle
foreach name {cells registers area} {
  if {![regexp -line "^$name (\\S+)" $results -> value]} {
    puts "synth: $top: no $name in the results"
    exit 1
  }
  set count($name) $value
}
set macro_types [dict create]
foreach cell [get_cells -quiet -filter {ref_name =~ fake*} *] {
  dict incr macro_types [get_property $cell ref_name]
}
set macro_count 0
foreach reference [dict keys $macro_types] {
  incr macro_count [dict get $macro_types $reference]
}

set netlist_slack [worst_slack -max]

# Write the summary
set handle [open $out/report.txt w]
puts $handle "top                      $top"
puts $handle "period                   [format %.0f [get_property [get_clocks clk] period]] ps"
puts $handle "worst slack, netlist     [format %.0f $netlist_slack] ps"
puts $handle "negative total, netlist  [format %.0f [total_negative_slack -max]] ps"
puts $handle "cells                    $count(cells)"
puts $handle "registers                $count(registers)"
puts $handle "area                     [format %.1f $count(area)] um2"
puts $handle "macros                   $macro_count"
foreach reference [lsort [dict keys $macro_types]] {
  puts $handle [format "  %-22s %d" $reference [dict get $macro_types $reference]]
}
foreach {title paths} [list "Latest paths of the top by the layout estimate" $estimated \
    "Worst endpoints of the netlist, ideal clock" $timed] {
  puts $handle ""
  puts $handle $title
  puts $handle [format "%8s %6s  %s" slack cells "start -> end"]
  foreach path $paths {
    puts $handle [path_row $path]
  }
}
close $handle

puts "synth: $top: worst slack [format %.0f $netlist_slack] ps in the netlist,\
  $count(cells) cells, $count(registers) registers, $macro_count macros"
