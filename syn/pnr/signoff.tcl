# Sign-off figures of the routed slice

set signoff_file [file join $::env(REPORTS_DIR) signoff.rpt]
set signoff [open $signoff_file w]
set block [ord::get_db_block]

# Count instances and macros
set instance_count 0
set macro_count 0
foreach inst [$block getInsts] {
  incr instance_count
  if {[[$inst getMaster] isBlock]} { incr macro_count }
}
puts $signoff "instances $instance_count"
puts $signoff "macros $macro_count"

# Count signal nets with two or more pins and no wire
set unrouted_count 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
    if {$unrouted_count <= 20} { puts "signoff: unrouted net [$net getName]" }
  }
}
puts $signoff "nets_unrouted $unrouted_count"

# Worst slack and failing ends of each corner and side
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $worst] == 0} {
      puts $signoff "corner $corner $side worst_slack none failing_ends 0"
      continue
    }
    set worst_slack [get_property [lindex $worst 0] slack]
    foreach path [lrange $worst 1 end] {
      set slack [get_property $path slack]
      if {$slack < $worst_slack} { set worst_slack $slack }
    }
    # Count the ends with negative slack, a slack of exactly zero meets
    set failing_count 0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      if {[get_property $path slack] < 0} { incr failing_count }
    }
    puts $signoff [format "corner %s %s worst_slack %.3f failing_ends %d" \
      $corner $side $worst_slack $failing_count]
  }
}

# List ports without a min or max delay, and untimed ends
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > [file join $::env(REPORTS_DIR) signoff_setup.rpt]

close $signoff
puts "signoff: figures in $signoff_file"
