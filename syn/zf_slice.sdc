# Slice clock and port budgets

# The cell library gives times in picoseconds, so every value here is in ps
# (575 MHz is a period of 1739 ps).
set clock_period 1739
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $clock_period $clock_port
} else {
  # A block laid out alone without registers is timed port to port against
  # the slice clock
  create_clock -name clk -period $clock_period
}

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
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
