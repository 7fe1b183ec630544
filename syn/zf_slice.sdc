# Slice timing at 575 MHz

# Times are in picoseconds, the unit of the ASAP7 libraries
set period 1739
create_clock -name clk -period $period [get_ports clk]

# Give the neighbours of every data pin a fifth of the cycle
set_input_delay [expr {$period * 0.2}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$period * 0.2}] -clock clk [all_outputs]

# Leave the reset tree to placement, which buffers it
set_false_path -from [get_ports rst_n]
