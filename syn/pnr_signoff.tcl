# ROUTED STATE
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $signoff "routed [design_is_routed]"

# WORST PATH PER CORNER
# One line per corner and check: slack in ps, logic depth, start and end.
# The depth counts the cell outputs along the data path.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $signoff "$check $corner none"
      continue
    }
    set path [lindex $paths 0]
    set depth 0
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[get_property $pin is_hierarchical] == 0 && [get_property $pin direction] == "output"} {
        incr depth
      }
    }
    puts $signoff [format "%s %s %.1f %d %s %s" $check $corner [get_property $path slack] $depth \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# CELLS AND AREA
# Fill and tap cells are left out, macros count.
set cells 0
set area 0.0
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
puts $signoff "cells $cells"
puts $signoff [format "area %.1f" $area]
close $signoff

# PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_hold.rpt
}
