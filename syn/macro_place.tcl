# Register file placement

# The register files have all their pins on one side edge. With a 2 um halo
# the macro placer set those of the small-build decoder side by side, two of
# them with their pins facing the back of the next across a channel of
# 2.6 um, where the router could not fan out their 210 pins. They are stacked
# in columns instead, with every pin edge facing the rows, and the other
# macros are placed around them. A unit whose register files do not fit in
# one column of the core gets as many columns as it needs, each with a channel
# of standard cells on its pin side. A lone register file is placed the same
# way, because the macro placer set that of the large-build host port 10 um
# from the left edge of the core, with its pins facing that edge, and the
# router left 247 violations at those pins.

# Column position, as shares of the core, and spacing in um
set column_share_x 0.3
set column_share_y 0.4
set column_gap 2.7
set column_channel 30.0
set pin_side_keepout 5.0

# The pin edge of each column lies this far left of a track of M3, so that
# the via on that track covers the pin and its M4 end stays out of the macro
set pin_track_offset 0.008

set block [ord::get_db_block]

# Collect the register files
set regfiles {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend regfiles $inst
  }
}
set regfiles [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles]

if {[llength $regfiles] > 0} {
  # Measure the core and the stack
  set core [$block getCoreArea]
  set core_lx [ord::dbu_to_microns [$core xMin]]
  set core_ly [ord::dbu_to_microns [$core yMin]]
  set core_w [expr {[ord::dbu_to_microns [$core xMax]] - $core_lx}]
  set core_h [expr {[ord::dbu_to_microns [$core yMax]] - $core_ly}]
  set pitch_y 0.0
  set width 0.0
  foreach inst $regfiles {
    set master [$inst getMaster]
    set pitch_y [expr {max($pitch_y, [ord::dbu_to_microns [$master getHeight]] + $column_gap)}]
    set width [expr {max($width, [ord::dbu_to_microns [$master getWidth]])}]
  }

  # Split the stack into columns that fit the core height
  set per_column [expr {int(floor(($core_h - $column_gap) / $pitch_y))}]
  if {$per_column < 1} {
    error "macro_place: a register file is taller than the core"
  }
  set columns [expr {int(ceil(double([llength $regfiles]) / $per_column))}]
  set per_column [expr {int(ceil(double([llength $regfiles]) / $columns))}]
  set height [expr {$per_column * $pitch_y - $column_gap}]

  # Find the track grid of M3
  set tracks [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer M3]]
  if {$tracks eq "NULL" || [$tracks getNumGridPatternsX] < 1} {
    error "macro_place: no track grid on M3"
  }
  lassign [$tracks getGridPatternX 0] track_origin track_count track_step

  # Space the columns by a whole number of tracks
  set pitch_x [expr {$width + $pin_side_keepout + $column_channel}]
  set pitch_x [ord::dbu_to_microns [expr {int(ceil(double([ord::microns_to_dbu $pitch_x]) / $track_step)) * $track_step}]]

  # Start the columns left of the share point where they would pass the core
  set x0 [expr {$core_lx + $column_share_x * $core_w}]
  set right [expr {$x0 + ($columns - 1) * $pitch_x + $width + $pin_side_keepout}]
  if {$right > $core_lx + $core_w - $column_gap} {
    set x0 [expr {$x0 - ($right - ($core_lx + $core_w - $column_gap))}]
  }

  # Move the columns left onto the track grid
  set edge [expr {[ord::microns_to_dbu [expr {$x0 + $width}]] - $track_origin \
    + [ord::microns_to_dbu $pin_track_offset]}]
  set x0 [expr {$x0 - [ord::dbu_to_microns [expr {$edge % $track_step}]]}]
  if {$x0 < $core_lx + $column_gap} {
    error "macro_place: $columns columns of register files do not fit the core width"
  }
  set y0 [expr {$core_ly + $column_share_y * $core_h - $height / 2.0}]
  set y0 [expr {max($y0, $core_ly + $column_gap)}]
  set y0 [expr {min($y0, $core_ly + $core_h - $column_gap - $height)}]
  puts "macro_place: [llength $regfiles] register files in $columns columns of up to $per_column"

  # Place each column, pins to the right
  set index 0
  foreach inst $regfiles {
    set column [expr {$index / $per_column}]
    set row [expr {$index % $per_column}]
    set x [expr {$x0 + $column * $pitch_x}]
    set y [expr {$y0 + $row * $pitch_y}]
    puts "macro_place: [$inst getName] at [format {%.3f %.3f} $x $y] MY"
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
    $inst setPlacementStatus FIRM
    incr index
  }

  # Keep cells off the pin edges
  foreach inst $regfiles {
    set box [$inst getBBox]
    set keepout [odb::dbBlockage_create $block [$box xMax] [$box yMin] \
      [expr {[$box xMax] + [ord::microns_to_dbu $pin_side_keepout]}] [$box yMax] $inst]
    $keepout setSoft
  }
}
