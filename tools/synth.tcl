# Slice synthesis at the slow ASAP7 corner

lassign $argv top list_file sdc_file out_dir threads

set platform $::env(FLOW_HOME)/platforms/asap7

# Gather sources and defines of a file list, with nested lists
proc read_list {path files_var defines_var} {
  upvar $files_var files
  upvar $defines_var defines
  set channel [open $path]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "+define+*" $line]} {
      foreach define [lrange [split $line +] 2 end] {
        lappend defines -define $define
      }
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]] files defines
    } else {
      lappend files $line
    }
  }
}

# Read the standard cells ahead of the macros, since the first library sets the units
foreach group {SEQ INVBUF SIMPLE AO OA} {
  foreach library [lsort [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] {
    read_liberty $library
  }
}
foreach library [lsort [glob $platform/lib/NLDM/fakeram*.lib $platform/lib/NLDM/fakeregfile*.lib]] {
  read_liberty $library
}

set files {}
set defines {}
read_list $list_file files defines
puts "synth: $top from $list_file, [llength $files] files, defines [lrange $defines 1 end]"
read_rtl -top $top {*}$defines {*}$files

# Build the flop arrays above the default limit as they are, and list them in the log, because
# several queues of the design hold more than 4,096 bits
set_memory_limit 65536
read_sdc $sdc_file
set_thread_count $threads

synthesize

# Report the result and the worst paths
puts "synth: results"
report_results
puts "synth: worst endpoints"
report_checks -path_count 40 -format end
puts "synth: estimate with layout"
report_estimate -path_count 4
puts "synth: worst paths"
report_checks -path_count 4

# Report the worst path of each suspected group, and of the recompression controller
proc report_group {title args} {
  puts "synth: group $title"
  report_checks -path_count 1 {*}$args
}
report_group "upstream port from the AXI address pins" \
  -from [get_ports -regexp {s_axi_(ar|aw).*}]
report_group "upstream port table" -to [get_cells -regexp {u_up_port\..*}]
report_group "replacement engine lists" -to [get_cells -regexp {u_repl_unit\.u_lists\..*}]
report_group "replacement engine RAM pins" -to [get_cells -regexp {u_repl_unit\..*u_macro}]
report_group "replacement engine sequencer" -to [get_cells -regexp {u_repl_unit\.u_seq\..*}]
report_group "tag pipeline write stage" -from [get_cells -regexp {u_tag_pipe\.s3_.*}]
report_group "tag pipeline walker" -to [get_cells -regexp {u_tag_pipe\.u_walker\..*}]
report_group "recompression controller" -to [get_cells -regexp {u_recomp_unit\..*}]
puts "synth: cells"
report_cell_usage
write_netlist $out_dir/$top.v
puts "synth: netlist written to $out_dir/$top.v"
