# Macros in columns behind their channels

source [file join [file dirname [info script]] macro_columns.tcl]
macro_columns_place
