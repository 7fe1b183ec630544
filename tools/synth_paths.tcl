# Named paths of a synthesized netlist
#
# gatesyn tools/synth_paths.tcl NETLIST TOP SDC REPORT QUERIES LIBERTY..
# QUERIES is a file with one query a line: a label, then the start and end
# patterns (a dash for any), for example "table_compare inputs u_up_port.u_table.*".

lassign $argv netlist top sdc_file report_file query_file
set liberty_files [lrange $argv 5 end]

# Read libraries, netlist and constraints
puts "paths: reading $netlist"
read_liberty {*}$liberty_files
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc_file

# Report the worst path of each query
set handle [open $query_file]
set queries [split [read $handle] "\n"]
close $handle
file delete $report_file
foreach query $queries {
  set query [string trim $query]
  if {$query eq "" || [string index $query 0] eq "#"} continue
  lassign $query label from to
  set options {}
  if {$from eq "inputs"} {
    lappend options -from [all_inputs]
  } elseif {$from ne "-"} {
    lappend options -from [get_cells $from]
  }
  if {$to ne "-"} { lappend options -to [get_cells $to] }
  puts "paths: $label"
  set handle [open $report_file a]
  puts $handle "== $label (from $from to $to)"
  close $handle
  if {[catch {report_checks -path_count 3 -format end {*}$options >> $report_file} message]} {
    puts "paths: $label failed: $message"
  }
  if {[catch {report_checks -path_count 1 {*}$options >> $report_file} message]} {
    puts "paths: $label failed: $message"
  }
}
puts "paths: done"
