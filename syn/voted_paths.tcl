# Paths between copies of voted registers in a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# Group the flip-flops of each voted register by copy and bit
set copy_pattern {^(.*)\.g_copy\[([0-2])\]\.u_copy[./]value_q\[([0-9]+)\]}
array set flops {}
set registers {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {![regexp $copy_pattern $name -> register copy bit]} {
    continue
  }
  if {![info exists flops($register,0)]} {
    lappend registers $register
    foreach k {0 1 2} {
      set flops($register,$k) {}
    }
  }
  lappend flops($register,$copy) $cell
}
set registers [lsort $registers]
puts "voted paths: [llength $registers] voted registers"

set report [open $::env(REPORTS_DIR)/voted_paths.txt w]
set full $::env(REPORTS_DIR)/voted_paths_full.txt
file delete $full
puts $report "registers [llength $registers]"

# Time the paths from the two other copies into each copy at the slow corner,
# as laid out
foreach register $registers {
  foreach copy {0 1 2} {
    set targets $flops($register,$copy)
    set sources [concat $flops($register,[expr {($copy + 1) % 3}]) $flops($register,[expr {($copy + 2) % 3}])]
    set bits [llength $targets]
    if {$bits == 0 || [llength $sources] != 2 * $bits} {
      puts $report "register $register copy $copy incomplete, $bits bits and [llength $sources] peer flip-flops"
      continue
    }
    set paths [find_timing_paths -from $sources -to $targets -corner WC -path_delay max \
                 -group_path_count [expr {4 * $bits}] -endpoint_path_count 4 -unique_paths_to_endpoint]
    if {[llength $paths] == 0} {
      puts $report "register $register copy $copy bits $bits reached 0"
      continue
    }

    # Count the bits reached, and find the latest path and the latest one
    # that stays in one bit
    array unset reached
    set worst ""
    set same ""
    foreach path $paths {
      set end [get_full_name [get_property $path endpoint]]
      set start [get_full_name [get_property $path startpoint]]
      regexp $copy_pattern $end -> _ _ end_bit
      regexp $copy_pattern $start -> _ _ start_bit
      set reached($end_bit) 1
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < [lindex $worst 0]} {
        set worst [list $slack $start $end]
      }
      if {$start_bit == $end_bit && ($same eq "" || $slack < [lindex $same 0])} {
        set same [list $slack $start $end]
      }
    }
    set line "register $register copy $copy bits $bits reached [array size reached]"
    append line " slack [format %.1f [lindex $worst 0]] from [lindex $worst 1] to [lindex $worst 2]"
    if {$same ne ""} {
      append line " same_bit [format %.1f [lindex $same 0]] from [lindex $same 1] to [lindex $same 2]"
    } else {
      append line " same_bit none"
    }
    puts $report $line
    puts "voted paths: $register copy $copy, [array size reached] of $bits bits reached, worst [format %.1f [lindex $worst 0]] ps"
    report_checks -from $sources -to $targets -corner WC -path_delay max -fields {fanout cap slew} -digits 1 >> $full
  }
}

# Find the tie cells that hold each copy's write enable. Synthesis merges
# the enable into the voter, so look up to four cells before the flip-flop.
# Buffers do not count, because layout puts up to six hold buffers in front
# of a flip-flop whose next value comes straight from an input.
proc driver_of {net} {
  while {$net ne "NULL"} {
    set driver ""
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        set driver [$iterm getInst]
        break
      }
    }
    if {$driver eq "" || ![string match BUF* [[$driver getMaster] getName]]} {
      return $driver
    }
    set net [[$driver findITerm A] getNet]
  }
  return ""
}

set block [ord::get_db_block]
array set tie_loads {}
array set depth_seen {}
foreach register $registers {
  foreach copy {0 1 2} {
    foreach cell $flops($register,$copy) {
      set flop [$block findInst [get_full_name $cell]]
      set first [driver_of [[$flop findITerm D] getNet]]
      set level [expr {$first eq "" ? {} : [list $first]}]
      for {set depth 1} {$depth <= 4 && [llength $level] > 0} {incr depth} {
        set next {}
        foreach inst $level {
          set key [$inst getName]
          if {[info exists depth_seen($key)] && $depth_seen($key) <= $depth} {
            continue
          }
          set depth_seen($key) $depth
          foreach iterm [$inst getITerms] {
            if {![$iterm isInputSignal]} {
              continue
            }
            set source [driver_of [$iterm getNet]]
            if {$source eq "" || [[$source getMaster] isSequential]} {
              continue
            }
            if {[regexp {^TIE(HI|LO)} [[$source getMaster] getName] -> kind]} {
              set tie_loads($key/[[$iterm getMTerm] getName]) [expr {$kind eq "HI" ? 0 : 1}]
            } else {
              lappend next $source
            }
          }
        }
        set level $next
      }
    }
  }
}

# Time the voter paths with each enable taken low. The units tie every
# enable high, so the tie cells block the voters and the latest paths above
# run through the vote of the whole register and the next-state logic
# instead. Inverting every tie found opens the voters and closes that route.
set cases 0
foreach name [array names tie_loads] {
  set pin [get_pins -quiet $name]
  if {[llength $pin] != 1} {
    puts $report "tie load $name missing"
    continue
  }
  set_case_analysis $tie_loads($name) $pin
  incr cases
}
puts $report "voter ties $cases"
set voter_full $::env(REPORTS_DIR)/voted_paths_voter.txt
file delete $voter_full
puts "voted paths: [array size tie_loads] enable pins taken to the other value"

foreach register $registers {
  foreach copy {0 1 2} {
    set targets $flops($register,$copy)
    set sources [concat $flops($register,[expr {($copy + 1) % 3}]) $flops($register,[expr {($copy + 2) % 3}])]
    set bits [llength $targets]
    if {$bits == 0 || [llength $sources] != 2 * $bits} {
      continue
    }
    set paths [find_timing_paths -from $sources -to $targets -corner WC -path_delay max \
                 -group_path_count [expr {4 * $bits}] -endpoint_path_count 1]
    array unset reached
    set worst ""
    set other 0
    foreach path $paths {
      set end [get_full_name [get_property $path endpoint]]
      set start [get_full_name [get_property $path startpoint]]
      regexp $copy_pattern $end -> _ _ end_bit
      regexp $copy_pattern $start -> _ _ start_bit
      if {$start_bit != $end_bit} {
        incr other
      }
      set reached($end_bit) 1
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < [lindex $worst 0]} {
        set worst [list $slack $start $end]
      }
    }
    if {$worst eq ""} {
      puts $report "voter $register copy $copy bits $bits untimed"
      continue
    }
    puts $report "voter $register copy $copy bits $bits reached [array size reached] other_bit $other\
      slack [format %.1f [lindex $worst 0]] from [lindex $worst 1] to [lindex $worst 2]"

    # Name the bits that no peer reaches
    foreach cell $targets {
      regexp $copy_pattern [get_full_name $cell] -> _ _ bit
      if {![info exists reached($bit)]} {
        puts $report "unreached $register copy $copy bit $bit [get_full_name $cell]"
      }
    }
    puts "voted paths: voters of $register copy $copy, [array size reached] of $bits bits reached,\
      worst [format %.1f [lindex $worst 0]] ps"
    report_checks -from $sources -to $targets -corner WC -path_delay max -fields {fanout cap slew} -digits 1 >> $voter_full
  }
}
close $report
