# SLACK BY CORNER
# The flow reports the worst slack over both corners, so each corner is reported here once the
# routed parasitics are loaded.
sta::redirect_file_begin $::env(REPORTS_DIR)/6_corners.rpt
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # A path object lives only until the next search, so its slack is taken at once.
    set worst [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if { $worst eq "" } {
      puts "$corner $check no constrained paths"
      continue
    }
    set worst_slack [$worst slack]
    set total 0.0
    set failing 0
    foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0] {
      if { [$path_end slack] < 0 } {
        set total [expr {$total + [$path_end slack]}]
        incr failing
      }
    }
    puts [format "%s %s worst %s total %s failing %d" $corner $check \
      [sta::format_time $worst_slack 1] [sta::format_time $total 1] $failing]
  }
}
puts ""

# POWER BY CORNER
foreach corner $::env(CORNERS) {
  puts "power $corner"
  report_power -scene $corner
}
puts ""

# WORST PATHS
report_checks -path_delay max -scenes WC -format full_clock_expanded -digits 1
report_checks -path_delay min -scenes BC -format full_clock_expanded -digits 1
sta::redirect_file_end
