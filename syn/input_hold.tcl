# INPUT HOLD RELIEF
# Paths from the inputs gain hold slack at BC between the estimates that the repairs after
# the clock tree and after global routing use and the extracted wires (85.3 ps to 157.8 ps
# for the worst in one run, and 94.7 ps left over a margin of 40 ps in another). The padding
# that these repairs give them also delays the long paths behind the same ports, which then
# missed setup at WC by up to 79.9 ps (s_axi_arlen_i and s_axi_araddr_i into the ingress).
# Every hold repair therefore sees every input 60 ps later than the constraints give. The
# relief is on from the hook before the clock tree (cts_reset.tcl) to the hook after it
# (cts_done.tcl), and from the hook before global routing (grt_start.tcl) to the end of the
# output repair in the hook after it (port_hold.tcl). The SDC of each stage and the final
# report have the constraints as written, whose minimum input delay is 40 ps
# (cf_slice_layout.sdc).
proc input_hold_relief {on} {
  set input_min_delay 40
  set relief 60
  set delay [expr {$on ? $input_min_delay + $relief : $input_min_delay}]
  set_input_delay -clock [get_clocks clk_port] -min $delay [all_inputs -no_clocks]
}
