# Times in ps, capacitance in fF (ASAP7 library units).

# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT CLOCK
# Until the tree is built, the real clock carries an ideal network latency of about its
# WC insertion delay, which the propagated clock replaces from then on.
set_clock_latency 400 [get_clocks clk]

# The fabric, memory controller and APB master clock their flops through trees like our
# own, so the ports are timed against virtual clocks with the latency of such a tree.
# Setup at WC takes a sending clock at 400 ps and a receiving clock at 250 ps. The lower
# receiving latency only tightens the output check.
# Hold at BC must also hold for a neighbour whose tree matches ours, which can launch as
# early as our earliest flop and capture as late as our latest one. The hold latencies are
# therefore the extremes of our own tree at BC, from report_clock_latency in the final report
# of make pnr (section clock_tree_bc of 6_signoff.rpt). The layout report fails when the
# tree leaves them, and both must then be set again from its clock tree line, because the
# port clocks in turn shape the tree. Layouts gave rising edges at the flops from 199.1 ps to
# 374.1 ps at BC (release RTL, figures of 200 ps and 341 ps), from 193.1 ps to 374.1 ps and
# from 189.9 ps to 362.9 ps (figures of 190 ps and 390 ps), from 181.5 ps to 351.0 ps
# (version 1.2, figures of 180 ps and 390 ps), and on the larger core of version 1.3 from
# 163.3 ps to 359.3 ps (figures of 170 ps and 390 ps) and from 210.4 ps to 396.6 ps (figures
# of 150 ps and 390 ps). Each figure below is taken 10 ps or more outward from the extremes
# of all six, because the tree moves between runs.
set tree_earliest_bc 150
set tree_latest_bc 410

# Inputs launch at the early latency for hold and at the late one for setup.
create_clock -name clk_port -period $clock_period
set_clock_latency -source -early $tree_earliest_bc [get_clocks clk_port]
set_clock_latency -source -late 400 [get_clocks clk_port]
set_clock_uncertainty -setup 60 [get_clocks clk_port]
set_clock_uncertainty -hold 20 [get_clocks clk_port]

# Outputs are captured at the late latency for hold and at the early one for setup.
create_clock -name clk_port_out -period $clock_period
set_clock_latency -source -early 250 [get_clocks clk_port_out]
set_clock_latency -source -late $tree_latest_bc [get_clocks clk_port_out]
set_clock_uncertainty -setup 60 [get_clocks clk_port_out]
set_clock_uncertainty -hold 20 [get_clocks clk_port_out]

# PORT BUDGETS
# The fabric, memory controller and APB master take about 30% of the period on their side
# of every port.
set io_max [expr {0.3 * $clock_period}]
set io_min 40
set_input_delay -clock clk_port -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk_port -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk_port_out -max $io_max [all_outputs]
set_output_delay -clock clk_port_out -min [expr {-$io_min}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# EXCEPTIONS
# The reset is asserted asynchronously, so the path from the port is not timed. Its release
# comes from the reset synchronizer and is timed as recovery and removal on every flop.
set_false_path -from [get_ports rst_ni]

# The region power acknowledge is asynchronous and enters through two-flop synchronizers.
set_false_path -from [get_ports pd_ack_i*]

# The slice number is tied off by the integrator and never changes.
set_false_path -from [get_ports slice_id_i*]

# The synchronized reset reaches every flop with a reset, and it is buffered only during
# placement. Its recovery and removal are left out until the clock tree is built, where
# syn/cts_reset.tcl removes this exception.
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]
