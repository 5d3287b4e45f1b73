# Slack per corner after a flow stage

proc mrl_report_corner_slack {} {
  # Take the stage name from scripts/pnr.sh, which runs one flow stage per make call
  if {![info exists ::env(MRL_STAGE)] || $::env(MRL_STAGE) eq ""} {
    error "corner_slack: MRL_STAGE is not set, run the layout through scripts/pnr.sh"
  }
  set stage $::env(MRL_STAGE)
  set report [open $::env(REPORTS_DIR)/corner_slack.rpt a]

  # Write worst and total slack for each corner
  foreach corner $::env(CORNERS) {
    set setup_worst [worst_slack -max -corner $corner]
    set setup_total [total_negative_slack -max -corner $corner]
    set hold_worst [worst_slack -min -corner $corner]
    set hold_total [total_negative_slack -min -corner $corner]
    set line [format "%s %s setup_ws %.3f setup_tns %.3f hold_ws %.3f hold_tns %.3f" \
      $stage $corner $setup_worst $setup_total $hold_worst $hold_total]
    puts $report $line
    puts "corner_slack: $line"
  }
  close $report
}

mrl_report_corner_slack
