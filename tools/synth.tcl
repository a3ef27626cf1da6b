# Usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR [keep]
# Liberty files come from SYNTH_LIBS (standard cells first, because the first file sets the
# time unit) and SYNTH_MACRO_LIBS, cells to avoid from SYNTH_DONT_USE. SYNTH_UNITS names the
# modules whose borders are kept for the equivalence check.

lassign $argv top file_list sdc_file out_dir purpose
if {$out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR"
  exit 2
}
foreach name {SYNTH_LIBS SYNTH_MACRO_LIBS SYNTH_DONT_USE} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
}
file mkdir $out_dir

# FILE LIST
# Reads -f and -F lists (-F paths count from the list's folder), +incdir+, // comments and
# ${NAME} from the environment.
proc read_list {list_file relative sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [expr {$relative ? [file dirname $list_file] : "."}]
  set handle [open $list_file]
  set words [regsub -all -line {//.*$} [read $handle] ""]
  close $handle
  foreach name [regexp -all -inline {\$\{\w+\}} $words] {
    set variable [string range $name 2 end-1]
    if {![info exists ::env($variable)]} {
      puts stderr "synth.tcl: $list_file uses $name, which is not set"
      exit 2
    }
    set words [string map [list $name $::env($variable)] $words]
  }
  set words [regexp -all -inline {\S+} $words]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      set nested [file join $base [lindex $words $index]]
      read_list $nested [expr {$word eq "-F"}] sources includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes [file join $base $dir] }
      }
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
set includes {}
read_list $file_list 1 sources includes

# LIBRARIES
read_liberty -dont_use $::env(SYNTH_DONT_USE) {*}$::env(SYNTH_LIBS)
read_liberty {*}$::env(SYNTH_MACRO_LIBS)

# DESIGN
# Registers keep their polarity so that the equivalence check can pair them.
set_design_rules -same_polarity
set_reset_inputs rst_ni

# UNITS
# Each unit keeps the ports of its text and no logic crosses its border, so that the
# equivalence check can prove it alone with its neighbours as black boxes. The units are
# built where they stand, with the times of the whole design.
set units {}
if {[info exists ::env(SYNTH_UNITS)]} {
  set units [string trim $::env(SYNTH_UNITS)]
}
if {$units ne ""} {
  set_keep_hierarchy -in_place {*}$units
}
set read_options [list -top $top]
foreach dir $includes { lappend read_options -include $dir }
read_rtl {*}$read_options {*}$sources
link_design $top
read_sdc $sdc_file

# The reference of each unit comes from the linked RTL with the units kept, because a black
# box can take no type parameter and the units take their structs as type parameters.
if {$units ne ""} {
  write_elaborated_rtl -keep_hier $out_dir/$top.units_rtl.v
}

# gatesyn keeps no margin of its own and trades every picosecond that its estimate spares
# for area, so the paths that this script reports land up to some 100 ps either side of
# the clock. A late derate during the build leaves room for that spread, and the reports
# below time the netlist with the constraints as written.
set late_derate [expr {[info exists ::env(SYNTH_LATE_DERATE)] ? $::env(SYNTH_LATE_DERATE) : 1.08}]
set_timing_derate -late $late_derate
synthesize -stages $out_dir/stages
unset_timing_derate

# RESULTS
# The layout and the gate-level runs read the flat netlist. With units, the same netlist is
# also written with its hierarchy, which the equivalence check proves unit by unit.
if {$units ne ""} {
  write_netlist -flat -paths $out_dir/$top.v
  write_verilog $out_dir/$top.units.v
} else {
  write_verilog $out_dir/$top.v
}
report_memories > $out_dir/memories.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_checks -path_delay max -group_path_count 5 > $out_dir/setup.rpt
report_checks -path_delay min -group_path_count 5 > $out_dir/hold.rpt
report_checks -path_delay max -group_path_count 5000 -slack_max 0 -format end > $out_dir/failing.rpt

# The worst path into each instance of the top level, in one file per instance. Cells of a
# kept unit are named with a slash after the instance, others with a dot.
set instances {}
foreach cell [get_cells *] {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} [get_full_name $cell] -> instance]
      && [lsearch -exact $instances $instance] < 0} {
    lappend instances $instance
  }
}
foreach instance $instances {
  report_checks -path_delay max -to [get_cells -regexp "${instance}\[./\].*"] \
    > $out_dir/setup_$instance.rpt
}

# The worst paths that start at an input port, whose budget is set by the input delays.
report_checks -path_delay max -from [all_inputs] -group_path_count 5 > $out_dir/inputs.rpt

report_wns -max > $out_dir/slack.rpt
report_tns -max >> $out_dir/slack.rpt
report_wns -min >> $out_dir/slack.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
report_design_area
report_wns -max
report_wns -min

# Under keep a negative slack is reported only, for a netlist that is signed off after
# routing, where the port and reset buffers that this estimate lacks are in place.
if {[worst_slack -max] < 0 && $purpose ne "keep"} {
  puts "synth: setup slack is negative, see $out_dir/setup.rpt"
  exit 1
}
