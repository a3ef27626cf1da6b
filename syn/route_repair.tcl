# Route again around the faults that the detailed route left. The router keeps every sound
# wire and reroutes only where a fault lies, so a route that stopped short of closing is
# finished here instead of by a new route from the guides. The count of the last call stands
# in the report that the final step reads.
set repair_rounds 2
for {set round 1} {$round <= $repair_rounds} {incr round} {
  set drc_file $::env(REPORTS_DIR)/5_route_drc_repair_$round.rpt
  detailed_route -output_drc $drc_file -droute_end_iter 64 -verbose 1
  set handle [open $drc_file]
  set violations [regexp -all -line {^violation type} [read $handle]]
  close $handle
  puts "route_repair: round $round left $violations violations"
  if {$violations == 0} {
    break
  }
}
