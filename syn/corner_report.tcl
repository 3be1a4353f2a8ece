# SLACK BY CORNER
# The flow's own summary gives the worst over all corners, so each corner is
# written here on its own, one line per check.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
      set slack [get_property $path_end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
    }
    set total 0.0
    set failing 0
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
                        -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1] {
      set slack [get_property $path_end slack]
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
        incr failing
      }
    }
    if { $worst eq "" } {
      puts $report "$corner $check no path"
    } else {
      puts $report [format "%s %s worst %.2f total %.2f failing %d" $corner $check $worst $total $failing]
    }
  }
}
close $report
