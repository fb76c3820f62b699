# read buffer macros at the two sides of the core, pin edges facing the cells between them
#
# Column 0 is turned MY at the left side and column 1 stays R0 at the right side, both halfway
# up. Positions are snapped so that the pins lie on the metal 4 tracks (0.048 um pitch, 0.012 um
# offset) and halfway between two metal 5 tracks. With a metal 5 track over the pins the router
# drops its vias onto them, within spacing of the end of the macro's own metal 4 power strap.

set track_pitch 0.048
set r0_offset 0.024
set my_offset 0.040
set back_gap 1.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x_min [expr { double([$core xMin]) / $dbu }]
set core_x_max [expr { double([$core xMax]) / $dbu }]
set core_y_min [expr { double([$core yMin]) / $dbu }]
set core_y_max [expr { double([$core yMax]) / $dbu }]
lassign $::env(MACRO_PLACE_HALO) halo_side halo_end

proc snap { value offset } {
  global track_pitch
  return [expr { round(($value - $offset) / $track_pitch) * $track_pitch + $offset }]
}

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros $inst
  }
}
if { [llength $macros] != 2 } {
  error "expected 2 read buffer macros, found [llength $macros]"
}

foreach inst $macros {
  set name [$inst getName]
  if { ![regexp {g_row\\?\[0\\?\]\.g_column\\?\[(\d+)\\?\]} $name -> column] || $column > 1 } {
    error "cannot read the column of $name"
  }
  set master [$inst getMaster]
  set width [expr { double([$master getWidth]) / $dbu }]
  set height [expr { double([$master getHeight]) / $dbu }]

  # side by column, pins towards the middle
  if { $column == 0 } {
    set orient MY
    set x [snap [expr { $core_x_min + $back_gap }] $my_offset]
    set halo [list 0 $halo_end $halo_side $halo_end]
  } else {
    set orient R0
    set x [snap [expr { $core_x_max - $back_gap - $width }] $r0_offset]
    set halo [list $halo_side $halo_end 0 $halo_end]
  }
  set y [snap [expr { ($core_y_min + $core_y_max - $height) / 2 }] 0.0]

  $inst setOrient $orient
  $inst setLocation [expr { round($x * $dbu) }] [expr { round($y * $dbu) }]
  $inst setPlacementStatus FIRM

  # The macro placer skips fixed macros and makes no halo for them, so the halo of
  # MACRO_PLACE_HALO is added here as a soft blockage on the pin side and above and below.
  lassign $halo left below right above
  set x_min [expr { max($x - $left, $core_x_min) }]
  set y_min [expr { max($y - $below, $core_y_min) }]
  set x_max [expr { min($x + $width + $right, $core_x_max) }]
  set y_max [expr { min($y + $height + $above, $core_y_max) }]
  set blockage [odb::dbBlockage_create $block [expr { round($x_min * $dbu) }] \
    [expr { round($y_min * $dbu) }] [expr { round($x_max * $dbu) }] [expr { round($y_max * $dbu) }] $inst]
  $blockage setSoft
}
