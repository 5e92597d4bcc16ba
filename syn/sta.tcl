# Pre-placement timing of a synthesized netlist at the slow corner
# Inputs from the environment: NETLIST, TOP, SDC, LIBS, REPORT

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# Ideal reset network
# The SDC times rst_n at the leaves of a reset tree that placement has not
# built yet. OpenSTA ignores set_ideal_network, so the buffers and inverters
# that synthesis put on the net get zero delay and the port's slew here, and
# timing starts at the first gate that does logic.
set reset_port [get_ports rst_n]
set reset_slew [get_property $reset_port slew_max]
set reset_ideal 0
set front $reset_port
while {[llength $front] > 0} {
  set next {}
  foreach pin [get_fanout -from $front -flat -pin_levels 1] {
    if {[$pin is_top_level_port] || [get_property $pin direction] ne "input"} {
      continue
    }
    set inst [$pin instance]
    set cell [$inst liberty_cell]
    if {$cell eq "NULL" || !([$cell is_buffer] || [$cell is_inverter])} {
      continue
    }
    foreach out [get_pins -of_objects $inst -filter "direction == output"] {
      set_assigned_delay -cell -from $pin -to $out 0
      set_assigned_transition $reset_slew $out
      lappend next $out
    }
    incr reset_ideal
  }
  set front $next
}

# Register group of an endpoint: bit index, Yosys cell suffix and PE index
# are dropped, so out_acc_reg of every PE is one group
proc endpoint_group {name} {
  regsub -all {\\} $name {} name
  regsub {/[A-Z]+$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set report $::env(REPORT)

# Worst path into every endpoint
set ends [find_timing_paths -path_delay max -group_path_count 10000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]

# Worst path end of every register group
array set worst {}
set failing 0
set fail_fh [open $report.failing w]
foreach path_end $ends {
  set slack [get_property $path_end slack]
  if {$slack < 0} {
    incr failing
    puts $fail_fh [format "%.1f\t%s" $slack [get_full_name [get_property $path_end endpoint]]]
  }
  set key [endpoint_group [get_full_name [get_property $path_end endpoint]]]
  if {![info exists worst($key)] || $slack < [get_property $worst($key) slack]} {
    set worst($key) $path_end
  }
}
close $fail_fh
set endpoint_count [llength $ends]

# One line per register group, worst first: slack, group, start, end
set rows {}
foreach key [array names worst] {
  set path_end $worst($key)
  lappend rows [list [get_property $path_end slack] $key \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] $path_end]
}
set rows [lsort -real -index 0 $rows]
set fh [open $report.groups w]
foreach row $rows {
  puts $fh [format "%.1f\t%s\t%s\t%s" {*}[lrange $row 0 3]]
}
close $fh

# Full reports of the 40 worst groups and of the worst group of every unit
# instance. They are printed from the path ends found above, because a new
# search per path takes minutes on the full design and a slack query below
# deletes the path ends.
set picked [lrange $rows 0 39]
array set seen {}
foreach row $rows {
  set unit [lindex [split [lindex $row 1] /] 0]
  if {[string match */* [lindex $row 1]] && ![info exists seen($unit)]} {
    set seen($unit) 1
    if {[lsearch -exact $picked $row] < 0} {
      lappend picked $row
    }
  }
}
set path_ends {}
foreach row $picked {
  lappend path_ends [lindex $row 4]
}
set options {-format full -fields {slew cap fanout} -digits 1}
sta::parse_report_path_options report_groups options full 0
sta::redirect_file_begin $report.paths
sta::report_path_ends $path_ends
sta::redirect_file_end
unset rows picked path_ends ends
array unset worst

set fh [open $report w]
puts $fh "design $::env(TOP)"
puts $fh "clock_period_ps [get_property [get_clocks core_clock] period]"
puts $fh "wns_ps [sta::format_time [sta::worst_slack_cmd max] 3]"
puts $fh "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 3]"
puts $fh "endpoints $endpoint_count"
puts $fh "failing_endpoints $failing"
close $fh

# SRAM macro paths: from the macro read data and into its address, data and enables
set macros [get_cells -hierarchical -quiet -filter "ref_name == fakeram7_2048x39"]
if {[llength $macros] > 0} {
  set macro_clk {}
  set macro_in {}
  foreach macro $macros {
    set name [get_full_name $macro]
    lappend macro_clk {*}[get_pins $name/clk]
    foreach pin [get_pins $name/*] {
      if {[get_property $pin direction] eq "input" && [get_full_name $pin] ne "$name/clk"} {
        lappend macro_in $pin
      }
    }
  }
  set fh [open $report a]
  puts $fh "macros [llength $macros]"
  close $fh
  foreach {label direction pins} [list macro_out -from $macro_clk macro_in -to $macro_in] {
    set path_end [lindex [find_timing_paths -path_delay max $direction $pins] 0]
    set fh [open $report a]
    if {$path_end eq ""} {
      puts $fh "${label}_ps none"
    } else {
      puts $fh "${label}_ps [format %.1f [get_property $path_end slack]]"
      puts $fh "${label}_path [get_full_name [get_property $path_end startpoint]] -> [get_full_name [get_property $path_end endpoint]]"
    }
    close $fh
    if {$path_end ne ""} {
      sta::redirect_file_append_begin $report.paths
      sta::report_path_ends [list $path_end]
      sta::redirect_file_end
    }
  }
}

# Reset paths: every endpoint behind rst_n, the worst of them and the worst
# into an output port. Each search deletes the path ends of the one before,
# so every path is written out before the next search.
set reset_ends [find_timing_paths -path_delay max -from $reset_port \
  -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
set reset_worst ""
foreach path_end $reset_ends {
  if {$reset_worst eq "" || [get_property $path_end slack] < [get_property $reset_worst slack]} {
    set reset_worst $path_end
  }
}
set fh [open $report a]
puts $fh "reset_ideal_cells $reset_ideal"
puts $fh "reset_endpoints [llength $reset_ends]"
close $fh
unset reset_ends
foreach label {reset reset_out} {
  if {$label eq "reset_out"} {
    set path_end [lindex [find_timing_paths -path_delay max -from $reset_port -to [all_outputs]] 0]
  } else {
    set path_end $reset_worst
  }
  set fh [open $report a]
  if {$path_end eq ""} {
    puts $fh "${label}_ps none"
  } else {
    puts $fh "${label}_ps [format %.1f [get_property $path_end slack]]"
    puts $fh "${label}_path [get_full_name [get_property $path_end startpoint]] -> [get_full_name [get_property $path_end endpoint]]"
  }
  close $fh
  if {$path_end ne ""} {
    sta::redirect_file_append_begin $report.paths
    sta::report_path_ends [list $path_end]
    sta::redirect_file_end
  }
}

# Retirement modes, a report only. lkb_fmgr changes retired_mask only while
# the array is idle and retires at most four PEs, so these runs hold the
# retired pins constant: no PE retired, and PEs 8 to 11 retired. With the
# combinational bypass they show the chains that can occur. With the
# registered bypass no path crosses a PE and the plain run above is the
# sign-off. Only the worst path of each mode is found, to keep them cheap.
set retired_pins [get_pins -hierarchical -quiet *u_pe/retired]
if {[llength $retired_pins] > 0} {
  foreach {mode retired_list} {none {} four {8 9 10 11}} {
    foreach pin $retired_pins {
      set value 0
      set index -1
      regexp {g_pe\\?\[([0-9]+)\\?\]} [get_full_name $pin] match index
      if {[lsearch -exact $retired_list $index] >= 0} {
        set value 1
      }
      set_case_analysis $value $pin
    }
    # The path is reported before the slack query, which deletes path ends
    set path_end [lindex [find_timing_paths -path_delay max] 0]
    set fh [open $report a]
    puts $fh "mode_${mode}_wns_ps [format %.1f [get_property $path_end slack]]"
    puts $fh "mode_${mode}_path [get_full_name [get_property $path_end startpoint]] -> [get_full_name [get_property $path_end endpoint]]"
    close $fh
    sta::redirect_file_append_begin $report.paths
    sta::report_path_ends [list $path_end]
    sta::redirect_file_end
    set fh [open $report a]
    puts $fh "mode_${mode}_tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 3]"
    close $fh
  }
  foreach pin $retired_pins {
    unset_case_analysis $pin
  }
}

report_worst_slack -max
report_tns
