# Reset timing from the clock tree on

# Take back the false path of the constraints. Repair after placement has
# built the reset's buffer tree, so from here on its paths are timed and
# repaired like any other input. A block without a reset port has nothing
# to take back.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
  puts "time_reset: paths from rst_n are timed"
} else {
  puts "time_reset: no rst_n port"
}
