# Times in ps, capacitance in fF (ASAP7 library units).

# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT CLOCK
# The fabric, memory controller and APB master clock their flops through trees with about
# the insertion delay of this block's own (300 to 600 ps), so the port budgets are given
# against a virtual clock with that latency. Against the ideal edge, every flop behind an
# input would need its whole tree latency in hold buffers. Until the tree is built, the
# real clock carries the same latency as an ideal network latency, which the propagated
# clock replaces from then on.
set port_latency 400
set_clock_latency $port_latency [get_clocks clk]
create_clock -name clk_port -period $clock_period
set_clock_latency -source $port_latency [get_clocks clk_port]
set_clock_uncertainty -setup 60 [get_clocks clk_port]
set_clock_uncertainty -hold 20 [get_clocks clk_port]

# The outputs are captured against a second virtual clock with less latency, because hold
# is checked at BC, where the receivers' trees are faster than the 400 ps above. Against
# 400 ps the outputs needed long hold padding at BC and lost up to 47 ps of it after
# routing. 250 ps is a chosen value. This block's own tree reaches its flops at up to
# 341 ps at BC, so the value takes the receivers' trees to be shallower than ours. At WC the
# lower latency only tightens the output setup check.
set port_latency_out 250
create_clock -name clk_port_out -period $clock_period
set_clock_latency -source $port_latency_out [get_clocks clk_port_out]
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

# The synchronized reset reaches every flop with a reset, and it is buffered only during
# placement. Its recovery and removal are left out until the clock tree is built, where
# syn/cts_reset.tcl removes this exception.
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]
