# Sign-off figures of the routed unit

set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Worst slack and total negative slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    set total 0.0
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path_end $ends {
      set slack [get_property $path_end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
      }
    }
    if { $worst eq "" } {
      puts $signoff_file "slack $corner $check none"
    } else {
      puts $signoff_file [format "slack %s %s worst %.1f total %.1f endpoints %d" \
        $corner $check $worst $total [llength $ends]]
    }
  }
}

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $signoff_file "nets signal $signal_nets unrouted $unrouted"

# Count cells and their area, fillers and taps left out
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set hold_buffers 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] eq "CORE_WELLTAP" } {
    continue
  }
  if { [$master getType] eq "BLOCK" } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]

  # Hold repair names its buffers holdN
  if { [regexp {^hold[0-9]+$} [$inst getName]] } {
    incr hold_buffers
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $signoff_file [format "cells %d macros %d area %.1f core %.1f" $cells $macros $area $core_area]
puts $signoff_file "hold buffers $hold_buffers"
close $signoff_file
