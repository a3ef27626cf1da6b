# CORE AND MACROS
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
puts $signoff "== core"
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
puts $signoff [format "core_area_um2 %.3f" [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts $signoff "macros $macros"
close $signoff

# SLACK BY CORNER
# Setup and hold at both corners. The failing lists give the total negative slack, one line
# for each endpoint.
set sections {
  {setup_wc max WC full}
  {setup_wc_failing max WC end}
  {hold_bc min BC full}
  {hold_bc_failing min BC end}
  {setup_bc max BC full}
  {setup_bc_failing max BC end}
  {hold_wc min WC full}
  {hold_wc_failing min WC end}
}
foreach section $sections {
  lassign $section name delay scene format
  set signoff [open $signoff_file a]
  puts $signoff "== $name"
  close $signoff
  if {$format eq "full"} {
    report_checks -path_delay $delay -scenes $scene -group_path_count 1 \
      -fields {slew cap fanout} -digits 1 >> $signoff_file
  } else {
    report_checks -path_delay $delay -scenes $scene -format end -slack_max 0 \
      -group_path_count 1000000 -digits 1 >> $signoff_file
  }
}

# PORT HOLD
# The worst hold paths at BC from the inputs and to the outputs, one line each, which name
# their ports.
set signoff [open $signoff_file a]
puts $signoff "== port_hold_in_bc"
close $signoff
report_checks -path_delay min -scenes BC -from [all_inputs -no_clocks] -endpoint_path_count 1 \
  -group_path_count 20 -format summary -digits 1 >> $signoff_file

set signoff [open $signoff_file a]
puts $signoff "== port_hold_out_bc"
close $signoff
report_checks -path_delay min -scenes BC -to [all_outputs] -group_path_count 20 \
  -format summary -digits 1 >> $signoff_file

# CLOCK TREE
# The earliest and latest insertion delay of the tree at BC, which the port clocks of the
# constraints follow.
set signoff [open $signoff_file a]
puts $signoff "== clock_tree_bc"
close $signoff
report_clock_latency -clocks [get_clocks clk] -scenes BC -digits 1 >> $signoff_file

# RESET RELEASE
set signoff [open $signoff_file a]
puts $signoff "== reset_release"
close $signoff
report_checks -path_delay min_max -to [get_pins -hierarchical */RESETN] -digits 1 >> $signoff_file

set signoff [open $signoff_file a]
puts $signoff "== area"
close $signoff
report_design_area >> $signoff_file
set signoff [open $signoff_file a]
puts $signoff "== cells"
close $signoff
report_cell_usage >> $signoff_file
