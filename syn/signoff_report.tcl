set block [ord::get_db_block]

# report files, read by pnr_report.py
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set paths_file $::env(REPORTS_DIR)/6_signoff_paths.rpt
close [open $paths_file w]

# cells and area, fill left out
set cells 0
set macros 0
set area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] } {
    continue
  }
  set inst_area [expr { [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]] }]
  incr cells
  set area [expr { $area + $inst_area }]
  if { [$master getType] eq "BLOCK" } {
    incr macros
    set macro_area [expr { $macro_area + $inst_area }]
  }
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "area_um2 %.1f" $area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "utilisation_pct %.1f" [expr { 100.0 * $area / $core_area }]]
puts $report [format "stdcell_utilisation_pct %.1f" \
  [expr { 100.0 * ($area - $macro_area) / ($core_area - $macro_area) }]]

# signal nets with pins but no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $report [format "unrouted_nets %d" $unrouted]

# recovery and removal checks count at sign-off whatever the steps left set
set ::sta_recovery_removal_checks_enabled 1
puts $report "recovery_removal_checks $::sta_recovery_removal_checks_enabled"

# design rules of the final layout, fill included
drt::check_drc -output_file $::env(REPORTS_DIR)/6_final_drc.rpt

# worst setup and hold slack per corner, with the path behind each
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      puts $report "$check $corner none"
      continue
    }
    set worst [lindex $ends 0]
    puts $report [format "%s %s %.3f %s %s" $check $corner [get_property $worst slack] \
      [get_full_name [get_property $worst startpoint]] \
      [get_full_name [get_property $worst endpoint]]]
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -format full_clock_expanded -fields {slew cap fanout} >> $paths_file
  }
}
close $report
