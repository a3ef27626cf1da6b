# The reset tree is buffered by now, so recovery and removal are timed from the clock tree on.
unset_path_exceptions -to [get_pins -hierarchical {*/RESETN */SETN}]

source [file join [file dirname [info script]] input_hold.tcl]
input_hold_relief 1
