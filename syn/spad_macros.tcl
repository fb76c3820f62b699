# scratchpad macros in four channels, one per partition half, each bank's two macros facing
# each other across its channel
#
# The register file has every signal pin on metal 4 along one long edge. A macro in R0 has
# them on its left edge, one in MY on its right. Each channel has an MY column on its left and
# an R0 column on its right, so both pin edges face the cells between them, and the pairs of
# columns between channels stand back to back. Positions are snapped so that the pins lie on
# the metal 4 tracks (0.048 um pitch, 0.012 um offset) and between two metal 5 tracks. With a
# metal 5 track over the pins the router drops its vias onto them, and each via comes within
# spacing of the end of the macro's own metal 4 power strap beside the pin.

set channel_width 30.0
set column_gap 1.0
set row_gap 0.96
set bottom_band 12.0
set track_pitch 0.048
set r0_offset 0.024
set my_offset 0.040
set banks_per_channel 4

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_x [expr { double([$core xMin]) / $dbu }]
set core_y [expr { double([$core yMin]) / $dbu }]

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
if { [llength $macros] != 32 } {
  error "expected 32 scratchpad macros, found [llength $macros]"
}

foreach inst $macros {
  set name [$inst getName]
  if { ![regexp {g_part\\?\[(\d+)\\?\]\.g_bank\\?\[(\d+)\\?\].*g_half\\?\[(\d+)\\?\]} $name -> part bank half] } {
    error "cannot read partition, bank and half from $name"
  }
  set master [$inst getMaster]
  set width [expr { double([$master getWidth]) / $dbu }]
  set height [expr { double([$master getHeight]) / $dbu }]

  # channel and row of the bank, column by half
  set channel [expr { $part * 2 + $bank / $banks_per_channel }]
  set row [expr { $bank % $banks_per_channel }]
  set pair_x [expr { $core_x + $column_gap + $channel * (2 * $width + $channel_width + $column_gap) }]
  if { $half == 0 } {
    set orient MY
    set x [snap $pair_x $my_offset]
  } else {
    set orient R0
    set x [snap [expr { $pair_x + $width + $channel_width }] $r0_offset]
  }
  set y [snap [expr { $core_y + $bottom_band + $row * ($height + $row_gap) }] 0.0]

  $inst setOrient $orient
  $inst setLocation [expr { round($x * $dbu) }] [expr { round($y * $dbu) }]
  $inst setPlacementStatus FIRM
}
