# Worst slack per corner after global and after detailed routing

# Name the stage by the routing state
# The stock reports give the worst slack over both corners only, so each
# corner is searched on its own here.
if { [design_is_routed] } {
  set stage finish
} else {
  set stage grt
}

set out [open $::env(REPORTS_DIR)/corners_$stage.txt w]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      puts $out "$corner $check none"
    } else {
      puts $out "$corner $check [format %.1f [sta::time_sta_ui [[lindex $ends 0] slack]]]"
    }
  }
}
close $out
puts "corners: wrote corners_$stage.txt"
