# Floorplan sized from the macro columns

source [file join [file dirname [info script]] data_pins_only.tcl]
source [file join [file dirname [info script]] macro_columns.tcl]
macro_columns_floorplan
