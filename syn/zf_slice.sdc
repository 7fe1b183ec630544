# Slice clock and port budgets

# The cell library gives times in picoseconds, so every value here is in ps
# (575 MHz is a period of 1739 ps).
set clock_period 1739
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Port budgets as shares of the period
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

set data_inputs [lsearch -all -inline -not -exact [all_inputs] $clock_port]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset has no buffer tree until placement, so its paths would only show the
# raw fan-out of one port. It is cut for synthesis and placement, and the
# layout takes the cut back before the clock tree is built, so that the
# routed reset paths are timed and repaired like any other input.
set_false_path -from [get_ports rst_n]
