# Repair of a finished detailed route in place: load the routed design, route again around
# its faults and write it back, for the flow's last stages to run on.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_2_route.odb 5_1_grt.sdc
set_propagated_clock [all_clocks]
source $::env(SYN_DIR)/route_repair.tcl
check_antennas -report_file $::env(REPORTS_DIR)/drt_antennas_repair.log
orfs_write_db $::env(RESULTS_DIR)/5_2_route.odb
