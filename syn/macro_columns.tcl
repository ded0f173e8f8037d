# Register-file macros in columns

# Find the block and its macros
proc macro_columns_setup { } {
  upvar 1 block block dbu dbu macros macros
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set macros {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
      lappend macros $inst
    }
  }
}

# Outline, pin edge and signal pins of one master
proc macro_columns_master { master } {
  set pins 0
  set pin_x {}
  set pin_level 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      continue
    }
    incr pins
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        lappend pin_x [$box xMin] [$box xMax]
        set pin_level [expr { max($pin_level, [[$box getTechLayer] getRoutingLevel]) }]
      }
    }
  }
  set width [$master getWidth]
  set left [expr { [tcl::mathfunc::max {*}$pin_x] < $width / 2 }]
  set right [expr { [tcl::mathfunc::min {*}$pin_x] > $width / 2 }]
  if { !$left && !$right } {
    error "macro_columns: [$master getName] has pins on both long edges"
  }
  set pin_width [expr { [tcl::mathfunc::max {*}$pin_x] - [tcl::mathfunc::min {*}$pin_x] }]
  return [dict create width $width height [$master getHeight] pins $pins \
    orientation [expr { $left ? "R0" : "MY" }] pin_level $pin_level pin_width $pin_width]
}

# Column and row of each macro from the RAM wrapper's tile names, one column
# for each 64-bit slice with its address rows stacked
proc macro_columns_grid { macros } {
  set grid {}
  set index 0
  foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
    if { [regexp {g_row\\?\[(\d+)\\?\]\.g_col\\?\[(\d+)\\?\]} [$inst getName] -> row column] } {
      dict set grid $inst [list $column $row]
    } else {
      dict set grid $inst [list $index 0]
    }
    incr index
  }
  return $grid
}

# Column geometry in database units. Every pin edge faces left into a channel of
# its own, and the cells that the channels do not take get a band above the
# columns.
proc macro_columns_geometry { macros } {
  set tech [ord::get_db_tech]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set shape [macro_columns_master [[lindex $macros 0] getMaster]]
  foreach inst $macros {
    if { [[$inst getMaster] getName] ne [[[lindex $macros 0] getMaster] getName] } {
      error "macro_columns: the macros are not all one master"
    }
  }
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set halo_x [expr { round($halo_x * $dbu) }]
  set halo_y [expr { round($halo_y * $dbu) }]

  # Give every signal pin of an edge its own track on the vertical layer above
  # the pins, so the channel holds the escape of the whole edge
  set escape_layer [$tech findRoutingLayer [expr { [dict get $shape pin_level] + 1 }]]
  if { [$escape_layer getDirection] ne "VERTICAL" } {
    set escape_layer [$tech findRoutingLayer [expr { [dict get $shape pin_level] + 2 }]]
  }
  set channel [expr { [dict get $shape pins] * [$escape_layer getPitch] }]

  set grid [macro_columns_grid $macros]
  set columns 0
  set rows 0
  foreach {inst place} $grid {
    set columns [expr { max($columns, [lindex $place 0] + 1) }]
    set rows [expr { max($rows, [lindex $place 1] + 1) }]
  }
  set pitch_x [expr { $channel + 2 * $halo_x + [dict get $shape width] }]
  set pitch_y [expr { [dict get $shape height] + 2 * $halo_y }]
  return [dict merge $shape [dict create halo_x $halo_x halo_y $halo_y channel $channel \
    escape_layer $escape_layer grid $grid columns $columns rows $rows \
    pitch_x $pitch_x pitch_y $pitch_y \
    array_width [expr { $columns * $pitch_x }] array_height [expr { $rows * $pitch_y }]]]
}

# Die and core from the macros, their channels and the standard cells
proc macro_columns_floorplan { } {
  macro_columns_setup
  if { [llength $macros] == 0 } {
    return
  }
  set geometry [macro_columns_geometry $macros]

  # Find the row height and site width
  set site ""
  foreach lib [[ord::get_db] getLibs] {
    foreach candidate [$lib getSites] {
      if { [$candidate getName] eq $::env(PLACE_SITE) } {
        set site $candidate
      }
    }
  }
  if { $site eq "" } {
    error "macro_columns: no site $::env(PLACE_SITE)"
  }
  set site_width [$site getWidth]
  set row_height [$site getHeight]

  # Size the band for the standard cells at the core utilization
  set cell_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { ![$master isBlock] } {
      set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] }]
    }
  }
  set width [dict get $geometry array_width]
  set band [expr { $cell_area / ($::env(CORE_UTILIZATION) / 100.0) / $width }]
  set height [expr { [dict get $geometry array_height] + $band }]

  # Round the core to whole sites and rows, and the margin to whole rows
  set width [expr { int(ceil(double($width) / $site_width)) * $site_width }]
  set height [expr { int(ceil(double($height) / $row_height)) * $row_height }]
  set margin [expr { int(ceil($::env(CORE_MARGIN) * $dbu / $row_height)) * $row_height }]
  set to_um [expr { 1.0 / $dbu }]
  set core_x1 [expr { ($margin + $width) * $to_um }]
  set core_y1 [expr { ($margin + $height) * $to_um }]
  set die_x1 [expr { (2 * $margin + $width) * $to_um }]
  set die_y1 [expr { (2 * $margin + $height) * $to_um }]
  set ::env(CORE_AREA) [format "%.3f %.3f %.3f %.3f" [expr { $margin * $to_um }] [expr { $margin * $to_um }] $core_x1 $core_y1]
  set ::env(DIE_AREA) [format "0 0 %.3f %.3f" $die_x1 $die_y1]
  unset -nocomplain ::env(CORE_UTILIZATION)

  puts [format "macro_columns: %d macros in %d columns of %d, channels %.3f um for %d pins on %s" \
    [llength $macros] [dict get $geometry columns] [dict get $geometry rows] \
    [expr { [dict get $geometry channel] * $to_um }] [dict get $geometry pins] \
    [[dict get $geometry escape_layer] getName]]
  puts [format "macro_columns: %.0f um2 of cells, band %.1f um, die %.3f x %.3f um" \
    [expr { $cell_area * $to_um * $to_um }] [expr { $band * $to_um }] $die_x1 $die_y1]
}

# Pin edge against the track patterns of the layers above and below the pins
proc macro_columns_edge_fits { edge upper lower reach } {
  lassign $upper upper_origin upper_count upper_pitch
  lassign $lower lower_origin lower_count lower_pitch
  set upper_offset [expr { ($edge - $upper_origin) % $upper_pitch }]
  set lower_offset [expr { ($edge - $lower_origin) % $lower_pitch }]
  return [expr { $upper_offset == $upper_pitch / 2 && $lower_offset != 0 \
    && $lower_pitch - $lower_offset >= $reach }]
}

# Place the macros, pin edges facing their channels
proc macro_columns_place { } {
  macro_columns_setup
  if { [llength $macros] == 0 } {
    return
  }
  set geometry [macro_columns_geometry $macros]
  set core [$block getCoreArea]
  set tech [ord::get_db_tech]
  set upper [[$block findTrackGrid [dict get $geometry escape_layer]] getGridPatternX 0]
  set lower [[$block findTrackGrid \
    [$tech findRoutingLayer [expr { [dict get $geometry pin_level] - 1 }]]] getGridPatternX 0]
  set reach [expr { [dict get $geometry pin_width] / 2 }]

  # Put each pin edge half a pitch off the tracks of the layer above the pins,
  # and where no track of the layer below crosses the pins' outer half. Other
  # offsets draw the router's vias onto the pins, where their enclosure comes
  # within spacing of the macro's own power rails on the pin layer, at 200 to
  # 400 router DRC violations a macro.
  set halo_x [dict get $geometry halo_x]
  set halo_y [dict get $geometry halo_y]
  foreach {inst place} [dict get $geometry grid] {
    lassign $place column row
    set edge [expr { [$core xMin] + $column * [dict get $geometry pitch_x] \
      + [dict get $geometry channel] + $halo_x }]
    set start $edge
    while { ![macro_columns_edge_fits $edge $upper $lower $reach] } {
      incr edge
      if { $edge - $start > [lindex $upper 2] * [lindex $lower 2] } {
        error "macro_columns: no pin edge fits the tracks after $start"
      }
    }
    set y [expr { [$core yMin] + $halo_y + $row * [dict get $geometry pitch_y] }]
    place_macro -macro_name [$inst getName] -location [list [expr { double($edge) / $dbu }] \
      [expr { double($y) / $dbu }]] -orientation [dict get $geometry orientation]
    $inst setPlacementStatus FIRM

    # Refuse a macro moved off its pin edge
    set placed [[$inst getBBox] xMin]
    if { $placed != $edge } {
      error "macro_columns: [$inst getName] placed with its pin edge at $placed, not $edge"
    }
  }
  puts "macro_columns: [llength $macros] macros placed"
}
