# Pre-placement timing of a synthesized netlist at the slow corner
# Inputs from the environment: NETLIST, TOP, SDC, LIBS, REPORT

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# Reset is unbuffered before placement, so its fanout is not timed here.
# Only data pins are timed until the reset tree exists.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

set report $::env(REPORT)
set fh [open $report w]
puts $fh "design $::env(TOP)"
puts $fh "clock_period_ps [get_property [get_clocks core_clock] period]"
puts $fh "wns_ps [sta::format_time [sta::worst_slack_cmd max] 3]"
puts $fh "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 3]"
close $fh

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded \
  -fields {slew cap input_pins} -digits 1 > $report.paths
report_worst_slack -max
report_tns
