# Times in ps, capacitance in fF (ASAP7 library units).

# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT BUDGETS
# The fabric, memory controller and APB master take about 30% of the period on their side
# of every port.
set io_max [expr {0.3 * $clock_period}]
set io_min 40
set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# EXCEPTIONS
# The reset is asserted asynchronously and released through the reset synchronizer, whose
# output also reaches flops only through their asynchronous pins, so it is not timed as
# data. Resets are unbuffered before placement.
set_false_path -from [get_ports rst_ni]
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# The region power acknowledge is asynchronous and enters through two-flop synchronizers.
set_false_path -from [get_ports pd_ack_i*]

# The slice number is tied off by the integrator and never changes.
set_false_path -from [get_ports slice_id_i*]
