# Setup and hold per corner after the final report, in ps, for check_pnr.py
set corner_file [open $::env(REPORTS_DIR)/6_corners.rpt w]

puts $corner_file "clock_period [get_property [get_clocks core_clock] period]"
puts $corner_file "routed [design_is_routed]"

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $corner_file [format "%s %s worst %.1f tns %.1f" $corner $check $worst $total]
  }
}

close $corner_file
