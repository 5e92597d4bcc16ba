# Corner timing, area, power and routing state of the laid-out block.
# Writes reports/.../pnr_corners.txt for scripts/pnr_report.py.
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(PNR_STAGE)] ? $::env(PNR_STAGE) : "6_final"}]
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {$stage eq "6_final" && [file exists $spef]} {
  read_spef $spef
  set parasitics extracted
} else {
  estimate_parasitics -placement
  set parasitics estimated
}

set out [open $::env(REPORTS_DIR)/pnr_corners.txt w]
puts $out "stage $stage"
puts $out "parasitics $parasitics"

# Setup (max) and hold (min) at every corner: worst, total, failing, endpoints
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set ends [find_timing_paths -corner $corner -path_delay $check \
      -group_path_count 10000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
    set worst ""
    set total 0.0
    set failing 0
    foreach path_end $ends {
      set slack [get_property $path_end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    puts $out [format "timing %s %s %.1f %.1f %d %d" $corner $name $worst $total $failing [llength $ends]]
  }
  sta::redirect_string_begin
  report_power -corner $corner
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^\s*Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)} $line -> internal switching leakage total]} {
      puts $out "power $corner $total"
    }
  }
}

# Cell area against the core area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out [format "area %.1f %.1f %d" $cell_area $core_area $cells]

# Signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
