# Stamp window checks

# Write the slack of every window that the constraints name
# A window whose path is not found counts as failing, since its constraint is then not in effect.
proc mrl_report_windows {reports summary} {
  file delete $reports/windows.rpt
  if {![info exists ::mrl_window_checks] || [llength $::mrl_window_checks] == 0} {
    return
  }
  set listing [open $reports/windows.rpt w]
  set failing 0
  set worst ""

  foreach check $::mrl_window_checks {
    lassign $check label from to
    set line [format "%-12s" $label]

    # Take the worst path of each bound
    foreach delay {min max} {
      set ends [find_timing_paths -path_delay $delay -from $from -to $to -group_path_count 1]
      if {[llength $ends] == 0} {
        append line [format "  %s %8s" $delay missing]
        incr failing
        continue
      }
      set slack [get_property [lindex $ends 0] slack]
      append line [format "  %s %8.3f" $delay $slack]
      if {$slack < 0} {
        incr failing
      }
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }

    puts $listing "$line  [get_full_name $to]"
  }
  close $listing

  # Add the totals to the summary
  puts $summary "window_checks [llength $::mrl_window_checks]"
  if {$worst ne ""} {
    puts $summary "window_worst_slack [format %.3f $worst]"
  }
  puts $summary "window_bounds_failing $failing"
}
