source [file join [file dirname [info script]] input_hold.tcl]
input_hold_relief 0
