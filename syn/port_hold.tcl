# OUTPUT HOLD
# Paths to the outputs carry long hold padding close to the ports, and no hold repair
# follows detailed routing. In one run a path from an input to an output lost 12 ps of hold
# slack at BC between the global-route estimate and the extracted wires, and an earlier
# run lost up to 47 ps at the outputs. These paths are therefore repaired here once more
# with 60 ps more in hand than the rest, by a hold uncertainty towards the output clock of
# 80 ps in place of the 20 ps of the constraints.
# The input relief that the hook before global routing turned on (input_hold.tcl) stays on
# through this repair, because repair_timing cannot be held to the output endpoints and
# would otherwise pad the input paths to the full margin. A path from an input to an
# output sees both changes, so it keeps the margin of the flow over the constraints.
source [file join [file dirname [info script]] input_hold.tcl]

set output_hold_uncertainty 80
set output_pairs {{clk clk_port_out} {clk_port clk_port_out}}
foreach pair $output_pairs {
  lassign $pair from to
  set_clock_uncertainty -from [get_clocks $from] -to [get_clocks $to] -hold $output_hold_uncertainty
}

estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose

# Constraints as written from here on, for the reports below and the stage's SDC
foreach pair $output_pairs {
  lassign $pair from to
  unset_clock_uncertainty -from [get_clocks $from] -to [get_clocks $to] -hold
}
input_hold_relief 0

# REROUTE
# Legalize the new buffers and route their nets, as the flow does after its own repair.
global_route -start_incremental
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide

# Port hold and setup on the global routes, to set against the final report
report_checks -path_delay min -scenes BC -from [all_inputs -no_clocks] -endpoint_path_count 1 \
  -group_path_count 5 -format summary -digits 1
report_checks -path_delay min -scenes BC -to [all_outputs] -group_path_count 5 \
  -format summary -digits 1
report_checks -path_delay max -scenes WC -group_path_count 5 -format summary -digits 1
