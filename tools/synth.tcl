# Slice synthesis and timing
#
# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS MEMORY_BITS LIBERTY..
# The cell libraries come first, because the first sets the time unit, and
# the macro libraries last.

lassign $argv top file_list sdc_file out_dir threads memory_bits
set liberty_files [lrange $argv 6 end]

# Expand a file list into sources and defines
proc read_file_list {list_file} {
  set sources {}
  set defines {}
  set handle [open $list_file]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    foreach word $line {
      if {[string match "+define+*" $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {$word eq "-f"} {
        set nested 1
      } elseif {[info exists nested]} {
        unset nested
        lassign [read_file_list $word] more_sources more_defines
        lappend sources {*}$more_sources
        lappend defines {*}$more_defines
      } else {
        lappend sources $word
      }
    }
  }
  return [list $sources $defines]
}

file mkdir $out_dir
set_thread_count $threads

# Read libraries and sources
puts "synth: reading [llength $liberty_files] Liberty files"
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$liberty_files

lassign [read_file_list $file_list] sources defines
set define_options {}
foreach define $defines { lappend define_options -define $define }
puts "synth: $top from [llength $sources] sources, defines: $defines"
read_rtl -top $top {*}$define_options {*}$sources

# Keep registers in their own polarity for the equivalence check
set_design_rules -same_polarity

# The layout flow refuses register arrays over 4096 bits. A larger limit
# builds such arrays from flip-flops, as written, to time the rest anyway.
set_memory_limit $memory_bits

# Keep the named units as modules of their own when asked, each in place
# with the ports of its text, so that each can be laid out alone
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYNTH_KEEP_MODULES)
}
link_design $top
read_sdc $sdc_file

# Keep the inner stages for the equivalence check when asked
set synth_options {-profile}
if {[info exists ::env(SYNTH_STAGES_DIR)] && $::env(SYNTH_STAGES_DIR) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES_DIR)
}

puts "synth: synthesizing"
synthesize {*}$synth_options
write_netlist [file join $out_dir $top.v]

# Write reports
puts "synth: writing reports"
set report_prefix [file join $out_dir $top]
report_results > $report_prefix.results.rpt
report_design_area > $report_prefix.area.rpt
report_cell_usage > $report_prefix.cells.rpt
report_wns > $report_prefix.wns.rpt
report_tns > $report_prefix.tns.rpt
report_checks -path_count 200 -format end > $report_prefix.ends.rpt
report_checks -path_count 10 -format full > $report_prefix.paths.rpt
report_check_types -max_slew -max_capacitance -violators > $report_prefix.drv.rpt
report_estimate -path_count 4 > $report_prefix.estimate.rpt
report_results
report_wns
puts "synth: done"
