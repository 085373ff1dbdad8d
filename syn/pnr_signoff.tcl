# ROUTED STATE
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]
puts $signoff "routed [design_is_routed]"

# WORST PATH PER CORNER
# One line per corner and check: slack in ps, logic depth, start and end.
# The depth counts the cell outputs along the data path. The timer puts the
# recovery and removal checks of asynchronous set and clear pins in a group
# of their own, so setup and hold are taken from every other group and never
# show a reset path.
set async_group asynchronous
set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ni [list $async_group unconstrained]} {
    lappend data_groups $group
  }
}

proc worst_path {delay corner groups} {
  set worst {}
  foreach group $groups {
    # The timer takes an unknown group as no filter at all.
    if {$group ni [sta::path_group_names]} {
      continue
    }
    foreach path [find_timing_paths -path_group [list $group] -path_delay $delay -corner $corner \
                    -sort_by_slack -group_path_count 1] {
      if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
        set worst $path
      }
    }
  }
  return $worst
}

proc path_line {check corner path} {
  if {$path eq ""} {
    return "$check $corner none"
  }
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_hierarchical] == 0 && [get_property $pin direction] == "output"} {
      incr depth
    }
  }
  return [format "%s %s %.1f %d %s %s" $check $corner [get_property $path slack] $depth \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# The check reads a recovery or removal line of none as a failure when the
# unit has asynchronous set or clear pins.
puts $signoff "async_pins [llength [all_registers -async_pins]]"
foreach corner $::env(CORNERS) {
  puts $signoff [path_line setup $corner [worst_path max $corner $data_groups]]
  puts $signoff [path_line hold $corner [worst_path min $corner $data_groups]]
  puts $signoff [path_line recovery $corner [worst_path max $corner [list $async_group]]]
  puts $signoff [path_line removal $corner [worst_path min $corner [list $async_group]]]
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
  report_checks -path_delay max -corner $corner -path_group $data_groups -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -path_group $data_groups -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_hold.rpt
  report_checks -path_delay max -corner $corner -path_group $async_group -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_recovery.rpt
  report_checks -path_delay min -corner $corner -path_group $async_group -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_removal.rpt
}
