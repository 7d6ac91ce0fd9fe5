# Register file placement

# The register files have all their pins on one side edge. Left to the macro
# placer, two or more of them are set side by side with the pins of one facing
# the back of the next across a channel of about 2.6 um, where the router
# cannot fan out 210 pins. They are stacked in one column instead, with every
# pin edge facing open rows, and the other macros are placed around them.
set column_share_x 0.3
set column_share_y 0.4
set column_gap 2.7
set pin_side_keepout 5.0

set block [ord::get_db_block]

# Collect the register files
set regfiles {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend regfiles $inst
  }
}
set regfiles [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles]

if {[llength $regfiles] >= 2} {
  # Size the column
  set core [$block getCoreArea]
  set core_lx [ord::dbu_to_microns [$core xMin]]
  set core_ly [ord::dbu_to_microns [$core yMin]]
  set core_w [expr {[ord::dbu_to_microns [$core xMax]] - $core_lx}]
  set core_h [expr {[ord::dbu_to_microns [$core yMax]] - $core_ly}]
  set height 0.0
  foreach inst $regfiles {
    set height [expr {$height + [ord::dbu_to_microns [[$inst getMaster] getHeight]] + $column_gap}]
  }
  set height [expr {$height - $column_gap}]

  # Place the column, pins to the right
  set x [expr {$core_lx + $column_share_x * $core_w}]
  set y [expr {$core_ly + $column_share_y * $core_h - $height / 2.0}]
  if {$y < $core_ly + $column_gap} {
    set y [expr {$core_ly + $column_gap}]
  }
  foreach inst $regfiles {
    puts "macro_place: [$inst getName] at [format {%.3f %.3f} $x $y] MY"
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MY
    $inst setPlacementStatus FIRM
    set y [expr {$y + [ord::dbu_to_microns [[$inst getMaster] getHeight]] + $column_gap}]
  }

  # Keep cells off the pin edges
  foreach inst $regfiles {
    set box [$inst getBBox]
    set keepout [odb::dbBlockage_create $block [$box xMax] [$box yMin] \
      [expr {[$box xMax] + [ord::microns_to_dbu $pin_side_keepout]}] [$box yMax] $inst]
    $keepout setSoft
  }
}
