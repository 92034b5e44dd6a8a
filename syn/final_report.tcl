set summary [open $::env(REPORTS_DIR)/6_summary.txt w]

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts $summary [format "%s_slack %s %.1f" $check $corner \
      [worst_slack -$delay -corner $corner]]
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 200 -sort_by_slack]
    foreach end $ends {
      puts $summary [format "path %s %s %.1f %s %s" $check $corner \
        [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
}

# OUTPUT HOLD BY CORNER
# Each output port is listed with its own worst hold path. None is written
# when no output is timed for hold, and the reader then fails.
foreach corner $::env(CORNERS) {
  set ends [find_timing_paths -path_delay min -corner $corner -to [all_outputs] \
    -group_path_count 1000 -sort_by_slack]
  if { [llength $ends] == 0 } {
    continue
  }
  puts $summary [format "output_hold_slack %s %.1f" $corner \
    [get_property [lindex $ends 0] slack]]
  foreach end $ends {
    puts $summary [format "path output_hold %s %.1f %s %s" $corner \
      [get_property $end slack] \
      [get_full_name [get_property $end startpoint]] \
      [get_full_name [get_property $end endpoint]]]
  }
}

# CELLS AND AREA
# Fill, tap and other physical-only cells are left out of the count.
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" [expr {[rsz::design_area] * 1e12}]]
puts $summary "routed [design_is_routed]"

close $summary
