# Reset timing from the clock tree on

# Take back the false path of the constraints. Repair after placement has
# built the reset's buffer tree, so from here on its paths are timed and
# repaired like any other input.
unset_path_exceptions -from [get_ports rst_n]
puts "time_reset: paths from rst_n are timed"
