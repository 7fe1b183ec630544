# Hold check of a synthesized netlist

# Libraries, netlist and constraints come from the environment, so that the
# same script serves both variants and both corners
foreach library $::env(HOLD_LIBERTY) {
  read_liberty $library
}
read_verilog $::env(HOLD_NETLIST)
link_design $::env(HOLD_TOP)
read_sdc $::env(HOLD_SDC)

# Report the worst hold endpoints of each group, then the totals
report_checks -path_delay min -group_path_count 10 -format end
report_checks -path_delay min -group_path_count 1
puts "hold: worst slack [sta::format_time [sta::worst_slack_cmd min] 3] ps"
puts "hold: total negative slack [sta::format_time [sta::total_negative_slack_cmd min] 3] ps"
