# Register-file macros in back-to-back pairs

# Each macro has all its pins on one edge. Pair the macros so that every pair
# shows its pins on its two outer edges, and keep a routing channel between
# pairs and rows; pin edges that face each other across a 2 um halo leave the
# router no room to reach the pins.
set channel 10.0
set pair_gap 2.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
  [lmap inst [$block getInsts] { expr { [[$inst getMaster] isBlock] ? $inst : [continue] } }]]

if { [llength $macros] > 0 } {
  # Size the grid from the largest macro and the core
  set width 0.0
  set height 0.0
  foreach inst $macros {
    set width [expr { max($width, double([[$inst getMaster] getWidth]) / $dbu) }]
    set height [expr { max($height, double([[$inst getMaster] getHeight]) / $dbu) }]
  }
  set core [$block getCoreArea]
  set core_x [expr { double([$core xMin]) / $dbu }]
  set core_y [expr { double([$core yMin]) / $dbu }]
  set core_width [expr { double([$core dx]) / $dbu }]
  set core_height [expr { double([$core dy]) / $dbu }]
  set pair_width [expr { 2 * $width + $pair_gap }]
  set pairs [expr { ([llength $macros] + 1) / 2 }]
  set columns [expr { max(1, int(($core_width - $channel) / ($pair_width + $channel))) }]
  set rows [expr { ($pairs + $columns - 1) / $columns }]
  if { $rows * ($height + $channel) + $channel > $core_height } {
    error "macro_place: $pairs macro pairs in $columns columns do not fit a core $core_height um high"
  }
  puts "macro_place: [llength $macros] macros in $rows rows of up to $columns pairs"

  # Place each pair from the lower left corner of the core, pins facing outward
  set index 0
  foreach inst $macros {
    set pair [expr { $index / 2 }]
    set column [expr { $pair % $columns }]
    set row [expr { $pair / $columns }]
    set x [expr { $core_x + $channel + $column * ($pair_width + $channel) }]
    set y [expr { $core_y + $channel + $row * ($height + $channel) }]
    if { $index % 2 == 0 } {
      set orientation R0
    } else {
      set orientation MY
      set x [expr { $x + $width + $pair_gap }]
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
    $inst setPlacementStatus FIRM
    incr index
  }
}
